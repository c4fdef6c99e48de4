cbg_inflight
============

``cbg_inflight`` runs every chunk task from its creation to the release of
its tag. It keeps a context per task tag and moves each task through its
steps by sending one tagged request at a time to a server (``cbg_prp_dma``,
``cbg_sha_farm``, ``cbg_index``, ``cbg_map_ref`` or ``cbg_backend``). Two key
tables order the tasks that meet: the digest table for tasks with the same
content and the hazard table for tasks on the same chunk. The ordering rules
are the decisions of the protocol model document, and the decision numbers
below refer to that list.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``cbg_inflight``
     - Event arbiter, event pipeline, context RAM (NumTags x 277 bits) and
       digest RAM (NumTags x 256 bits), and the instances below
   * - ``cbg_inflight_step``
     - Step logic of stage 2: the next step and the new context from the
       task's phase and the event
   * - ``cbg_inflight_issue``
     - Requests rebuilt from the new context, one request queue per server,
       the result queue toward ``cbg_cq_post`` and the mask of tags whose
       result is still queued
   * - ``cbg_inflight_pkg``
     - Phases, context, event and step types shared by the modules above
   * - ``cbg_inflight_tags``
     - Tag free mask, per-namespace counts against ``tag_floor`` and the
       shared pool ``shared_tags``, and the registered next tag
   * - ``cbg_inflight_digest``
     - Digest table, one entry per tag, keyed by domain and digest
   * - ``cbg_inflight_hazard``
     - Hazard table, one entry per tag, keyed by namespace and chunk

Every task has at most one thing outstanding: a server request, a table wait
or a grant. A step therefore issues at most one server request, and the
queues hold at most one entry per tag (they are ``Cfg.NumTags`` deep and can
never fill). Releases of a digest or a hazard entry, buffer releases and the
task result are issued beside the request and need no answer.

Event pipeline
--------------

One event enters per cycle. The sources are ``task_new``, the five server
responses, the digest grant and the hazard grant, picked round robin. The
ready of each source is its arbiter grant, so a server's response waits at
most one round of the other sources.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 0
     - Arbitration. The context and digest RAMs are read at the event's tag.
   * - 1
     - RAM access.
   * - 2
     - The RAM outputs arrive (registered outputs). The step logic decides
       the next step from the task's phase and the event, and builds the new
       context.
   * - 3
     - The context is written back. The request is pushed into its server
       queue, rebuilt from the new context, and the table operation, buffer
       release, result, statistics pulse and tag free are issued.

The pipeline never stalls. A task cannot have a second event in the pipeline,
because its next event answers something issued in stage 3. The earliest
next event for the same tag is read two cycles after that write, so the RAMs
never see a read of a word written in the same cycle.

Steps
-----

The tables list the normal steps first. A step in brackets is taken only in
the mode named. The phase a task waits in is kept in its context, and a
response that does not match the phase fires an assertion.

Write with dedup on (4 KiB):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Next step
   * - task_new
     - Insert into the hazard table (as a write), DmaToBuffer
   * - DMA response
     - All-zero buffer: release the buffer, commit a zero entry. Otherwise
       hash.
   * - SHA response
     - Store the digest, note the cycle for the span, acquire the digest
   * - digest grant
     - Index lookup
   * - IdxHit
     - MapPin of the found block
   * - MapPin ok
     - Release the digest (decision 2). [verify: BeVerify] Release the
       buffer, [FUA: BeFlush], commit
   * - MapPin dying or saturated
     - MapAlloc, and the block will be upserted (decision 6)
   * - IdxMiss
     - MapAlloc
   * - MapAlloc ok
     - BeWrite of the new block
   * - BeWrite ok
     - Release the buffer, IdxUpsert
   * - IdxDone
     - MapSetLoc with the returned location
   * - MapSetLoc ok
     - Release the digest, commit
   * - BeVerify mismatch
     - MapDecrement of the pinned block. At zero, the free steps run under
       this tag while it keeps its chain place. Then MapAlloc and BeWrite as
       a new block with no upsert (decision 8).

Commit and free steps, shared by every write, Write Zeroes and deallocate:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Next step
   * - (commit)
     - Hazard wait
   * - hazard grant
     - MapL2pUpdate with the new entry (block, zero or unmapped)
   * - L2P update answered
     - Leave the hazard chain (decision 3) and note the cycle for the span.
       [FUA: MapL2pSync of the chunk.] If the old entry named a block,
       MapDecrement of it, else the result and free the tag.
   * - MapL2pSync answered
     - MapDecrement of the old block, or the result and free the tag
   * - MapDecrement ok
     - Result, free the tag
   * - MapReachedZero
     - No location: MapPush. Otherwise IdxReadLoc at the location.
   * - IdxDone naming the block
     - Acquire the entry's digest as a waiter
   * - digest grant
     - IdxDelete (location, block)
   * - IdxDelete answered
     - Release the digest, MapPush
   * - IdxReadLoc for another block or empty
     - MapPush (decision 5)
   * - MapPush ok
     - Result, free the tag

The result goes to ``cbg_cq_post`` with the task's last step, together with
the tag free. A task that frees a block therefore reports only after the free
steps, but its hazard chain was left at the L2P update, so younger tasks of
the chunk never wait for the sync, the decrement or the free steps.

Other kinds:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Kind
     - Steps
   * - Write, dedup off
     - DmaToBuffer, zero check, MapAlloc, BeWrite, commit with no index entry
   * - Partial write
     - DmaToBuffer, hazard wait, MapL2pLookup, BeRead of the old block into
       the unwritten sectors (BeZeroFill for an unmapped or zero chunk), then
       as a 4 KiB write from the zero check on (decision 11)
   * - Read
     - Insert with wait (a read waits only for older writes), MapL2pLookup,
       BeRead of all sectors, leave the chain, DmaToHost, result, free the
       tag. An unmapped or zero entry leaves the chain at the lookup, releases
       the buffer and sends DmaZeroHost.
   * - Write Zeroes, deallocate
     - Insert with wait, then commit a zero or unmapped entry
   * - Partial Write Zeroes
     - BeZeroFill of the task's sectors into its buffer, then as a partial
       write from the hazard wait on. Without a buffer the task ends with
       Internal Error and changes nothing.
   * - Partial deallocate
     - Result at once, no hazard entry, the chunk is left unchanged
   * - Flush
     - MapSyncAll, which writes back every metadata line dirty at that time,
       then BeFlush, result, free the tag. Flush has no hazard entry.

Errors
~~~~~~

A DMA error, an empty ring (Capacity Exceeded) and a failed merge read end
the write. It releases its buffer and any digest it owns, waits for
its turn in the chain and leaves without an L2P write, then reports the
status. A flash write that fails (Write Fault) decrements its new block to
zero, which puts it back on the ring by the free steps, and then ends the
same way. A read whose flash read fails leaves the chain and reports
Unrecovered Read Error. A failed FUA flush after a hit still commits and
reports Write Fault, after its L2P sync when it has FUA. A Flush whose
back-end flush fails reports Write Fault. Decision 4 lets a write that failed
leave its chain at once. We leave in turn instead, because a leave counts down only entries that
are younger, which is known only once nothing older is left. Younger tasks see
the same data either way, only later.

DRAM errors
~~~~~~~~~~~

An ``IdxError`` or ``MapError`` answer means the cache met a DRAM error on a
line that the step needed. We use none of the answer's data and end the
task's normal path in whatever phase it comes: the task sends no other server
request, releases its buffer and any digest it owns, leaves its hazard chain
in turn and reports Internal Error (0/06h) unless it had already failed, in
which case it keeps its first status. Counts that the task took before (a pin
or an allocation) stay, so a block can leak but is never freed while it is
referenced. The cache raises the ``dram_error`` event, and we raise nothing.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Phase that gets the error
     - Outcome
   * - Index lookup, pin, allocate, upsert, MapSetLoc, L2P lookup of a
       partial write
     - Wait for the chain turn, leave without an L2P write. The chunk keeps
       its old content.
   * - L2P update
     - Leave the chain at once. The chunk keeps its old entry, and the old
       block is not decremented.
   * - MapL2pSync of a FUA write
     - The chunk has its new content. The old block is not decremented, so
       its count stays one too high.
   * - Decrement and free steps after the L2P update
     - The chunk has its new content. A failed decrement leaves the old count
       one too high, and a failed free step leaves the block off the ring.
   * - Decrement and free steps of a dropped pin (verify) or of the new block
       of a failed flash write
     - Wait for the chain turn, leave without an L2P write. A failed write
       keeps reporting Write Fault.
   * - L2P lookup of a read
     - Leave the chain at once. No back-end read and no host write.
   * - MapSyncAll of a Flush
     - No back-end flush.

Buffers
~~~~~~~

A task holds its buffer from creation and releases it
(``BufRelease``) after its last reader: the zero check for an all-zero chunk,
the pin of a hit without verify, the verify compare, the flash write, or the
host write of a read. Every error path releases it too. Freeing a tag that
still holds a buffer or a digest fires an assertion.

Results
~~~~~~~

Task results carry the class for constant-time accounting, which
``cbg_cq_post`` uses to hold the result:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Class
     - Chunk
   * - ``CtUnique``
     - Hashed and stored as a new block: a miss, a failed pin or a verify
       mismatch
   * - ``CtDuplicate``
     - A hit whose pin held (and whose verify compare matched), with a digest
       acquire that found no other entry of its key
   * - ``CtDupWaited``
     - Such a hit whose digest acquire queued behind another task of its key
       (an owner or an older waiter, a freeing task included)
   * - ``CtNone``
     - Zero chunks, reads, Write Zeroes and deallocates that were not hashed,
       Flush, dedup off, and every result that is not a success

The span runs from the cycle the SHA response is taken by the event arbiter
(the digest acquire) to the cycle the L2P update answer is taken. A FUA
write's L2P sync, the decrement and the free steps come later and do not
count. The span is 0 for ``CtNone``. For example, a duplicate whose SHA
response is taken in cycle 1,000 and whose L2P update answer in cycle 1,180
reports a span of 180, however long its FUA sync takes after that.

Digest table
------------

Every tag has one entry: valid, key, count of older entries and a waited bit.
The key is the domain and the top 60 bits of the digest. A false match of two
different digests makes one wait for the other and never gives two tasks one
digest. An acquire counts the live entries with its key, so the count is the
entry's place in the key's queue and the entry at zero owns the key. A
release is made only by the owner, and it counts every other entry of its key
down. The entry that reaches zero is granted.

Each operation is compared in the cycle it arrives and written one cycle
later. The compare sees the operation ahead of it as written (decision 1): an
acquire of the same key one cycle ahead counts as a live entry, and an entry
released one cycle ahead is already gone when the count is made. Grants wait
in a pending vector and are picked round robin into a register in front of
the event arbiter. The register cuts the path from the entry counts through
both arbiters to the context RAM address.

Hazard table
------------

Every tag of a task on a chunk has one entry: valid, key (namespace and
chunk, compared in full), write bit, count and waiting bit. An insert counts
the older live entries it must wait for: all of them for a write, Write
Zeroes or deallocate, and only the writes for a read. An entry leaves only
when its count is zero, so everything on its chunk is younger. A write that
leaves counts every other entry of the chunk down and a read counts down the
writes. An entry that is waiting and at zero is granted. Reads therefore
overlap, and a write commits only after every older read has its data.

The hazard table forwards like the digest table: an insert one cycle ahead is
counted, and an entry that left one cycle ahead is not. Its grants pass
through the same kind of register.

Tags
----

Tags come from a free mask. The tag on offer (``tag_alloc_tag``) and
``tag_ns_ok`` are registered. The search for the next tag looks at registered
state only and skips the tag on offer, so a grant in this cycle only chooses
between keeping the offer and taking the search result. A tag that is freed
is offered again at the earliest two cycles later. A
namespace may take a tag while it holds fewer than its ``tag_floor``, or while
the tags held above every namespace's floor are fewer than ``shared_tags``.
A tag is freed when the task's last step ends. A tag whose result still waits
in the result queue is not handed out again, so the result queue never holds
two results of one tag. ``tasks_idle`` is set when every tag is free and no
result waits.

Numbers for verification
------------------------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Events per cycle
     - 1
   * - Event accepted to request at the queue input
     - 3 cycles
   * - Table operation to the grant that it causes, earliest
     - 3 cycles
   * - Depth of every server queue and of the result queue
     - ``Cfg.NumTags``
   * - Digest key
     - 64 bits (domain, digest bits 255 to 196)
   * - Hazard key
     - 45 bits (namespace, chunk)
   * - Tag grant or free to ``tag_ns_ok`` update
     - 1 cycle
   * - Result accepted by ``cbg_cq_post`` to its tag being offered again,
       earliest
     - 2 cycles
   * - Span counter (``SpanW``)
     - 20 bits, wraps

Testbench
---------

``dv/unit/inflight`` drives the unit with behavioural servers, in the layout
configuration (64 tags, 32 buffers), or in the full one when ``CBG_TB_FULL``
is defined. Each server answers after a random latency, in random order, with
random ready back-pressure. The index model
keeps slots with (domain, digest, block), the map model keeps the L2P tables,
counts, locations and the free ring, and the back end keeps one content per
block, with media errors and corrupted verify reads on request. Contents are
eight sectors of one byte each, so partial writes merge sector by sector, and
the SHA model derives a 256-bit digest from the buffer's content. The
``collide`` test gives every content the same top digest bits.

The models check each operation as it happens: no pin, read, verify, write or
location write reaches a block on the ring, no push of a block that is
counted, indexed or already on the ring, no decrement below zero, and no
buffer use after its release. The map model also takes ``MapL2pSync`` only
from a FUA task for the chunk it has just updated, and ``MapSyncAll`` only
from a Flush, and the back end takes a Flush's ``BeFlush`` only after its
sync was answered.

On request, the index and map models answer an operation with ``IdxError`` or
``MapError`` (``+dram_err_pct``, optionally limited to one operation). Such an
answer carries random block numbers, entries and locations and changes
nothing in the model, so any use of its data shows up as a wrong count or
content. A task that got one must send no further request to any server.

Every result is checked as it is taken. A successful FUA task whose L2P
update went through must have had its sync answered, and a successful Flush
its sync and its back-end flush. The class and span are predicted by the
testbench alone: the class from the answers its own models gave (hashed,
pin held, verify compare) and from a queue model of the digest keys, in which
a task acquires when its SHA response is taken and releases at the answer
that ends its ownership by decision 2, and the span from the cycles at which
the SHA response and the L2P update answer were taken.

At the end of each test the store is checked: every count equals the L2P
entries naming the block, the ring and the counted blocks partition the
blocks, every index entry names a live block of its content and no digest is
indexed twice, and no buffer or tag is held. After a DRAM error a count may be
higher than its references and a block may be off the ring with count 0, but
no count may be lower and no counted or indexed block may be on the ring. Each
chunk is then replayed in task order over the tasks whose L2P update went
through: every read must return the content left by the writes before it,
every task must end with the first error injected into it, a task that
succeeded must have updated its L2P entry, a task that failed may have done so
only before a DRAM error, a read with a DRAM error must not have written the
host, and the stored content must equal the replay.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus
   * - random
     - 400 tasks of all kinds over two namespaces, four chunks and four
       contents (one of them zero)
   * - errors
     - random with DMA and media errors
   * - random with ``+shared_tags`` and ``+tag_floor``
     - random with 3 or 2 tags of floor per namespace and a shared pool of
       4 or 0, so that tag grants throttle task creation
   * - verify, dedup_off, partial, collide, capacity
     - random in the mode named (capacity has six blocks)
   * - same_digest
     - eight identical writes whose SHA responses come back to back, which
       must acquire one digest in consecutive cycles, then random
   * - rewrite_same
     - the same content written twice to one chunk keeps its block at count 1
   * - overwrite_frees
     - an overwrite frees the old block and its index entry, and a later
       write of the old content allocates again
   * - dying_pin, pin_before_release
     - a chunk holding A is deallocated while A is written to another chunk,
       with pins delayed (dying) or not
   * - saturate
     - count limit 2 in the map model, so pins saturate
   * - reads_overlap
     - twelve reads of one chunk, created in consecutive cycles, whose flash
       reads must overlap
   * - read_after_dealloc
     - a deallocate and a read of one chunk, in either order
   * - read_write_race
     - writes, partial writes, reads and deallocates of one chunk
   * - same_chunk
     - random on one chunk per namespace, with tasks created in consecutive
       cycles
   * - read_overwrite
     - a read with a slow flash read (200 cycles) while its chunk is
       overwritten twice on a store of three blocks, so that a freed block is
       soon reused
   * - reset
     - reset with 150 tasks in flight, then random traffic from the first
       cycle after reset on an empty store
   * - dram_errors
     - random with DRAM errors on 3% of all index and map operations, also
       with media and DMA errors, in verify mode and with partial writes
   * - dram_phase
     - random with DRAM errors on 25% of one operation (``+err_op``): lookup,
       pin, alloc, upsert, setloc, l2p_lookup (reads and merges), l2p_update,
       decrement (also after a verify mismatch and after a write fault),
       readloc, delete, push, l2p_sync and sync_all. Sixteen contents over
       eight chunks, so that overwrites free blocks often. Each run fails
       unless the error met its operation, and the decrement and lookup runs
       unless it met the paths named.
   * - fua
     - random with 60% FUA, also with dedup off and with partial writes in
       verify mode. Fails unless syncs occur and a younger task of the chunk
       passes a pending sync.
   * - flush
     - random with 20% Flush
   * - ct_classes
     - eight writes of one content hashed together, a later hit, a new
       content and a zero chunk, then random, in trust and verify mode. Fails
       unless every class occurs.

Results
-------

Both simulators run every line of ``tests.txt`` (55 tests of 24 kinds)
through the Makefile's test suites, and all 55 pass in each. The full
configuration (``CBG_TB_FULL``) was not run with the DRAM error, FUA, Flush
and class tests.

Each test prints its cover counts. Over the suite the back-to-back acquire of
one digest, an acquire in the cycle after a release of its key, back-to-back
hazard inserts on one chunk, dying and saturated pins, skipped deletes,
verify mismatches, Capacity Exceeded, overlapping flash reads of one block,
waited duplicates, every result class, FUA syncs passed by younger tasks of
their chunk and DRAM errors on each of the thirteen index and map operations
all occur. The same_digest, dying_pin, saturate, reads_overlap, dram_errors,
dram_phase, fua, flush and ct_classes tests fail when their own event does
not occur.

We checked that the testbench catches protocol faults by running it on
copies of the unit with one fault each:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Caught by
   * - no forwarding in the digest table
     - two owners of one digest key (same_digest)
   * - no forwarding in the hazard table
     - hazard leave before its older tasks, hang (read_write_race,
       same_chunk)
   * - free steps push without the index delete
     - push of a block still indexed (overwrite_frees)
   * - digest released at the lookup instead of after the pin
     - pin reaches a block on the ring (dying_pin)
   * - commit without the hazard wait
     - hazard leave before its older tasks (read_write_race)
   * - verify mismatch without the decrement of the pinned block
     - count differs from the L2P references (verify)
   * - read leaves its chain at the lookup instead of after its flash read
     - read of a block on the ring (read_overwrite, read_write_race with
       ``+read_delay=100``)
   * - a MapError on the L2P update taken as a normal answer
     - task asks the map after its DRAM error (dram_phase with
       ``+err_op=l2p_update``)
   * - FUA write without its L2P sync
     - FUA task reports before its L2P sync (fua)
   * - span ended at the sync answer instead of the L2P update
     - wrong span of a FUA chunk (fua)
   * - every hit reported as a plain duplicate
     - waited duplicate reported as class 2 (ct_classes)

Synthesis of the full configuration (256 tags) at the slow corner gave about
195,000 cells and 42,600 flops, most of them the key and count flops of the
two tables, and 44 RAM macros. The layout estimate met the 3.0 ns clock with
a few picoseconds to spare. These figures predate the split into step and
issue modules and the DRAM error and sync steps, which widen the context by
21 bits, and synthesis has not been run again since.

Not yet built
-------------

- A write that fails leaves its chain in turn rather than at once
  (decision 4), as explained under Errors.
- A partial Write Zeroes needs a chunk buffer, which ``cbg_prp_dma`` does not
  allocate for Write Zeroes. Without one the task ends with Internal Error.
- The one-owner invariant is written for the prover but has not been proved.

