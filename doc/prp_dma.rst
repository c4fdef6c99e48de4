PRP walking and host data movement
==================================

cbg_prp_dma takes checked I/O commands from cbg_sq_fetch and turns each one into chunk
tasks for cbg_inflight. Later it moves each task's data between host memory and the
task's chunk buffer when the sequencer asks for it. Firmware's admin data moves use the
same engines.

The unit is split into five blocks:

=====================  ================================================================
Module                 Job
=====================  ================================================================
cbg_prp_split          per-namespace command queues, task creation
cbg_prp_ranges         DSM range list check and single-range reads
cbg_prp_resolve        task records, PRP list reads, page pieces of a DMA request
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

The read engine lands beats in buffer lines. A line is built from the tail of the
previous beat of the same ID (kept in a 64-entry RAM, with a bypass for back-to-back
beats) and the head of the current beat, so host data at any dword offset is
realigned. A DmaToBuffer writes only the lines of the task's sectors, and its response
follows the last accepted line write. The read engine sustains one beat per cycle, and
an AXI error on any beat of a task turns its response into Data Transfer Error.

The write engine reads lines from the buffer, shifts them to the host lanes and sets the
strobes. A buffer read is issued only when the W FIFO has room for its line, because
read data cannot be held back. It streams one task at a time and keeps up to 16 tasks
waiting for write responses. The response of a DmaToHost or DmaZeroHost follows the B
of its last burst. W beats can run ahead of their AW.

Admin moves (admin_dma) take the reserved buffer and the firmware's PRP1 and PRP2, one at
a time, and answer on admin_dma_rsp.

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
==============  =======================================================================

Every test also checks buffer ownership (no buffer handed out while held, with random
BufHold and BufRelease) and that dma_idle is high at the end. Every line of
``tests.txt`` (20 runs) passes in Verilator and in the simulator. The throughput test
measures 63.1 bytes per cycle over 1.5 MiB of host reads (24,576 lines in 24,912
cycles) and fails below 60. It also reports the host write stream of 48 reads of the
same size, which reached 60.2 bytes per cycle because the write engine pauses for a few
cycles between tasks.
