Chunk ordering protocol models
==============================

The chunk ordering protocol keeps reference counts, the fingerprint index,
the L2P tables and the free ring consistent while many chunk tasks are in
flight. It spans cbg_inflight (sequencer, digest table, hazard table),
cbg_index and cbg_map_ref. We checked it with two Murphi models under rumur
before writing their RTL. ``model/chunk_protocol.m`` is the message model, in
which every request and response between the sequencer and the servers is an
explicit message. ``model/pipeline.m`` is the cycle model of the key tables
and of the block table read-modify-write. ``make model`` (from
``model/model.mk``) builds every run into ``$(BUILD)/model/`` and fails on any
invariant violation, deadlock, liveness failure or run over five minutes.

Message model
-------------

Each task has a context in the sequencer and at most one request outstanding.
A request goes to the index, the map unit (L2P, block table and free ring) or
the back end, which serve requests in any order, one at a time. The sequencer
accepts only the response that the task's phase expects, and any other
response is an error. The digest table is an array of entries, one per task
tag, each linked behind the youngest entry of its key, and the hazard table
orders the tasks of one LBA by age.

The model contains:

* full writes with dedup on, in trust-hash or verify mode: digest acquire,
  index lookup, pin (which fails on a count of 0 or at the count limit),
  verify read with an arbitrary corrupted result, allocate, back-end write,
  upsert, index location write, digest release and commit,
* partial writes: wait for the hazard head, L2P lookup, back-end read of the
  old block, merge, then as a full write,
* reads and full-chunk deallocates,
* the free steps after a decrement to zero: index entry read by location,
  digest ownership as a waiter, delete by block number, release, ring push,
* an index with upsert that replaces an existing digest entry, and delete
  that matches on block number,
* a free ring that fails an allocation with Capacity Exceeded when empty.

The start state maps each LBA to nothing or to one of the two contents, one
block per content, each indexed, and puts the other blocks on the ring. All
tasks enter the hazard table in creation order before any of them takes a
step. This loses no ordering, because a task only ever waits on older tasks,
so a late task behaves exactly like an early one that has not moved yet.

.. list-table:: Message model sizes
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - TaskCount
     - 3 (2 in the full mix)
     - chunk tasks, tags never reused
   * - LbaCount
     - 2
     - chunks of one namespace
   * - ContentCount
     - 2
     - chunk contents, and so digests, of one domain
   * - BlockCount
     - 3
     - flash blocks
   * - SlotCount
     - 2
     - index entries
   * - CountLimit
     - 3
     - saturation limit of a reference count (2^32 - 1 in the design)

Invariants and checks:

* Every used block's count equals the L2P entries that name it, plus the
  pins and allocations that tasks hold, plus the decrements that tasks owe.
  At rest this is the L2P count alone.
* Ring and used blocks partition the block space, and L2P names only used
  blocks.
* At most one owner per digest, and at most one index entry per digest. Every
  index entry names a used block that holds its content.
* A pin, back-end read or verify read never reaches a block on the ring, and
  a pin never reaches a block that was reallocated to other content.
* A block is never pushed to the ring while it is indexed or counted.
* A read, and a partial write's old-data read, returns the data of the newest
  older task on the chunk that committed.
* No deadlock: every state other than the finished one has a step.

Every task runs a finite sequence of steps, so the state graph has no cycle
other than the idle step of the finished state, and deadlock freedom gives
termination of every task.

Pipeline model
--------------

The pipeline model is cycle by cycle. Its constant ``Part`` selects the
digest table (1), the hazard table (2) or the block table behind the cache
(3), since checking them together only multiplies independent state.

Both key tables take at most one operation per cycle. An acquire (an insert,
for the hazard table) compares its key in stage 1 against the table as it
stands at the start of the cycle and gets its link: the youngest entry of the
key, or none, in which case it becomes owner (head) when written. A release
compares to find its successor. The entry is written ``WriteDelay`` (1 or 2)
cycles after the compare. The forwarding of the ordering rules is split into
two switches. ``ForwardAcquire`` lets a compare see acquires still in the
pipeline, both as the tail of their key and as the successor of a releasing
entry. ``ForwardRelease`` lets an acquire see a pending release of the
table's tail, which then counts as gone. The hazard owner reads the chunk's
newest data at its commit, and the model asserts that it is the data of the
task that entered just before it.

The block table part has three tags doing a pin or a decrement on two blocks
that share one 64-byte line. The map unit takes the line lock, reads the
line through the cache, modifies the count, issues the line write and
releases the lock at the issue. The cache is one in-order request queue that
answers after any delay. ``LineLock`` switches the lock off.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - constant
     - value
   * - TagCount
     - 3
   * - KeyCount
     - 2 digests or chunks
   * - Rounds
     - 2 acquires per tag in the digest table, 1 insert in the hazard table
   * - WriteDelay
     - 1 and 2
   * - BlockCount
     - 2, in one line
   * - CacheDepth
     - 3 requests

The invariants are one owner per key, every waiter linked to an older live
entry of its key, no two waiters behind one entry, no stale block table read,
and memory counts equal to the true counts at rest. A liveness property
requires that every state can reach the state where every operation has
ended.

Runs
----

The full mix of task kinds at three tasks was stopped at the five-minute
limit with 29 million states explored and more queued, so ``make model``
checks the message model in four runs that each finish within the limit.
Times were measured with ``make model`` on a two-core machine, where the
whole target took 7 minutes 53 seconds. The hazard run is the longest at
204 s, and on a slower machine it should be split by start image like the
store runs.

.. list-table:: Runs of make model
   :header-rows: 1

   * - run
     - contents
     - states
     - time
     - result
   * - protocol_two_tasks
     - 2 tasks, every kind, all 9 start images
     - 545,461
     - 2 s
     - no error
   * - protocol_store_single
     - 3 tasks, writes (trust or verify) and deallocates, images with at most one block in use
     - 11,904,691
     - 97 s
     - no error
   * - protocol_store_double
     - as above, images with two blocks in use
     - 6,869,316
     - 74 s
     - no error
   * - protocol_hazard
     - 3 tasks, trust writes, partial writes, reads and deallocates, all 9 images
     - 17,815,401
     - 204 s
     - no error
   * - pipeline_digest_delay1, _delay2
     - digest table, write 1 or 2 cycles after compare
     - 10,531 / 26,299
     - 1 s
     - no error
   * - pipeline_hazard_delay1, _delay2
     - hazard table
     - 949 / 2,161
     - under 1 s
     - no error
   * - pipeline_block_table
     - block table with line lock
     - 2,676
     - under 1 s
     - no error
   * - pipeline_digest_no_acquire_forwarding
     - ForwardAcquire off
     -
     - under 1 s
     - two owners of one digest
   * - pipeline_digest_no_release_forwarding
     - ForwardRelease off
     -
     - under 1 s
     - waiter linked to a released entry, never granted
   * - pipeline_hazard_no_acquire_forwarding
     - ForwardAcquire off
     -
     - under 1 s
     - two heads on one chunk
   * - pipeline_block_table_no_line_lock
     - LineLock off
     -
     - under 1 s
     - lost count update

In the store runs LBAs and contents are interchangeable, so the start images
are reduced to one of each kind: both LBAs unmapped, one mapped, both sharing
a block, and two blocks. The hazard run keeps all nine images, because a
partial write's merge treats the contents differently.

To make sure the message model's checks can fail, we also ran it at two
tasks with one rule of the protocol broken at a time. Each broke an
invariant, as listed below. These runs are not part of ``make model``.

.. list-table:: Protocol faults and the check that caught them
   :header-rows: 1

   * - fault
     - check that failed
   * - free ring push without the index delete
     - push of a block still indexed
   * - read lookup not waiting for an older deallocate
     - lookup does not see the newest older committed write
   * - commit not waiting for an older read
     - lookup does not see the newest older committed write
   * - pin succeeds on a count of zero
     - push of a live block
   * - digest released at the lookup result instead of after the pin
     - pin reaches a freed block
   * - upsert inserts instead of replacing the digest's entry
     - at most one index entry per digest

Findings
--------

The message model found no violation of the ordering rules at the sizes
above, with the decisions listed in the next section. Every fault in the
table above is one that the rules forbid, so each rule is needed.

The pipeline model confirmed the forwarding of the ordering rules and found
that it must cover releases as well as acquires. The rule as first written
says that a compare links behind operations still in the pipeline. That
covers two acquires in consecutive cycles. It does not cover an owner's
release followed by an acquire of the same key: the acquire sees the owner's
entry, which the release has not yet cleared, and links behind it, while the
release has already looked for its successor and found none. The waiter is
never granted, and everything that waits on that digest hangs. The same
happens in the hazard table when a head commits and a new task on the same
chunk is inserted in the next cycle. Both switches are needed for write
delays of one and two cycles.

Without the line lock two pins on one line both read the same count and one
increment is lost. With the lock released at the issue of the line write,
rather than at its answer, counts stay exact because the cache keeps one
line's accesses in order.

Decisions
---------

The plan left these points open. The models check the protocol with them,
and the RTL must follow them.

1. Digest and hazard table compares see every operation between compare and
   write. A pending acquire of the key is the tail (the youngest wins). A
   table tail with a pending release counts as gone, so an acquire behind a
   lone releasing owner becomes owner. A release's successor may be a pending
   acquire that linked to it.
2. Ownership is released at the pin response on a hit (before the verify
   read in verify mode), at the index location write response on a miss or a
   failed pin, and at the allocate response when the ring is empty.
3. A write, partial write or deallocate leaves its hazard chain when its L2P
   write is answered. The decrement of the old block and any free steps
   follow outside the chain, under the same tag. A read leaves the chain when
   its data is in the buffer, or at its L2P lookup when the entry is unmapped
   or zero.
4. A write that fails with Capacity Exceeded waits for its turn in the chain,
   as a commit does, and leaves it without writing the L2P entry, so younger
   tasks see the data from before it. The sequencer needs the turn because a
   leave counts down only younger entries. The same holds for every other
   failed write (a DMA error, a failed merge read, a DRAM error).
5. The decrement response carries the block's index location. A block with no
   location goes to the ring at once. Otherwise the freeing task reads the
   entry there, and only if it names the block does it queue for that digest,
   delete by (digest, block number) and release. The ring push is always the
   last free step.
6. A pin fails when the count is 0 or equals the limit. A failed pin takes
   the miss path, and its upsert replaces the digest's entry in place. The old
   block keeps its stale location, and its later free finds the entry naming
   another block and skips the delete.
7. When a pin meets a concurrent free of the same block, the two are ordered
   by digest ownership. If the pin comes first, the count stays above zero
   and nothing is freed. If the decrement comes first, the pin fails and the
   freeing task's delete, which waits for the owner's release, finds the
   replaced entry and does nothing.
8. On a verify mismatch the pin is dropped by a decrement. If it reaches zero,
   the task runs the free steps under its own tag while it still holds its
   chain position, then allocates and writes the chunk as a block with no
   index location and no upsert.
9. Allocation sets the count to 1 and the index location to none. The
   location is written after the upsert response and before the release.
10. A read of an unmapped or zero entry returns zeros. A read that entered
    the hazard table after a deallocate of its chunk sees zeros; one that
    entered before it sees the old data, and the deallocate's commit waits
    for that read's data.
11. A partial write reads the old block without a pin. The block cannot be
    freed meanwhile, because only a commit on the same chunk can drop its L2P
    reference and that commit waits for the partial write.
12. The map unit holds a line lock from the read of a block table line to the
    issue of its write, for every block in the line. A second operation on
    the line waits in the map unit, not in the cache.

What the models leave out
-------------------------

The message model has one domain and one namespace, so tenant isolation is
not checked. It leaves out all-zero chunks and Write Zeroes (which commit
like a deallocate with a zero entry), writes with dedup off, flush and FUA,
media errors and their retries (including the return of a failed write's
block to the ring), DRAM error responses, the two-choice buckets, overflow store and table-full
path of the index (one slot per digest is always free), tag reuse,
constant-time holds, chunk buffers and the hash farm. Each server operation
is atomic, and the cache between the servers and DRAM is not modeled. The
count limit is 3. The full mix of kinds is checked at two tasks only, and at
three tasks reads and partial writes never meet verify mode.

The pipeline model leaves out the difference between reads and writes in the
hazard table (every insert waits for the head), shortened keys and their
false matches, back-pressure at the table inputs, the cache's misses and
MSHRs (the cache is an in-order queue with any delay), more than one line,
and cbg_index's bucket locks, which work like the line locks.

Directed tests from the models
------------------------------

Each counterexample found becomes a test. Unless stated, a test starts from
an empty DRAM image in one domain and namespace with 4 KiB LBAs, and ends
with a cache clean and the four checks of the requirements on the DRAM image.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected outcome
   * - back-to-back acquire
     - Two writes of identical 4 KiB content to LBAs 0 and 1, whose digests
       reach the digest table in consecutive cycles (unit test: acquire of
       one key by tags 1 and 2 in cycles n and n+1).
     - Tag 2 is granted only after tag 1 releases. One block is allocated,
       with count 2 at rest, and the index holds one entry for the digest.
   * - release then acquire
     - Unit test: tag 1 owns a digest alone and releases it in cycle n, and
       tag 2 acquires the same digest in cycle n+1. Repeat with the release
       in cycle n and the acquire in cycle n+2, and with the acquire one cycle
       before the release.
     - Tag 2 is granted within a few cycles in every case, and never links
       to tag 1's released entry. The unit's watchdog does not fire.
   * - back-to-back hazard insert
     - Two 512-byte writes to different sectors of one chunk, created in
       consecutive cycles, on a chunk that holds known data. Also a commit of
       the chunk's head in cycle n and a new partial write inserted in n+1.
     - The second write merges the first one's sectors. A read afterwards
       returns both writes' sectors and the old data elsewhere. No task hangs.
   * - line lock
     - Unit test of cbg_map_ref: pins of two blocks in one 64-byte block
       table line, and two pins of one block, issued in consecutive cycles,
       with the cache answering after varied delays.
     - Each count rises by exactly its number of successful pins, and the
       second read of the line is issued only after the first write.
   * - free deletes before push
     - LBA 0 holds content A (count 1). Write content B to LBA 0, then write
       content A to LBA 1.
     - Block A is pushed to the ring only after its index entry is deleted.
       The second write misses, allocates a new block and upserts A.
   * - dying block pin
     - LBA 1 holds content A (count 1). Write A to LBA 0 and deallocate LBA 1
       at once, with the deallocate's decrement arriving between the write's
       lookup and its pin.
     - The pin fails, the write allocates a new block and upserts A,
       replacing the entry. The old block is pushed to the ring with count 0.
       At rest LBA 0 maps the new block with count 1.
   * - pin before release
     - As the previous test, with the deallocate's free steps ready to take
       the digest as soon as the write's lookup returns.
     - The write keeps ownership until its pin answers, so the delete waits.
       Either the pin succeeds (count 2, then 1 after the decrement, nothing
       freed) or it fails and the write takes the miss path. No pin reaches a
       block on the ring.
   * - upsert replaces
     - LBA 1 holds content B. Write B to LBA 0 while LBA 1 is deallocated, so
       that the pin fails on count 0. Repeat with a saturated count (a test
       configuration with a low count limit, or a block table entry preset to
       2^32 - 1 by firmware).
     - The index holds exactly one entry for B, naming the new block. The free
       of the old block finds that entry and deletes nothing.
   * - read after deallocate
     - LBA 0 holds content A. Deallocate LBA 0, then read LBA 0, submitted
       back to back.
     - The read returns zeros. With the read submitted first, it returns A
       and the deallocate's commit waits until the read's data is in the
       buffer.

Extent model
------------

Compression changes the counting and freeing protocol that the message model
checks, because the stored unit becomes an extent (block, slot) and several
extents share a block. ``model/extent_protocol.m`` is a second message model,
written in the same style as the first and run before any RTL of the extent
store. Compression is not built in this revision, so the model checks the
specified protocol, not RTL. We kept it in a file of its own so that the runs
of the released model stay exactly as they were.

The model keeps everything of the chunk model that extents touch: the
sequencer with its digest table and hazard chains, the index, the map unit
and the back end, all exchanging explicit messages, where a response that the
task's phase does not expect is an error. On top of that it contains:

* block lines with slots, a fill pointer, a count of slots used, the open
  and closed states, and per slot the live bit, count, index location, first
  sector, length and the content written there,
* one open block, into which compressed writes are packed, and raw writes
  that take a block of their own, closed at allocation,
* the close of the open block when a compressed write finds no free slot or
  no room, and firmware's close request, which can come at any moment,
* the free steps of the plan: decrement, index read by location, delete by
  (digest, block, slot) under the digest, then the live bit clear and the
  push for a packed extent, or the push alone for a raw one,
* a write that fails after its retries and gives back its slot,
* Capacity Exceeded when an allocation needs a new block and the ring is
  empty,
* writes with dedup on and off, reads and deallocates.

How far a content compresses is fixed in the model. Content 1 compresses to
one sector and content 2 to three, and a write with compression off is raw
(four sectors). With two slots and four sectors per block, two extents of
content 1 use up the slots with room left, two of content 2 overflow the room
with a slot free, and one of each fills the block exactly.

.. list-table:: Extent model sizes
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - TaskCount
     - 3 (2 in the full mix)
     - chunk tasks, tags never reused
   * - LbaCount
     - 2
     - chunks of one namespace
   * - ContentCount
     - 2
     - contents, and so digests, of one domain
   * - BlockCount
     - 3
     - flash blocks
   * - SlotsPerBlock
     - 2 (4 in the design)
     - extents per block
   * - SectorsPerBlock
     - 4 (8 in the design)
     - sectors per block, the size of a raw extent
   * - IndexSize
     - 2
     - index entries
   * - CountLimit
     - 2
     - saturation limit of a count
   * - CloseRequests
     - 1
     - firmware close requests per run

Each run starts from one of five images, with all tasks entering their
chains before any step, as in the chunk model.

.. list-table:: Start images
   :header-rows: 1

   * - image
     - contents
   * - 1 (empty)
     - both LBAs unmapped, every block on the ring
   * - 2 (open)
     - LBA 1 holds content 1, alone in the open block
   * - 3 (shared)
     - both LBAs share the extent of content 1 in the open block, at the count
       limit
   * - 4 (closed)
     - contents 1 and 2 packed into a closed block, one at each LBA
   * - 5 (raw)
     - content 2 raw in a closed block at LBA 2, content 1 in the open block
       at LBA 1

The checks are:

* An extent's count equals the L2P entries that name it, plus the pins and
  allocations that tasks hold and the decrements they owe. At rest a slot
  is live exactly while its count is not 0.
* No sector belongs to two live extents of a block, and every extent lies
  below its block's fill pointer. An allocation never takes a slot that was
  handed out before while the block was allocated.
* The free ring holds exactly the free blocks, the open block is never on
  it, and a block is pushed only when no slot is counted and no packed slot is
  live. At rest every block is free, open or closed with a live extent.
* The index never names a free block, and every entry names an extent
  holding its digest's content with the same first sector and length. At
  rest it names only live extents. L2P
  entries likewise name only live extents with their own sectors. An index
  delete never removes the entry of a counted extent.
* A pin, read or write never reaches a free block or sectors of no live
  extent, and a pin never reaches other content.
* At most one owner per digest and one index entry per digest.
* A read returns the data of the newest older task on its chunk that
  committed.
* No deadlock.

Runs of the extent model
~~~~~~~~~~~~~~~~~~~~~~~~

The full mix at three tasks did not finish within the five-minute limit
(one start image alone passed 7.7 million states in that time), so ``make
model`` checks the full mix at two tasks and runs two families of task kinds
at three tasks, one run per start image. Family 1 has compressed writes with
dedup on and deallocates. Family 2 has the same with content 2 stored raw,
and lets every write fail after its retries. The times below are rumur's own,
from ``make model`` on an eight-core machine that other jobs kept at a load
average between 27 and 53. The largest run took 98 s of its 300 s limit.
The two-task run took 12 s early on, when the machine was nearly idle,
against 44 s under that load.

.. list-table:: Runs of the extent model in make model
   :header-rows: 1

   * - run
     - contents
     - states
     - time
     - result
   * - extent_two_tasks
     - 2 tasks, every kind (writes with dedup and compression on or off,
       write failures, reads, deallocates), all 5 images
     - 1,487,396
     - 44 s
     - no error
   * - extent_pack_empty
     - 3 tasks, family 1, image 1
     - 958,671
     - 29 s
     - no error
   * - extent_pack_open
     - 3 tasks, family 1, image 2
     - 1,276,809
     - 38 s
     - no error
   * - extent_pack_shared
     - 3 tasks, family 1, image 3
     - 2,032,911
     - 85 s
     - no error
   * - extent_pack_closed
     - 3 tasks, family 1, image 4
     - 2,066,569
     - 85 s
     - no error
   * - extent_pack_raw
     - 3 tasks, family 1, image 5
     - 2,075,613
     - 94 s
     - no error
   * - extent_fail_empty
     - 3 tasks, family 2, image 1
     - 1,536,929
     - 50 s
     - no error
   * - extent_fail_open
     - 3 tasks, family 2, image 2
     - 1,319,716
     - 54 s
     - no error
   * - extent_fail_shared
     - 3 tasks, family 2, image 3
     - 2,119,785
     - 76 s
     - no error
   * - extent_fail_closed
     - 3 tasks, family 2, image 4
     - 2,321,940
     - 98 s
     - no error
   * - extent_fail_raw
     - 3 tasks, family 2, image 5
     - 2,092,349
     - 70 s
     - no error

We ran the runs of the chunk and pipeline models again under the same load.
They all passed except protocol_hazard, which had explored 12.2 million of
its states when it reached the 300 s limit, twice. protocol_store_single
went over the limit once and passed once, with 12,187,303 states, and
protocol_store_double passed with 7,270,528 states in 190 s. The chunk model's runs therefore need a machine with less load than
this one had, or a split like that of the store runs.

The runs with a rule switched off are part of ``make model`` and must report
their counterexample. Each runs at two tasks and took under 30 s, build
included.

.. list-table:: Runs that must fail
   :header-rows: 1

   * - run
     - rule switched off
     - check that failed
     - counterexample
   * - extent_live_bit_at_decrement
     - The decrement clears the live bit.
     - push of a block still indexed
     - Write A to LBA 2 (a new packed extent in a new open block), then
       deallocate LBA 2. The decrement takes the extent to zero and clears
       its live bit, firmware's close finds no live slot and pushes the
       block, while the index still names the extent.
   * - extent_open_block_freed
     - The last live bit clear pushes an open block.
     - the open block is never on the free ring
     - A packed write alone in the open block fails, and its give-back
       pushes the block that the map unit goes on packing into.
   * - extent_write_failure_frees_block
     - A failed write gives back its block, as in the released design.
     - push of a block with a counted extent
     - Two packed writes share the open block, and the first one's write
       fails. Its give-back pushes the block while the second holds its
       extent.
   * - extent_delete_by_block
     - The free steps match the index entry on the block alone.
     - delete of the index entry of a counted extent
     - Write A to LBA 2, where LBA 1 holds A alone in the open block, while
       LBA 1 is overwritten. The pin finds A's extent dying, and the new
       extent of A lands in slot 2 of the same block and replaces the entry.
       The free steps of slot 1 then delete the entry of slot 2.

To make sure that the passing runs reach the cases that matter, we also put
a failing assertion, one at a time, at four points of a copy of the model at
two tasks: a raw allocation that finds the ring empty, a compressed one that
finds it empty after its close, a live bit clear that pushes its block and a
write failure's give-back that pushes its block. Each was reached. A close
that pushes its block is reached too, since the first rule in the table
above fails there. These probes are not part of ``make model``.

Findings of the extent model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the rules of the plan and the decisions below, the model found no
violation at the sizes above. Each of the four rules in the table above is
needed, because breaking it gives a counterexample.

Two of them confirm the plan. The live bit must stay set until after the
delete, or a close frees a block that the index names. A failed write must
give back its slot, not its block, or it frees its neighbours. The other two
are rules the plan implied and the model made precise. An open block whose
extents have all died must stay allocated until it is closed, and the delete
and the free steps' index read must match (block, slot), not the block alone,
because a pin that finds an extent dying can store the new extent in the same
open block.

While writing the checks we first required every counted extent with an
index location to find its own digest's entry there. That is not true, and
the model showed why. An extent whose pin saturated is replaced in the index
by a new extent and keeps its stale location, and when the new extent dies
its free deletes that entry. The stale location is harmless, because the
old extent's own free later finds no entry naming it and deletes nothing, as
decision 6 of the chunk model says, so we dropped that check.

Decisions for extents
~~~~~~~~~~~~~~~~~~~~~

The plan left these points open. The model checks the protocol with them,
and the RTL must follow them.

1. A compressed allocation that finds no room closes the open block before
   it reads the ring, so a block that this close pushes can serve the same
   allocation. An empty ring then fails the chunk with Capacity Exceeded,
   and the close stands.
2. The decrement never touches the live bit. Its answer carries the index
   location and whether the extent is raw, so the free steps need no other
   read of the line.
3. The last free step of a packed extent is one read-modify-write of the
   line that clears the live bit and, if the block is closed and no slot is
   live, pushes the block. A close is another read-modify-write of the same
   line, so the two are ordered by the line lock, and whichever comes second
   pushes. A raw block is pushed without a line write.
4. Slots are handed out by the count of slots used in the line and sectors
   by the fill pointer, and neither ever moves back. Dead slots of an open
   block stay dead until the block has been through the ring.
5. A failed write takes its slot's count from 1 to 0 and then acts as the
   last free step. It releases its digest after that, and then waits for its
   turn in the chain and leaves it without an L2P write, as a chunk that
   meets Capacity Exceeded does.
6. Firmware's close request is a map unit operation like any other. It takes
   each open block's line lock in turn, and allocations go on around it.

What the extent model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model has one domain, so the open blocks of several domains, which share
only the ring, are not checked against each other. It has two slots and four
sectors per block instead of four and eight. Compression is instantaneous and
its result is a fixed function of the content and the mode. It leaves out
verify mode and decoder errors (a verify mismatch stores through the same
path as a failed pin), partial writes and their merges, all-zero chunks,
flush and FUA, media errors on reads, DRAM errors, a full index, tag reuse,
constant-time holds, resets and firmware's rebuild. Each map operation is
atomic, which stands for the line lock, and the on-chip copy of the open
block is not modelled apart from its line. At three tasks reads and writes
with dedup off are not checked, and every write has dedup and compression on.

We did not change the pipeline model. With extents a block line holds one
block, so the line lock becomes a block lock, and the close and the live bit
clear take the same lock path as a pin, which the block table part checks.

Tests to be written from the extent model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample becomes a test. None of these tests is written yet,
because they need the RTL of the extent store. Unless stated, a test runs
in one domain and a compressing namespace with 4 KiB LBAs, and ends with
BLK_CLOSE, a cache clean and the checks of the DRAM image with extents.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected outcome
   * - ``extent_close_meets_free`` (unit test of cbg_map_ref, and top level
       ``lz4_close_meets_free``)
     - LBA 0 holds a compressible chunk A alone in the open block. Deallocate
       LBA 0 and write BLK_CLOSE, with the close landing between the
       decrement and the delete. In the unit test: MapDecrement to zero,
       MapCloseAll, then MapClearLive, and the same with the close last.
     - The block is pushed to the ring once, after the index delete, by
       whichever of the close and the live bit clear comes second.
   * - ``lz4_open_block_all_dead``
     - Write two compressible chunks to LBAs 0 and 1, then deallocate both,
       then write a third chunk, and only then BLK_CLOSE.
     - The open block is not pushed while open, the third chunk is packed
       after the dead slots, and the block reaches the ring only after the
       close and the third chunk's deallocate.
   * - ``lz4_packed_write_fault``
     - Two compressible chunks packed into one open block, with media errors
       on all three attempts of the second one's write.
     - Write Fault for the second chunk only. The first reads back intact
       with count 1, the block stays open, and after the first chunk's
       deallocate and BLK_CLOSE the block is pushed once.
   * - ``lz4_dying_slot_same_block``
     - LBA 1 holds chunk A alone in the open block. Write A to LBA 0 while
       LBA 1 is overwritten with other data, so that A's pin fails.
     - The new extent of A takes a later slot of the same block and the
       index names it. The free of slot 0 deletes nothing, and a later write
       of A to LBA 2 is a duplicate of the new extent.
   * - ``lz4_raw_free`` (unit test of cbg_map_ref, ``extent_raw_free``)
     - Free a raw extent and a packed extent, counting line writes.
     - The raw block is pushed with no write of its line, and the packed
       extent's free writes its line once more than the raw one.
