PRP walking and host data movement
==================================

cbg_prp_dma takes checked I/O commands from cbg_sq_fetch and turns each one into chunk
tasks for cbg_inflight. Later it moves each task's data between host memory and the
task's chunk buffer when the sequencer asks for it. Firmware's admin data moves use the
same engines.

The PRP design is split into these blocks:

=====================  ================================================================
Module                 Job
=====================  ================================================================
cbg_prp_split          per-namespace command queues, picks and task creation
cbg_prp_split_lists    range-list passes of a DSM at the head of its queue
cbg_prp_split_task     task and split FIFOs, task records, SGL walk starts, prefetch
                       offers and cursors
cbg_prp_ranges         DSM range list check and single-range reads
cbg_prp_resolve        task records, PRP list reads, page pieces of a DMA request
cbg_prp_task_queue     resolved tasks queued per namespace, round robin to the engines
cbg_prp_host_read      host reads into buffer lines, up to 64 tasks in flight
cbg_prp_host_write     buffer lines (or zeros) out to the host, write responses
=====================  ================================================================

Task creation
-------------

Every namespace has its own command queue of four entries, and cmd_ns_ready[ns] is
asserted while it has room. The splitter picks a namespace in round robin among those
whose head command can get a tag and, for Read and Write, a buffer. It then creates one
task per cycle for that command, raising tag_alloc_valid (and buf_alloc_valid) only
while the namespace's ok bits are set, so both grants land in the same cycle. If the
namespace runs out of tags or buffers while another namespace could go ahead, the
command's progress is parked and the other namespace is served. Tasks of one namespace
therefore leave in dispatch order, and the tasks of one command in chunk order.

A task covers one 4 KiB chunk. Chunk c covers LBAs 8c to 8c+7 in the 512-byte format. A
command with SLBA 13 and 12 blocks gives three tasks: chunk 1 with sectors 5 to 7
(mask ``0xe0``), chunk 2 with sectors 0 to 7 (mask ``0xff``) and chunk 3 with sector 0
(mask ``0x01``). In the 4 KiB format every task has the mask ``0xff``.

=====================  ==================================================
Command                Tasks
=====================  ==================================================
Read, Write            one per chunk touched, with a buffer
Write Zeroes           one per chunk touched, no buffer
Flush                  one, chunk 0, sectors 0, no buffer
DSM with deallocate    one Deallocate task per chunk of every range
DSM without it         none (task_count 0)
=====================  ==================================================

cmd_split is offered once the command's last task has left the task FIFO, so it never
overtakes a task_new. A PRP1 that is not dword aligned, a PRP2 with an offset when it is
the second data page, or a PRP list pointer that is not qword aligned ends the command
with Invalid PRP Offset and no tasks.

Dataset Management
------------------

A DSM with the deallocate attribute is handled in two passes, both in cbg_prp_ranges
and both apart from task creation.

The check pass starts once the DSM is at the head of its namespace queue. The splitter
reads the command from the queue RAM in a cycle without a pick and hands PRP1, PRP2,
the range count and the namespace's ``size_lbas`` to the checker. The checker reads the
whole list in one burst, or two when it runs from the PRP1 page into the PRP2 page, and
looks at the four ranges that end in each beat (a range at a dword offset can straddle
two beats, so the previous beat is kept). Each range's start plus length is compared
with the size in a three-stage pipeline, one beat per cycle. The result is LBA Out of
Range if any range ends past the namespace, Data Transfer Error if any beat had an error
response, and success otherwise. One list is checked at a time.

Until its check has passed, the DSM's namespace is not eligible in the splitter's round
robin, so the other namespaces go on. A failed check ends the DSM with that status and no
task, so the command has no effect. A range that ends exactly at the namespace end
passes.

The creation pass then runs in the namespace's own turns. Range i sits at byte
``offset(PRP1) + 16i`` of the list. The fetcher reads it with one single-beat read, a
two-beat burst when it straddles two beats of a page, or two reads when it straddles
the end of the PRP1 page, and puts it into the namespace's range slot. When the splitter
needs a range that is not in the slot, it parks the DSM with its progress, just as it
parks a command that runs out of tags, and the namespace becomes eligible again when the
range arrives. The next range is asked for as soon as the current one is used up. Ranges
of zero length create no task. An error response on a range read at this point ends the
DSM with Data Transfer Error after the tasks created so far.

Reading one range per host round trip is slow for a long list (a list of 256 ranges
takes 256 round trips), but it costs no storage beyond one slot per namespace and never
holds up another namespace.

Data movement
-------------

Each task's record (PRP1, PRP2, byte offset in the transfer, length, first line, list
entry count) is written into a RAM indexed by tag when the task is created. A DMA
request reads the record and works out the one or two host page pieces of the task.
For example, a 4 KiB task at transfer offset 8 KiB of a command whose PRP1 has offset
0x804 covers bytes 0x804 to 0xfff of data page 2 and bytes 0 to 0x803 of page 3.

List entries on the first list page are read with up to 8 reads in flight. Entries
behind a chain pointer are found by following the chain one read at a time. A chain
pointer only needs qword alignment, and its offset sets how many entries its page
holds. An entry with an offset gives Invalid PRP Offset and an AXI error on a list read
gives Data Transfer Error, both in the DMA response of the task.

=================  ============================================================
AXI read IDs       Use
=================  ============================================================
0 to 63            task data, both pieces of a task on one ID
64 to 71           first-page list entries
72                 chain walker
126                DSM list check
127                DSM single ranges
=================  ============================================================

The read address sources (task data, list entries, the chain walker, the DSM
range reads and, with SGL, the walker, the SGL resolver and SGL task reads)
share one round-robin arbiter. The host AXI mux gives the unit the room left
under its read bound (``host_ar_room``), and a source takes part in the
arbitration only when its burst fits in that room. We mask each source rather
than the arbiter's output, because a data read that did not fit would
otherwise keep its grant and hold list reads behind it, which stalls the
resolver for every namespace. The room only grows while a read is offered, so
a source that fits stays eligible until its address is taken.

The read engine lands beats in buffer lines. A line is built from the tail of the
previous beat of the same ID (kept in a 64-entry RAM, with a bypass for back-to-back
beats) and the head of the current beat, so host data at any dword offset is
realigned. A DmaToBuffer writes only the lines of the task's sectors, and its response
follows the last accepted line write. The read engine sustains one beat per cycle, and
an AXI error on any beat of a task turns its response into Data Transfer Error.

The write engine reads lines from the buffer, shifts them to the host lanes and sets the
strobes. A buffer read is issued only when the W FIFO has room for its line, because
read data cannot be held back. It streams one task at a time, taken from the task
queue, and keeps up to 16 tasks waiting for write responses. The response of a
DmaToHost or DmaZeroHost follows the B of its last burst. W beats can run ahead of
their AW.

Once every buffer read of a task is issued, the engine takes the next task and
starts its buffer reads while the last lines of the current one are still on their
way, so beats of back-to-back tasks follow each other with a gap of one cycle. The
beat side keeps the next task's shape (offset, length, line and beat counts) until it
has finished the current task. Two cases wait instead. A task whose last beat is a
flush beat (data that ends past its last buffer line's host beat) needs a cycle
without a line, so the next task's reads start only after it. Zeros are made at
issue rather than read, so a DmaZeroHost starts only when the beat side is free.

Admin moves (admin_dma) take the reserved buffer and the firmware's PRP1 and PRP2, one at
a time, and answer on admin_dma_rsp.

Namespace queues
~~~~~~~~~~~~~~~~

The resolver takes DMA requests in arrival order, one every two or three
cycles when no list entry is needed, and never waits for a data engine. Each
resolved task (its descriptor of one or two host pieces) goes into the task
queue, which keeps one linked list per namespace and direction. The
namespace of every tag is noted at task creation in a small RAM that the
resolver reads together with the task record. The descriptor is stored in a RAM indexed by tag, and the links in a second RAM
of one tag per tag, so a list costs only its head and tail registers. A task
has at most one DMA request at a time, so the RAMs never fill. An admin move
waits in a register of its own and takes its turn like a 33rd namespace. The
descriptor RAM (one 178-bit entry per tag) takes six 128 x 64 register-file
macros in the full configuration and three 64 x 64 ones in the layout
configuration, where the unit with SGL then holds 50 macros. The link RAM and
the namespace table stay in flops.

Each engine has one output register in front of it. For reads the queue
fills it whenever it is empty, picking the next namespace in round robin
among those with a read waiting. For writes it waits until the write engine
asks for its next task, which the engine does when it is idle or has at most
four buffer reads of its current task left to issue. So the follower is
chosen only in the last few cycles of the current task, and a task that
arrives earlier still gets its turn. A pick takes three cycles (grant, RAM
read, output register), which overlaps the tail of the current task, so the
queue adds no gap to the stream. The read and write sides share the
RAMs' read ports and alternate when both pick in one cycle.

This gives the bound of the interface specification. Say namespace B's task
reaches the head of its queue while k other namespaces have tasks of the same
direction queued. Before it starts, at most k + 3 tasks of other namespaces start: one
of each of the k namespaces in the round robin, and up to three that were on
their way already. For writes these are the tasks in the engine (one forming beats and
one whose buffer reads have started, or a task of one sector whose beats all
still wait in the W FIFO) and the follower already chosen. For reads they are
the task sending its read addresses and the one chosen to follow it. A PRP
task streams at most 65 beats (4 KiB at a dword offset), and the engine leaves
at most a few cycles between tasks, so we budget 75 cycles per task. For example, with one namespace flooding DmaZeroHost tasks
and the host taking a beat every cycle, B's DmaToHost starts after at most 4
of the flood's tasks, about 300 cycles after it was queued, however long the
flood's queue is. For reads the same count holds for the read addresses,
and the time depends on how fast the host takes them.

The resolver itself still runs in arrival order. A request whose pages need
list entries holds the requests behind it only while the first-page slots
are all busy or the chain walker is busy, which depends on host read latency
and not on how much data other namespaces have queued.

SGL addressing
--------------

With the configuration's ``Sgl`` field set to 1 the unit also moves the data
of commands whose DPTR holds a scatter-gather list. The rules the host sees are
in the interface specification, section "SGL addressing". With ``Sgl`` at 0
none of the blocks below is built and the unit is exactly the PRP design above.

A PRP task finds its host pages by arithmetic on PRP1, PRP2 and its offset in
the transfer. An SGL task cannot, because where chunk k starts in the list
depends on every descriptor before it. So each list is walked twice. At task
creation the walker finds where every task's data starts and stores that
position (the cursor) in the task record. At each DMA request the resolver
reads the list again from the task's cursor and turns it into host pieces,
which two SGL engines move. The released PRP engines stay as they are and keep
serving PRP tasks and admin moves.

=====================  ================================================================
Module                 Job
=====================  ================================================================
cbg_sgl_walk           walk at task creation, cursor queue per namespace
cbg_sgl_walk_fetch     list reads of the walker and its prefetches, window states,
                       read IDs
cbg_sgl_resolve        walk at DMA time, task contexts with piece FIFOs
cbg_sgl_host_read      host pieces into buffer lines, one read ID per context
cbg_sgl_host_write     buffer lines (or zeros) out to host pieces, Bit Buckets skipped
cbg_prp_write_merge    PRP and SGL write engines onto the one host write channel
cbg_prp_dsm_move       Dataset Management range lists over SGL, moved into a chunk
                       buffer, checked and read from there
cbg_prp_dma_sgl        the blocks above wired together, with the chunk buffer and host
                       write ports they share with the PRP engines
=====================  ================================================================

Cursors
~~~~~~~

A cursor names the descriptor that holds the task's first byte, how many of its
bytes come before the task, and where the rest of its segment lies (the address
of the next descriptor, how many descriptors the segment still holds and
whether it is the last segment). The first task's cursor is SGL1 itself, so a
command of one chunk needs no walk at task creation. A cursor may also stand on
a Segment or Last Segment descriptor that is still to be followed, or on a Data
Block whose bytes are all used, and the reader then moves on. The record of an
SGL task holds its namespace, length, first buffer line and cursor, and takes
the place of the PRP fields in the same record RAM, which is wider when SGL is
built.

Walk at task creation
~~~~~~~~~~~~~~~~~~~~~

When a command of more than one chunk reaches the head of its namespace queue,
the splitter starts its walk. The walker keeps a small window of list beats and
a cursor queue for each namespace. It steps one descriptor per cycle through a
pipeline shared by all namespaces, in round robin among the namespaces that
have a descriptor in their window and room in their queue. Each time the bytes
walked reach the start of the next task (the first task's length, then every
4,096 bytes) it pushes that task's cursor. After the last task's cursor it
pushes an end entry, or in place of a cursor an end entry with the error that
stopped the walk. The end entry waits until every list read of the walk has
returned.

The splitter reads the head entry of the namespace it is serving in one cycle,
creates the task with it in the next and pops the entry, and it reads the next
entry only after the pop, so an SGL command creates a task every third cycle.
A namespace whose next entry is not there is parked with its progress, as for
a lack of tags or buffers, and the splitter serves the other namespaces. cmd_split is offered after the end entry, with the number of
tasks created and the entry's status.

Each namespace has at most one walk at a time. List beats are read whole and
aligned, and several namespaces' reads are in flight at once on the walker's
eight IDs.

List prefetch
~~~~~~~~~~~~~

A walk that starts when its command heads the queue would first wait a host
round trip for the beat that SGL1 points to, so a namespace fed only with SGL
commands of several chunks would split about one command per round trip. To
avoid this, the walker reads that first beat ahead for the commands queued
behind the head, and their walks then run back to back.

Every namespace has four beat windows of two beats each, one per queue slot
modulo 4 (queue slots 0 and 4 share window 0, and so on). A walk uses the
window of its command's queue slot. A prefetch writes the first beat of a later
command's list straight into that command's window, in the half given by bit 6
of SGL1's address, so the walk finds the beat in place when it starts and
nothing is copied. When the segment that SGL1 points to reaches into the next
beat (a 32-byte segment at offset 0x30, for example), that beat is offered
right after the first and goes into the other half. The windows sit in the walker's eight lane RAMs, which are 256
entries deep (32 namespaces, four windows, two beats).

A command gets a prefetch when all of these hold:

- it is a Read or Write of more than one task,
- its SGL1 is a Segment or Last Segment of subtype 0 with a qword-aligned
  address and a length that is a non-zero multiple of 16,
- it sits at position 1, 2 or 3 of its namespace queue.

The head is walked already, and a command at position 4 or later shares its
window with a command ahead of it. So each namespace keeps at most three
prefetched windows beside the window of its running walk. Commands whose SGL1 is
a Data Block need no list read, and an SGL1 of another shape is left to the
walk, which fails it.

The splitter reads a candidate from its queue RAM in a cycle that picks, range
checks and walk starts leave free, choosing round robin among the namespaces,
and offers the read to the walker two cycles later. The walker takes the offer
only if it can load the read in that same cycle. Its read address register and
an ID must be free, no walk read may be loaded in that cycle, the namespace's
read rules below must allow it, and the window half must wait for no read. An
offer that is not taken is dropped and made again later, so a namespace whose
reads are held never blocks the prefetches of another. The splitter keeps two
bits per queue entry (first beat taken, all beats taken), and it offers the
commands of a namespace in queue order, so the nearest command gets its beats
first. A beat that was not prefetched by the time its walk starts is read by
the walk itself.

Walk reads and prefetches share the eight IDs and one set of rules. A
namespace has at most two list reads in flight, counting both kinds, and it
may have the second only while two IDs stay free after it. So it still takes
six namespaces with slow lists to hold every ID. A walk read is loaded before
a prefetch.

Prefetches are tagged with the command's slot number (``cmd.slot``), and so is
the walk start. Each window keeps the tag of its prefetches. When the walk that
starts in the window carries the same tag, it takes the beats over, whether
they have arrived or are still in flight. The walk's end entry then waits for
those reads like for any read of the walk, so a command that fails on its first
descriptor still ends only after its prefetched beats have returned, and its
cmd_split and CQE come later. When the tags differ, the beats belong to a
command that is not walked in this window. A beat that has arrived is
discarded, and a read still in flight is marked so that its beat is dropped
when it arrives. Until then its window half counts as busy, so the new walk
reads that beat itself only afterwards and waits for the dropped read before
its end entry. A prefetch of another command into the window likewise
discards what an earlier command left there. The splitter always walks a prefetched command in its own
window, so the tag is a guard that keeps a stray beat out of another command's
walk. List reads in flight, prefetches included, hold the idle flag low.

Walk at DMA time
~~~~~~~~~~~~~~~~

cbg_prp_resolve reads the task record as for a PRP task and hands an SGL
record to the resolver. The resolver keeps waiting requests in a store with
room for one request per tag, in arrival order per namespace, and starts a
request on one of its eight contexts. A namespace that holds no context may
take any free one. A namespace that already holds some may take another only
while two stay free after it, and never more than four. So two namespaces with
slow lists hold at most five contexts between them, and a request of a third
namespace never waits for their list reads.

A context reads the list from the cursor with a window of two beats and its own
read ID, and emits the task's pieces in buffer order into its piece FIFO. A
piece is a run of host bytes inside one 4 KiB host page, with its offset in the
chunk buffer, or a run of Bit Bucket bytes. An error ends the stream with an
error mark, which waits until every list read of the context has returned. The
context then waits until the engine that took its last piece has answered the
task.

Data movement
~~~~~~~~~~~~~

The SGL read engine takes DmaToBuffer pieces from any context with one ready
and issues one burst per piece on the context's data ID, so all beats of a
task return in order. It keeps the queue of each ID's pieces, shifts each
piece's bytes to their place in the buffer line and writes a line once all of
its 64 bytes are there, since the buffer macros have no write mask. After an
error mark it waits for every beat already issued on the ID, drops the partly
built line and only then answers, so the next task on that ID starts clean.

The SGL write engine takes DmaToHost and DmaZeroHost pieces. At every burst
boundary it may switch to any context with a piece ready, so one context
waiting for its list never holds the others. Each piece is one burst on the
context's write ID, with the bytes moved from their buffer lanes to the host
lanes and the strobes set to exactly the piece. Bit Bucket pieces are dropped
with no burst. A task is answered once its last piece is taken and every
write response of its bursts has returned, so a task that lies wholly in Bit
Buckets is answered at once. Tasks of different contexts are answered in the
order they finish.

The write merge takes bursts from the PRP and the SGL write engines in round
robin and records the order of their write data when it first offers the
address, so write data never waits for the host's AWREADY. Whenever both
engines have a burst waiting they alternate, so a PRP task of 4 KiB (at most
two bursts) waits at the merge for at most two SGL bursts, and each SGL
burst for at most one PRP burst. The SGL engine itself goes round its
contexts burst by burst, and a namespace holds at most four of the eight
contexts.

=================  ============================================================
AXI IDs            Use when SGL is built
=================  ============================================================
reads 80 to 87     walker list reads
reads 88 to 95     resolver list reads, one per context
reads 96 to 103    SGL task data, one per context
writes 16 to 23    SGL task data, one per context
=================  ============================================================

Dataset Management over SGL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The PRP checker reads a range list straight from the host, and its beat
parser needs every range inside one or two known beats. An SGL list can split
a range over Data Blocks of 4 bytes in different segments, so we first move
the whole list into a chunk buffer with an ordinary SGL DMA, and the checker
and the range reads of task creation then work on buffer lines, where range i
is always bytes 16i to 16i+15 of line i/4. cbg_prp_dsm_move does this inside
cbg_prp_split_lists. A DSM without the deallocate attribute reads no list,
and PRP lists keep the path above.

A DSM with deallocate and an SGL is flagged in the queue entry when it is
pushed. At the head of its queue it is launched in a cycle without a pick,
like a PRP check, but only while buf_ns_ok is set for its namespace and no
other move is being started. The next cycle the command comes out of the queue
RAM into the move's start register, and the move takes a buffer for the
namespace on the splitter's allocation port in a cycle in which the splitter
allocates nothing. If buf_ns_ok has fallen meanwhile, the start register is
given up and the namespace is launched again later, so the start register is
never held for a namespace without buffers.

The move is an SGL request with op ``DmaListToBuffer``, the namespace in the
tag field, length 16(NR + 1), first line 0 and SGL1 as its cursor, exactly
like the first task of a command. It reaches the resolver through a round
robin with the SGL requests of cbg_prp_resolve. The resolver's waiting store
has one entry per tag plus one per namespace for moves, so a move waits in its
own namespace's queue and takes a context under the same rules as any SGL
task. Its list is read on the context's IDs and its pieces go to the SGL read
engine like DmaToBuffer pieces, and a Bit Bucket fails as it does in a write.
The read engine writes the last line even when the list ends inside it, and
the bytes past the list in that line are undefined. When the list's last beat
completes one line and starts the next, the next line is written from the
partial line in a later cycle of the merge stage, before the answer. The
write engine never sees a range-list piece. Its answer is steered to
cbg_prp_dsm_move instead of the DMA response, by a flag per context that
records the op of the context's pieces. The resolver holds the last piece
until the context's list reads have returned and the read engine answers
after the last beat, so every host read of the list has returned when the
move is answered.

A failed move sets the namespace's list status to the move's status, so the
splitter ends the DSM with no task. A good move waits for the buffer check,
which serves one namespace at a time in round robin. It reads lines 0 to
ceil((NR + 1) / 4) - 1 of the buffer on the DMA unit's chunk buffer read
port, which it shares in round robin with the PRP and SGL write engines, and
compares every range's end with the namespace size in three stages (extract,
add, compare), four ranges per line. The check never waits on host memory. A
list of 256 ranges is checked in about 64 cycles plus the buffer's read
latency, if the write engines leave the port free.

Task creation then asks for one range at a time as for a PRP list, and the
move reads its line from the buffer into the namespace's range slot in
cbg_prp_ranges. A buffer read cannot fail, so the creation pass of an SGL list
never ends with Data Transfer Error. When the DSM leaves the splitter (after
its last range was used, or at once after a failed move or check), the move
returns the buffer with a BufRelease on the DMA unit's own release port.
cbg_top passes it to the chunk buffer in a cycle in which cbg_inflight sends
no buffer reference. cbg_inflight sends one reference for each reader of a
buffer that has been filled or read line by line, so such cycles come often.

=================  ============================================================
Port               Use
=================  ============================================================
buf_ref_valid      the DMA unit returns a range-list buffer
buf_ref_ready      cbg_top takes it, in a cycle with no reference of the
                   sequencer
buf_ref            buffer id and BufRelease
=================  ============================================================

The move keeps per namespace the buffer id, the range count, three flags
(started, moved, checked) and the list status, and one start register for
the command being started. Without SGL none of it is built and buf_ref_valid
stays low.

Reset
-----

All control state is reset. The readies of dma_req, admin_dma, host R and host B stay
low, and those inputs are ignored, until the first cycle after rst_n rises (the common
``cbg_port_open`` block). dma_idle is
low in reset and rises once nothing is queued or in flight.

Verification
------------

The testbench in dv/unit/prp_dma connects cbg_prp_dma to cbg_chunk_buf and models the
host memory (random latency, out-of-order IDs, interleaved beats, back-pressure and
error pages), cbg_sq_fetch and cbg_inflight. Expected tasks, statuses and bytes come
from a model of the command in the testbench.

==============  =======================================================================
Test            What it covers
==============  =======================================================================
prp_shapes      every PRP shape (one page, two pages, list, chained list, list offset)
                at four PRP1 offsets in both formats, then random commands of 512 B to
                128 KiB, with byte checks both ways and guard bytes around reads
zero_dealloc    Write Zeroes, Flush, DSM with and without deallocate, DmaZeroHost
errors          PRP1 offset, list entries with offsets, AXI errors on data, list and
                range list reads
list_error      AXI errors on first-page and chained PRP lists among good reads and
                writes of four namespaces, checked task by task, no hang
dsm_check       a range past the end (no task, LBA Out of Range), a range ending
                exactly at the end, list read errors on either page (no task), and
                a list whose reads take 3,000 cycles beside writes of other
                namespaces, which must split within 2,500 cycles both while the
                list is checked and while its tasks are created
ns_round_robin  namespace 0 goes on while namespace 1 has no buffers
throughput      48 writes of 32 KiB with a fixed host latency and no back-pressure
admin           admin moves both ways with random offsets and lengths
chunk_buf       prp_shapes traffic with random reads and writes on the other buffer
                ports, checking data, read latency and buf_nonzero
reset           three resets in mid-traffic, each followed by an admin move offered in
                the first cycle after reset and a new batch of random commands
ns_writes       namespace 0 has 32 DmaToHost tasks queued when namespace 1 asks for
                one, which must start within 3 of namespace 0's tasks and the
                cycles of the bound
ns_zero         the same with namespace 0's tasks as DmaZeroHost
ns_reads        the same for DmaToBuffer, with the host taking a read address only
                every 32 cycles so that namespace 0's reads queue, counted in read
                addresses of namespace 0 ahead of namespace 1's
ns_mixed        random commands of six namespaces with some namespaces much busier
                than others, checking every byte and the bound for every task
==============  =======================================================================

Every test also checks buffer ownership (no buffer handed out while held, with random
BufHold and BufRelease) and that dma_idle is high at the end. Every line of
``tests.txt`` (34 runs) passes in Verilator and in the simulator. With
``+read_room=N`` the testbench keeps the host read room as the host mux does,
against a bound of N beats (64 to 200 in the test list), and with
``+room_swing`` that bound moves between 64 and N. The throughput test
measures 63.1 bytes per cycle over 1.5 MiB of host reads (24,576 lines in 24,912
cycles) and fails below 60. The host write stream of 48 reads of the same size
reaches 63.0 bytes per cycle (24,576 beats in 24,959 cycles) and fails below 60.2.

The namespace tests count, for each task, the starts of other namespaces'
tasks of the same direction from the cycle the task reaches the head of its
namespace's queue, which the testbench sees inside the unit. They fail when
that count exceeds one per other namespace plus three. The directed tests
also fail when namespace 1 waits longer than 4 tasks of 75 cycles plus 40.

==============  =============  =================================================
Test            Tasks ahead    Cycles from queued (from request)
==============  =============  =================================================
ns_writes       0              40 (42)
ns_zero         0              29 (31)
ns_reads        1              125 (127), host taking an address every 32 cycles
==============  =============  =================================================

Both simulators give these figures, on both seeds of each test. In
``ns_mixed`` no task saw more than one start beyond one per other namespace
(seeds 1 and 2, both simulators).

The same testbench is built with ``Sgl`` = 1 as ``dv/unit/prp_dma_sgl``, which
runs the PRP tests again, some of them mixed with SGL commands, and these:

==============  =======================================================================
Test            What it covers
==============  =======================================================================
sgl_shapes      every list shape in both formats and directions, with guard bytes around
                every host piece, including a 512-byte-format write at SLBA 13 of 12
                blocks over Data Blocks of 1,020, 4 and 5,120 bytes
sgl_errors      every descriptor error, AXI errors on list reads and the descriptor
                bounds (looping and byte-free lists), at task creation and at DMA time
sgl_bucket      Bit Buckets covering a whole task and ending one, for DmaToHost and
                DmaZeroHost
sgl_mark        a list error mid-line followed by another namespace's task on the same
                read ID, whose bytes must be exact
sgl_park        slow lists of one namespace while other namespaces split and move data
sgl_mixed       random PRP and SGL commands of several namespaces
sgl_dsm         deallocates over SGL beside PRP deallocates of other namespaces, in both
                formats: ranges split over Data Blocks of 4 to 160 bytes in segment
                chains through a Last Segment or ending in a Segment, SGL1 a Data
                Block, ranges past the end and ending exactly there, every list fault
                (no task, with a range past the end in half of them), and a list whose
                reads take 3,000 cycles while namespaces 1 to 3 split a PRP DSM, two
                SGL DSMs and writes within 4,000 cycles
sgl_throughput  48 SGL writes of 32 KiB, with SGL1 a Data Block and a Last Segment of
                two Data Blocks
sgl_prefetch    64 SGL writes of 32 KiB on namespace 0 with SGL1 a Last Segment of two
                Data Blocks, once with every task released at once (split rate, at
                least 0.2 tasks per cycle) and once with the data moved (at least 21
                bytes per cycle)
==============  =======================================================================

The testbench also checks that list reads use the walker's and the resolver's IDs and
stay inside the beats of their segments, and that no list read of a command is out at
its split or at its last DMA response. For an SGL DSM no read of its list or its range
bytes may be out at its split, every range-list buffer must be returned, and none may be
handed out while held. The expected result of an SGL DSM comes from the testbench's own
walk of the list. SGL writes moved 63.1 bytes per cycle with SGL1 a
Data Block and 61.6 with a Last Segment of two Data Blocks (simulator).

The split pass of ``sgl_prefetch`` shows the list prefetch at work. The splitter takes
three cycles per SGL task and about nine more per command, which limits 32 KiB
commands to about 0.24 tasks per cycle whatever the walker does. The pass split 512
tasks at 0.236 and 0.232 tasks per cycle in the simulator and at 0.235 and 0.228 in
Verilator (seeds 1 and 2), so the walks of one namespace follow each other with almost
none of the 41-cycle list round trip showing.
With the prefetch offers switched off in a copy of the RTL, the same pass split at 0.105
tasks per cycle, one command per round trip. The data pass wrote 62.5 bytes per cycle
into the chunk buffers.

Each SGL block also has a testbench of its own (``sgl_walk``, ``sgl_resolve``,
``sgl_read`` and ``sgl_write``, the last also for the write merge), with a reference of
the walk or of the engine's bytes written from the rules. The ``sgl_read`` test
``lists`` moves range lists of 16 to 4,096 bytes over every piece size, with marks and
AXI errors, so that many of them end inside a line. The walker's testbench offers
prefetches for the walks queued behind each running walk, as the splitter does, and
adds these tests:

==============  =======================================================================
Test            What it covers
==============  =======================================================================
prefetch        400 walks of six namespaces, half of them with a list in one beat, at
                a host latency of 20 to 120 cycles; a prefetched one-beat walk must
                read nothing while it runs
prefetch_end    walks that leave their queue with the prefetched beat still out or
                arrived, their window taken by another walk whose first beat lies in
                the same half (the beat must be dropped and idle must stay low until
                it returns), and walks that fail on their first descriptor while
                their prefetched beat is held for 700 cycles (the end entry must come
                after it)
prefetch_ids    ``slow_four`` with three prefetched walks queued behind each held
                walk: other namespaces still get IDs, and no namespace has more than
                two reads out
==============  =======================================================================

