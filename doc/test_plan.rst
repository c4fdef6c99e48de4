Coburg-NVMe test plan
=====================

The top-level testbench drives ``cbg_top`` through behavioural models of its
four neighbours and checks every result against one transaction-level
reference model. Nothing in it was written from the RTL: the models and the
expected values follow the interface specification, and where the two
disagree the specification decides.

Testbench
---------

``tb_top`` instantiates the block with the full configuration and connects it
to SystemVerilog interfaces. The models are plain classes that drive those
interfaces on the falling clock edge and sample them one time unit later, so
a handshake seen at the sample point is the one the block sees at the next
rising edge. Every random choice comes from one xorshift generator seeded by
``+seed``, so Verilator and the simulator in ``tools/`` draw the same stimulus
for the same seed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - What it does
   * - Host memory and AXI slave
     - Sparse byte-addressed memory behind a 512-bit AXI4 slave with random
       latency (20 to 120 cycles), random back-pressure on every channel,
       out-of-order responses across IDs, read data interleaved across IDs,
       and SLVERR on address ranges a test marks. A write becomes visible in
       host memory when its write response is issued, so a CQE that overtakes
       its command's data is caught by the read check. The write channels
       follow one of the ready modes below (``+host_ready_mode``). With
       ``+host_read_order=in_order`` the host answers reads in the order it
       took their addresses, each burst whole and one beat a cycle, so a
       burst starts at the later of its latency and the end of the burst
       before it. ``+host_latency=N`` fixes the latency of reads and write
       responses at N cycles, and ``+host_read_latency=N`` that of reads
       alone. Either knob also takes a range (``+host_read_latency=200:600``),
       from which each burst draws its own latency. ``+host_aw_hold=N`` holds
       AWREADY low for N cycles after each address is offered while W beats
       are still taken.
   * - Host NVMe driver
     - SQ and CQ rings in host memory, PRP1 with a random dword offset, PRP2
       as a page or a list pointer with a random qword offset, chained lists
       (a short first list page forces chaining), SQ tail and CQ head
       doorbells through BAR0, CQE consumption with phase checking, and SQ
       head tracking from each CQE. A slow host polls its CQs only every so
       many cycles and rings the head doorbell late. SGL commands carry lists
       of every shape (SGL1 as a Data Block, Segment chains and Last Segments,
       Data Blocks of random dword lengths and offsets down to 4 bytes,
       zero-length blocks, Bit Buckets in reads, lists that straddle beats
       and segments), with guard bytes around every host piece. The driver
       logs the return of every list read and the cycle of each CQE's write
       address, and checks that host writes land only in a CQ or in the
       pieces of an open read.
   * - Interrupt checker
     - Follows the coalescing count and time of every CQ. An MSI-X request
       must be due on some CQ of its vector when it is offered (count + 1
       CQEs arrived, or the oldest waited (time - 1) x 256 cycles), and every
       CQE must be signalled by a request offered within 16 cycles of its CQ
       reaching its count, or within time x 256 + 16 cycles. The slack grows
       while the MSI-X port holds another request. The checker also checks
       the phase of every CQE as it is written, and at a quiescent point
       every CQE must be signalled, except fewer than count + 1 on a CQ
       without a time limit.
   * - Host read bound checker
     - Watches the host AR and R pins and rebuilds from them the read latency
       estimate and the bound of the interface specification (section "Host
       DMA"), counting the beats of IDs 0 to 127, and checks the rule given
       there for the beats outstanding at each read address on those IDs.
       The checker also fails more than ``HostReadBeats`` beats
       outstanding, an eighth read outstanding on one ID and a beat on an
       ID with no read outstanding.
       It runs in every top-level test, and any violation fails the test.
   * - DRAM model
     - 256-bit AXI4 slave with settable latency (60 cycles by default) and
       jitter, out-of-order responses by ID, back-pressure, and a backdoor to
       read and preload the image. Every burst must be one 64-byte line (two
       beats at a line-aligned address) with all strobes set. A test can
       answer a share of line reads and writes with SLVERR or DECERR. Read
       data of an error response is junk, and a failed write leaves the line
       unchanged. The model also keeps the image as acknowledged by write
       responses, for the durability checks. The write channels follow one
       of the ready modes below (``+dram_ready_mode``), and
       ``+dram_aw_hold=N`` holds AWREADY as on the host.
   * - Flash model
     - Command and completion queues and both data streams, a block store,
       latency from 50 to 400 cycles (or full rate), write data checked to
       follow the order of write commands, tag reuse checked, and flushes
       held until every earlier write is done. Media errors are injected per
       operation and block for 1, 2 or 3 attempts in a row, and read data
       can be corrupted. Every injection is recorded for the scoreboard.
   * - Firmware model
     - Writes the global, namespace and domain registers, the salted
       midstates (from per-domain salts through the libcrypto helper), formats
       the DRAM regions through the backdoor with a shuffled free ring, loads
       the ring, serves the mailbox (CC writes and admin commands: Create and
       Delete I/O SQ and CQ, Set and Get Features for the queue count, and
       Identify Controller with SGLS taken from the BUILD register), stops
       fetch, waits for idle and cleans the cache. It holds Asynchronous Event
       Requests and releases them without a CQE when CC.EN is cleared. On an
       error event it checks that CSTS.CFS is set and, unless a test says
       otherwise, clears it.

AXI4 lets a slave wait for a burst's data before it takes the address, or
for the address before it takes the data. Both AXI slave models therefore
have five ready modes, and every mode still tosses its coins for
back-pressure on top of its rule:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Mode
     - Rule
   * - coin (default)
     - AWREADY and WREADY are independent coin tosses.
   * - aw_with_w
     - AWREADY only in a cycle that takes a W beat, or once the data of the
       burst at the head of the address channel has started. The beat taken
       may belong to an earlier burst.
   * - aw_with_own_w
     - AWREADY only in the cycle that takes the first W beat of the
       address's own burst, or once that beat has been taken. A master that
       holds a burst's data until its address is taken stalls here.
   * - w_after_aw
     - WREADY only once the AWVALID of the beat's burst has been seen.
   * - both
     - Both rules at once.

The models set both readies at the falling edge from the valids the block
has driven since the rising edge, and apply the rule again at the sample
point. In every mode they check the master's side on the AR, AW and W
channels (and MSI-X on the host): VALID and payload held until READY, each
W burst exactly AWLEN + 1 beats long with WLAST on the last, and WVALID not
waiting for AWREADY. An address that has waited 1,000 cycles with AWREADY
low and none of its data offered is an error, and in the modes where the
address waits for data it also ends the test, because nothing can move.

Every mode is a slave that AXI4 allows, and the interface specification
names both waits for the host and the DRAM port. In aw_with_own_w only
AWREADY waits, and only for WVALID of the burst's own first beat. WREADY
never waits for the address, so the W channel drains every earlier burst
and the block, which offers a burst's first beat without waiting for
AWREADY, always brings that beat to the front.

Reference model
---------------

The reference store keeps, for every chunk of every namespace, the content
settled at the last quiescent point and the history of writes since then, each
with its submission and completion cycle. Content is named by eight 32-bit
sector ids, and each id expands to a fixed pseudo-random pattern, so equal
names mean equal data and the store never holds data itself.

A read of a chunk may return any of these, and nothing else:

- a write completed before the read was submitted that no other completed
  write follows in real time (normally exactly one);
- any write that was in flight at some point between the read's submission
  and its completion;
- zeros, when no such completed write exists.

A failed command's chunks may or may not have taken effect, except for the
chunk whose flash write failed three times, which keeps its old content.

The scoreboard predicts each command's status from the specification's
checks (opcode, SGL and fused bits, namespace, LBA range, MDTS, PRP1
alignment) and allows the runtime errors that a test provoked: Data Transfer
Error when a page of the command lies in a host error range, and Write Fault
and Unrecovered Read Error only when the flash model recorded three failed
attempts on the data of one of the command's chunks, which the command then
claims. Attempts are matched by their data rather than by block, because a
retry may go to another block. A command that succeeds settles the failed
attempts on its data, and at the end no data may be left with three failed
attempts that no command reported.

Quiescent checks
----------------

At every quiescent point the host waits for all its commands, firmware stops
fetch, waits for the idle flag, cleans the cache and reads the ring head and
tail. The checker then reads the DRAM image through the backdoor:

- every L2P entry holds content the reference allows, compared byte for byte
  against the flash block it names, and the reference settles on it;
- each block's count equals the number of L2P entries naming it;
- every mapped chunk names a block of its namespace's domain;
- the ring entries between head and tail and the blocks with a nonzero count
  partition the block space, with no block twice;
- no (domain, digest) appears twice among the buckets and the overflow
  store, each entry sits in one of its digest's two buckets, names a live
  block of its own domain whose location points back at it, and its digest
  is the salted SHA-256 of the block's data;
- with dedup on and nothing stored unindexed, each used block is indexed and
  one domain never holds the same content in two blocks.

The self-test bench ``dv/tests/models`` plants one fault of each kind in a
hand-built image and checks that the checker reports it, and checks the host,
DRAM and flash models against simple masters of its own and the PRP layouts
against an independent list walker. It also sends two write bursts to the
host model from a master that holds the second burst's data until that
burst's address is taken. In aw_with_w the address is taken with a beat of
the first burst. In aw_with_own_w the channels stall until the stall check
fires, and once the master gives in, the address is taken in the cycle of its
own first beat. In the in-order mode, eight reads of distinct IDs at a latency
of 40 cycles must come back burst after burst in address order, each burst
starting exactly at the later of its latency and the cycle after the burst
before it. The same reads against the default host must break that order, so
the check is seen to fail. With AWREADY held for 50 cycles, the host and the
DRAM model each take the data of two bursts ahead of both addresses, take each
address exactly 50 cycles after it was offered, and store each burst's data
at its own address. With a read latency range of 200 to 600 cycles, 32
single-beat reads on IDs of their own must see their first beats between 200
and 631 cycles after their addresses (a beat can wait behind the 31 others),
spread over at least 200 cycles and out of address order, each with its own
data. The spread check must fail against a fixed latency of 400 cycles, and
in the in-order mode the same range must keep the address order.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and specific checks
   * - unique_writes
     - 48 writes of 1 to 4 unique chunks to distinct LBAs, read back. One
       used block per chunk.
   * - dup_hashed_at_once
     - One content written to 16 LBAs from four queues at once. Exactly one
       used block, count 16.
   * - read_after_write
     - Two-chunk writes each followed at once by a read of the same chunks on
       another queue, then read back, eight rounds.
   * - overwrite_frees
     - A unique chunk overwritten: the old block's count is 0, it is back in
       the ring and its index entry is gone; the old content written again
       gets a new block.
   * - rewrite_same
     - A chunk rewritten four times with its own content keeps its block at
       count 1.
   * - queues_depth32
     - Eight queues held at depth 32 with mixed reads, writes and duplicates.
   * - random_mixed
     - Four queues, reads, writes, flushes and duplicates over three
       namespaces in two domains, with DRAM jitter and back-pressure on every
       model. Three seeds.
   * - reset_mid_traffic
     - Reset at a random cycle under traffic, then a fresh format and
       start-up, traffic and read back.
   * - planned_reset
     - Stop, idle, clean, ring read, reset, start-up with the same ring head
       and tail and no format. Every chunk reads back.
   * - first_cycle_access
     - A BAR0 and a management write in the first cycle after reset, both
       read back, with every model port ready from that cycle.
   * - delete_sq_in_flight
     - Delete I/O SQ with 40 writes queued. No CQE of that SQ may follow the
       Delete's CQE, and commands never fetched leave no trace.
   * - cc_disable_in_flight
     - CC.EN cleared under traffic. CSTS.RDY clears after the drain, and the
       controller comes back with its data.
   * - host_data_error
     - SLVERR on one data page of every third command. Exactly those commands
       end with Data Transfer Error, and the rest of the data reads back.
   * - media_errors
     - About one flash operation in eight fails 1, 2 or 3 times in a row.
       Only triple failures reach the host, each exactly once. Then one
       write and one read alone for each run of 1, 2 and 3 failures: the
       flash model's record reaches that attempt and no further, and the
       command succeeds, or after three ends with Write Fault or
       Unrecovered Read Error.
   * - write_fua, flush_durable
     - The L2P entry of a FUA write, or of every write completed before a
       Flush, is in DRAM at the completion, without a clean.
   * - write_zeroes, dsm_deallocate
     - Whole chunks zeroed or unmapped, blocks freed, reads return zeros.
   * - lba512_partial
     - Sector writes into chunks of a 512-byte namespace, merged by the
       reference.
   * - verify_duplicates, verify_corrupt
     - 64 identical chunks in verify mode, without and with corrupted flash
       reads.
   * - dedup_off
     - Identical chunks with dedup off take one block each.
   * - ct_waited_guess
     - Constant-time mode against a guessing tenant. Namespace 1 writes each
       fresh content to two LBAs at once, so one write waits for the other's
       index update, then writes a guess that namespace 2 of its domain
       holds, or that only domain 1 holds, or that nobody holds. The mean
       latencies of held and other guesses must be under 2% apart.
   * - ct_mode_change
     - Constant-time mode switched on and off for namespace 1 every 2,000 to
       6,000 cycles under writes. Namespace 2 of the same domain runs without
       the mode, and its duplicates must be more than 2% faster than its
       unique writes.
   * - ct_isolation
     - Namespace 1 (domain 0, share raised to 24) in constant-time mode
       floods unique writes of 8 chunks at depth 64 with a duplicate seed of
       120,000 cycles, so every chunk would be held far longer than the
       flood takes to fill 256 entries. Namespace 3 (domain 1) meanwhile
       alternates reads of 64 written chunks with unique writes, 800
       commands at depth 8. The same traffic runs again after a reset with
       the mode off. Each run starts from its own reset with every model's
       generator reseeded to the same value and the host page layout,
       command ids and chunk contents restarted, so the two runs see the
       same stimulus and differ only in the mode. Namespace 3's mean and 99th
       percentile in the first run may be at most 5% above the second. Each
       run's mean rests on its 800 latencies, and its 99th percentile is the
       792nd of them in order. Fewer commands are not enough, because the
       first few hundred see the flood start and a heavier tail (in the
       simulator the 99th percentile of the first 500 was 11,008 and 10,550
       cycles, against 8,476 and 8,531 for 800 and 8,460 and 8,493 for
       1,200). Its
       traffic must end within 1,800,000 cycles, and none of its commands may
       take more than a quarter of the seed. In the first run chunk_held must
       grow by every flood chunk and ct_early by all of them but the share. Domain 0's
       DOM_CT_EARLY must grow as ct_early does and the ct_early event must
       be set, while every other domain's DOM_CT_EARLY stays 0. Nothing is
       held in the second run, and every DOM_CT_SHARE reads 16 after each
       reset.
   * - ct_share_zero
     - Namespace 1 in constant-time mode with the same seeds and domain 0's
       share at 0. Each of 32 unique writes must complete without a hold and
       count as an early release in chunk_held, ct_early and DOM_CT_EARLY,
       adding nothing to held_cycles. With the share back at 16, the next 8
       writes must still be open 40,000 cycles later and are released by a
       zero duplicate seed, with no early release.
   * - sgl_random
     - Random reads, writes, flushes and duplicates with PRP and SGL commands
       mixed over several namespaces in both formats, with byte checks both
       ways. Two seeds, one with every host ready mode.
   * - sgl_loop_lists
     - Lists that loop and lists that never consume a byte, met at task
       creation and at DMA time, each in a namespace of its own. Every command
       ends with Invalid Number of SGL Descriptors and nothing hangs.
   * - sgl_isolation
     - 300 reads of 4 KiB at depth 4 through SGL over 64 written chunks of
       namespace 1, alone and then beside namespace 3 (domain 1), with the
       same stimulus. Namespace 3 is held at 32 commands of one or two
       chunks, reads on one queue and writes on another, each through lists
       of one 64-byte Data Block per segment. The load runs until 32 of its
       commands completed before the reader starts, and until the reader's
       last read. The 99th percentile (the 297th of 300 latencies in order)
       may grow at most 25%. The load's completions and host reads in the
       reader's window and the fewest of its commands in flight are
       printed. The test fails if no load command completed in the window
       or fewer than 16 were in flight at some cycle of it.
   * - sgl_dsm_split_ranges
     - Deallocates over SGL in namespace 1, their range lists laid over Data
       Blocks of 4 to 12 bytes in segment chains, beside deallocates over
       PRPs in namespace 2, four rounds of three ranges each. The used block
       count and the read-back of both namespaces must show exactly the
       deallocated chunks.
   * - sgl_early_error
     - Commands that fail early in their list while a list read of theirs is
       held slow. Every list read must return before the CQE's write address.
   * - sgl_list_rewrite
     - Lists rewritten by the host while their commands are in flight. Only
       the other commands, the counts and progress are checked, and no host
       byte outside the named pieces may change.
   * - sgl_psdt_opcodes
     - Every PSDT value with every opcode, with the statuses of the command
       check table. A Dataset Management command with PSDT 01b or 10b
       deallocates its range as one over PRPs does.
   * - sgl_list_errors
     - Every descriptor error in SGL1 (no effect), in the list during the walk
       at task creation (tasks before it complete) and at DMA time.
   * - sgl_bucket_reads
     - Bit Buckets covering a whole chunk and ending one, in both formats.
   * - perf_unique_writes_sgl
     - The unique-write target with SGL commands, all eight queues on one
       namespace, once with SGL1 as a Data Block and once as a Last Segment of
       two Data Blocks, and 4 KiB reads at depth 4 through SGL against PRP.
   * - perf_unique_writes_sgl_32k
     - Unique 32 KiB writes through SGL, eight queues at depth 32 on one
       namespace, with the models at the full rate of the performance tests.
       SGL1 is a Last Segment of eight 4 KiB Data Blocks, and in a second
       run a Segment that starts a chain of four segments of two Data Blocks
       each. Each queue writes its own 1,024 LBAs, so no two writes in flight
       share a chunk. The window runs from the completion that ends 320
       chunks of warm-up to the one that ends 384 more, and the rate (the
       bytes completed in it over its cycles) must reach 21 bytes per cycle
       in both runs.
   * - token_buckets
     - Namespace 3 throttled by its byte bucket (2,048 bytes per 256 cycles)
       and namespace 4 by its command bucket (one per 256 cycles), both
       reading unwritten chunks at depth 48, their caps together larger than
       the shared slot pool, beside a reader of namespace 1 in domain 0.
       Over 100,000 cycles from a reload each completes what the register
       map's bucket rule gives, within two commands of overshoot and the
       commands its SQ held at the two ends of the window. The levels,
       sampled every 200 cycles, may not fall more than two commands below
       the dispatch that took them under zero. Each throttled SQ holds at
       most its floor plus cap slots (SQ_COUNT), and the reader's 99th
       percentile grows at most 25%.
   * - wrr_urgent
     - Weighted round robin with weights 4, 2 and 1 and a burst of 2, seen in
       the order of SQE fetches at the host. Twelve SQs per class start with
       32 commands each, more than the 16 fetch tags can serve, because a
       queue with a burst in flight is not eligible. The SQEs of each class
       fetched until the first SQ runs dry must match 4/7, 2/7 and 1/7 of all
       within two bursts of credit overrun plus the class weight (a round cut
       short). Then an urgent SQ joins, and no weighted burst may overtake it
       while it is eligible. The document "cbg_sq_fetch" (sections
       "Arbitration" and "Bursts") keeps a queue ineligible while its burst
       is in flight, and a burst's beats leave the beat FIFO in arrival
       order, one a cycle, each only once its whole burst has arrived. The
       host logs the arrival of every fetch beat, and we replay that FIFO to
       find P, the cycle the urgent burst's last beat left it. The shortest
       turn from P to the next urgent burst stands for the busy time the
       host cannot see. A weighted burst counts as overtaking when it is
       issued after P plus that turn and more than three cycles (grant to
       AR) before the next urgent burst, unless all 16 fetch tags were taken
       at the host when it was issued, because an urgent grant may wait for
       a free tag. Measuring from the last beat at the host instead counted
       bursts issued while the urgent burst was still queued in the FIFO.
   * - coalescing_msix
     - Two CQs on one vector (count 3, time 2), one on its own vector (count
       7, time 3), one that signals every CQE and one with interrupts
       disabled, under bursts of commands with idle gaps, once with MSI-X
       ready always high and once with it mostly low. The interrupt checker
       fails early and late requests here (elsewhere an early request is
       only a warning), and the disabled CQ's vector must never be
       requested.
   * - cq_full_slow_host
     - Two SQs on a CQ of 8 entries and one on a CQ of 4, a host that polls
       every 600 cycles. No CQE may be lost, overwrite an unconsumed entry or
       carry the wrong phase.
   * - statistics
     - Every counter of the register header, phase by phase: unique and zero
       chunks, duplicates and overwrites that free blocks, reads and invalid
       commands, media errors (against the flash model's record), verify
       mismatches from corrupted reads, and writes past the last free block.
       Nothing is held or released early without constant-time mode (so
       chunk_held, held_cycles and ct_early stay), and msix_sent must equal
       the requests the host took. Last, cmd_done is preloaded just below
       2^32 and chunk_zero just below 2^48, and two more zero writes must
       carry the first into its high half and wrap the second.
   * - cq_word3_alone
     - CQs 0 to 4 created in order, so CQ 4's words 0 to 2 are staged last.
       CQ 2's word 3 is then written alone to stop and restart it and to turn
       its interrupts off and on again. Its CQEs must stay in its own memory
       at its own tail with the right phase and vector, no MSI-X request may
       come for it while its interrupts are off, and no other CQ's memory may
       change.
   * - admin_stats
     - 22 admin commands, one completed with 1/0Dh, must leave cmd_done and
       cmd_error at 0. I/O completions, one of them LBA Out of Range, must
       then be counted exactly, with an admin command among them.
   * - ct_share_change
     - A domain's DOM_CT_SHARE lowered while it holds results. Its next
       duplicate must release exactly one held result early (ct_early, the
       domain's early count and the event), a unique seed of 0 then ends its
       other holds, and a second domain must hold up to its own share.
   * - bucket_rate_change
     - NS_BYTE_RATE and NS_BYTE_BURST written back to back while the byte
       bucket is below zero (a 32 KiB write taken on a positive level). The
       level must reload to the burst, stay within its bounds and refill at
       the new rate, every level must return to its burst when idle, and
       every write must complete with its data.
   * - cache_partition
     - Domain 1 floods 700 unique writes in ways 1 to 7. Namespace 1 (domain
       0, way 0) must then read its chunks without a DRAM read of its L2P
       lines, while namespace 4 (domain 2, way 1) must miss, which shows that
       the flood evicts.
   * - mshr_cap_isolation
     - Namespace 1 reads 64 cached chunks at depth 4, alone and beside a
       unique-write flood of domain 1 with an MSHR cap of 1. Both 99th
       percentiles and read rates are printed, and the percentile may grow
       at most 25%.
   * - identify_controller
     - Identify Controller into a host page filled with a pattern. SGLS
       (bytes 536 to 539) must read 0x00050002 when the configuration builds
       SGL support and 0 otherwise, and every other byte of the page must be
       0, as the firmware model writes it.
   * - dram_errors
     - The DRAM model answers about one line access in a hundred, at most 16
       in all, with SLVERR or DECERR under mixed traffic. Only commands in
       flight at an error may end with Internal Error, every error sets the
       dram_error event with CSTS.CFS, and the image is checked by the weaker
       rule (counts never too low, no referenced block free, an L2P line that
       lost a write-back may hold any content of its history).
   * - host_fetch_errors
     - SLVERR on the SQE fetches of one SQ. The fetch_error event and
       CSTS.CFS are set, no SQ is fetched while CFS is set, and once firmware
       clears CFS the same SQEs run and complete.
   * - prp_list_error
     - SLVERR on a first or chained PRP list page of two commands in three.
       Exactly those commands end with Data Transfer Error.
   * - cqe_write_error
     - SLVERR on the CQE write of one command. The CQE is lost without an
       MSI-X request, the SQ's slot count drops to zero, cqe_error and
       CSTS.CFS are set, and the other SQ keeps completing.
   * - saturated_count
     - A block preloaded with a count of 2^32 - 2 reaches 2^32 - 1 on the
       next duplicate. The duplicate after that takes a new block, which the
       index then names, and an overwrite and a deallocate leave the old
       block at exactly 2^32 - 3. The reference adds the preloaded surplus to
       the expected count.
   * - dealloc_race
     - Two chunks share a block. A deallocate of one, a write of the shared
       content to a third and an overwrite of the second run on three queues
       in all six orders, together, spaced and at random delays.
   * - index_full
     - Four buckets and the overflow store fill with 120 unique chunks.
       Exactly 80 entries remain, table_full is raised, a duplicate of an
       indexed chunk still shares its block and one of an unindexed chunk
       gets a new block.
   * - partial_merge_race
     - Runs of one to three sectors of one chunk of a 512-byte namespace are
       written from four queues at once. The chunk must end with every
       sector written, whatever the order.
   * - hot_chunk_reads
     - Seven queues read one chunk at depth 4 while it is overwritten 16
       times. Every read returns one content whole.
   * - aer_cc_disable
     - Firmware holds an Asynchronous Event Request when CC.EN is cleared.
       Idle is reached, the request is released without a CQE and CSTS.RDY
       clears.
   * - admin_pool_full
     - Writes held 20,000 cycles in the back end fill the namespace floor
       and the shared slot pool (SQ_COUNT reads floor plus pool). An admin
       command completes within 5,000 cycles.
   * - command_checks
     - Invalid opcode, fused, PSDT, namespace 0, 33, disabled and one with
       slot floor and cap 0, LBA and DSM ranges past the end, a transfer over
       MDTS and both PRP offset faults, among valid commands. Each gets its
       status and changes no chunk.
   * - fua_flush_random
     - Random traffic with 30% FUA writes and 6% Flushes, DRAM reordering and
       back-pressure. At each FUA or Flush completion the acknowledged DRAM
       image names the data of every write it covers, or of a later write
       to the same chunk.
   * - reset_after_fua
     - Reset right after four FUA completions, then right after a Flush
       completion. The DRAM image left by the reset names the data of every
       covered write.
   * - flush_throughput
     - Two Flushes of different namespaces beside four queues of unique
       writes, with the durability check. Prints the Flush latency and the
       write rate.
   * - random_mixed +dram_ready_mode=aw_with_w
     - random_mixed (seed 14) with a DRAM slave that takes an address only
       with or after write data, so cache write-backs must offer data first.
   * - random_mixed +dram_ready_mode=w_after_aw
     - random_mixed (seed 15) with a DRAM slave that takes W beats only
       after their address was offered.
   * - random_mixed +dram_ready_mode=both
     - random_mixed (seed 16) with both DRAM rules.
   * - random_mixed +host_ready_mode=aw_with_w
     - random_mixed (seed 17) with a host slave that takes an address only
       with or after write data, on read data and CQE writes alike.
   * - random_mixed +host_ready_mode=w_after_aw
     - random_mixed (seed 18) with a host slave that takes W beats only after
       their address was offered.
   * - random_mixed +host_ready_mode=both
     - random_mixed (seed 19) with both host rules.
   * - write_fua, flush_durable +dram_ready_mode=aw_with_w
     - The durability tests (seeds 34 and 35) with DRAM addresses taken only
       with data, so each FUA or Flush waits on write-backs under that rule.
   * - fua_flush_random +dram_ready_mode=both, +host_ready_mode=both
     - fua_flush_random with both rules on the DRAM (seed 76) or on the host
       (seed 77).
   * - random_mixed, write_fua, flush_durable, fua_flush_random, sgl_random
       +dram_ready_mode=aw_with_own_w +host_ready_mode=aw_with_own_w
     - The mixed and durability tests (seeds 20, 36, 37 and 78) and
       sgl_random (seed 3) with both slaves taking an address only with its
       own first beat, so that neither port may hold a burst's data until its
       address is taken.
   * - aw_hold_host
     - Eight chunks written, then reads of one and two chunks while the host
       takes every W beat but holds AWREADY low for 1,200 cycles after each
       address is offered, CQE writes included. The reads must complete with
       their data, and at least one address must have been taken after all
       of its data.
   * - aw_hold_dram
     - Twelve chunks written (one content four times), fetch stopped, and the
       cache cleaned through the CSR while the DRAM takes every W beat and
       holds AWREADY low for 1,200 cycles after each address. The clean must
       complete with at least one line written back after all of its data,
       and the image check and a read-back must pass.

The write_fua and flush_durable tests also check the durability rule at
each completion, against the DRAM image as acknowledged by write responses.

The reset tests (first_cycle_access, reset_mid_traffic and planned_reset)
also check on every falling edge of a reset that each ready and valid output
of the block is low, and every test checks that no control output is unknown
out of reset and that valid payloads stay stable until ready. Every start-up
also reads CAP, VS and the CSR identification registers (BUILD against the
configuration),
and sends Set Features (number of queues) through the admin queue to check
that firmware's dword 0 reaches the CQE. Every test ends with a quiescent
check.

Performance targets
-------------------

Eight tests measure the requirements' targets and fail when a figure misses
its target. They run the models at the rates the targets name: DRAM at 60
cycles with no jitter or back-pressure, and the flash back end at full rate.
At full rate the flash model takes a command and a 64-byte data beat every
cycle in each direction and completes a command one cycle after its last
write beat, or streams a read's 64 beats back to back. The host never
back-pressures, keeps its 20 to 120 cycle latency and places every buffer on
a page boundary. Firmware sizes the shared pools so that the floors and the
pools together take every slot, tag and buffer of the block.
perf_read_isolation_in_order differs, with a fixed host latency and flash
commands of 60 cycles, and some lines of perf_unique_writes set the host's
read latency as the table says.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and measurement
   * - perf_unique_writes
     - Namespace 1 with dedup on, 8 queues each held at 32 unique 4 KiB
       writes, every SQ on a CQ of its own. After 320 completions the window
       runs to the 704th, so it holds 384 chunks, and the rate is their bytes
       over the window's cycles. Three more lines answer reads in order after
       400 cycles (seed 56) or 300 cycles (seed 57), or reordered across IDs
       after 200 to 600 cycles drawn for each burst (seed 58), with write
       responses after 20 cycles. With ``+perf_namespaces=4`` the queues feed
       namespaces 1 to 4 of domain 0, two SQs each in SQ order, and the
       window holds 150 completions of the four after the first 50. Its lines
       answer reads in order after 400 or 40 cycles, or reordered after 200
       to 600 (seeds 59 to 61). Every line must reach the target, and the
       test prints the host's read latency and the completions of each
       namespace.
   * - perf_fairness
     - Four namespaces in domain 0 with weights 8, 4, 2 and 1 in the
       dispatcher, the SHA dispatcher and the back-end arbiter, each fed by
       two queues at depth 32 of unique writes. Each namespace's share of the
       write bytes completed in the 100,000 cycles after the 320th completion
       must be within 5% (relative) of its weight over 15.
   * - perf_fairness_domains
     - The same with each namespace in a domain of its own, the domains
       weighted 8, 4, 2 and 1 in the SHA dispatcher and the back-end arbiter.
   * - perf_read_isolation
     - 500 single-chunk reads of namespace 1 (domain 0) at depth 4 over 64
       written chunks, once alone and once while namespace 3 (domain 1) keeps
       one queue at 128 unique writes, measured after the flood's first 256
       completions. The 99th percentile is the 495th of the 500 latencies in
       order, from submission to CQE. A second line (seed 55) runs it with
       the in-order host at 100 cycles.
   * - perf_read_isolation_in_order
     - The same target with a host that answers reads in order at 100 cycles
       (seeds 1, 2 and 12) or 40 cycles (seeds 3, 6, 8 and 11) and flash
       commands of 60 cycles. Write responses take the same fixed latency,
       except on the seed 4 and 5 lines, where only reads are answered after
       100 and 40 cycles and write responses keep the 20 to 120 cycles of the
       other tests.
       Namespace 1 (domain 0) reads one of 64 written chunks at a time at
       depth 4 on SQ 1, 150 reads alone and 150 more once namespace 2
       (domain 1, slot floor 160) has flooded unique writes at depth 32 on
       each of SQs 2 to 5 for 25,000 cycles. The flood runs on during the
       reads. The 99th percentile is the 149th of the 150 latencies, from
       submission to CQE. The test also prints the 99th percentile from
       submission to the arrival of the read's SQE at the block, and the
       flood's bytes per cycle.
   * - perf_constant_time
     - Namespace 1 in constant-time mode writes unique and duplicate 4 KiB
       chunks in turn at depth 16 while namespace 3 (domain 1) floods unique
       writes. The flash keeps its 50 to 400 cycle latency here, so that a
       unique write is clearly slower than a duplicate. The duplicates rotate through 64 contents held by namespace 2,
       and firmware seeds the means from the latency gap that namespace 2
       shows without the mode. After 96 writes, the mean latencies from
       submission to CQE of the next 160 unique and 160 duplicate writes must
       be under 2% apart.
   * - perf_constant_time_verify
     - The same in verify mode, with namespace 3 (domain 1) reading 64
       written chunks at depth 40 instead of writing. The reads keep the
       flash read stream busy, so a duplicate waits for its verify read and
       becomes slower than a unique write. Namespace 2 (verify on, no
       constant time) measures the gap under the same load at depth 16 for
       the seeds. After 256 writes, which lets the means settle for two of
       their time constants (64 chunks of each class), the next 160 unique
       and 160 duplicate writes must be under 2% apart. The unique chunks
       must now be the ones held: chunk_held grows by the unique chunks
       written in the mode (within 2%), and held_cycles over chunk_held lies
       within a factor of two of the seeding gap.
   * - perf_constant_time_multi
     - Trust mode, no other traffic. Namespace 1 in constant-time mode writes
       pairs of one unique and one duplicate command of equal size, 2 to 8
       chunks drawn per pair, their order alternating, at depth 3, so that
       no chunk waits for a SHA engine. A command completes with its slowest
       chunk, so holding each chunk by the mean gap does not by itself make
       the command means equal. The duplicates rotate through 128 contents
       held by namespace 2, and the seeds come from its single-chunk writes
       at depth 8. After 12 pairs the unique and duplicate means of the next
       80 pairs must be under 2% apart, and chunk_held and held_cycles are
       checked as above with the duplicate chunks held. The means per command
       size are printed too. Both constant-time tests also print the mean
       difference within adjacent pairs of writes and twice its standard
       error, to show that the figure has settled.

``make test`` runs these tests in Verilator and in the simulator. The figures
below come from the simulator with the build and run commands that it uses
for the top testbench and the first line of each test in ``dv/top/tests.txt``.
The first four were measured on revision 9204bef, and the constant-time
figures on an earlier revision, before the host read bound followed the
host's latency, and were not measured again. Shares are given for namespaces
1 to 4 in order.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - Target
     - Simulator
   * - perf_unique_writes
     - at least 21 bytes per cycle
     - 23.25 bytes per cycle (384 chunks in 67,641 cycles)
   * - perf_fairness
     - shares within 5% of 8:4:2:1 over 15
     - 0.5352, 0.2676, 0.1303, 0.0669 (worst -2.3%)
   * - perf_fairness_domains
     - as above
     - 0.5352, 0.2658, 0.1320, 0.0669 (worst -1.0%)
   * - perf_read_isolation
     - p99 growth at most 25%
     - 660 to 685 cycles (+3.8%)
   * - perf_constant_time
     - duplicate and unique means under 2% apart
     - 5,678 and 5,684 cycles (0.10% apart)
   * - perf_constant_time_verify
     - as above
     - 7,277 and 7,291 cycles (0.18% apart), from 5,837 and 7,148 without
       the mode; 288 unique chunks held, 1,533 cycles on average
   * - perf_constant_time_multi
     - as above
     - 5,539 and 5,493 cycles (0.83% apart), paired difference -46 cycles
       with twice its standard error at 42

Every target is met. The block completes about 23.3 bytes per cycle in the
throughput and fairness tests, and the shares follow the dispatcher's weights
in both fairness variants.

The unit testbench ``prp_dma_sgl`` adds ``sgl_prefetch`` for SGL commands of
several chunks on one namespace, which the top-level SGL target test does not
reach with its 4 KiB writes. It sends 64 writes of 32 KiB to namespace 0, each
with SGL1 a Last Segment of two Data Blocks, at a host read latency of 40
cycles. With every task released as soon as it is created, the namespace must
split at least 0.2 tasks per cycle. Walking one command per list round trip
gives at most 0.11, so only the walker's list prefetch passes. With the data
moved, the chunk buffers must be written at 21 bytes per cycle or more. The
walker's own testbench ``sgl_walk`` covers the prefetch in ``prefetch``,
``prefetch_end`` and ``prefetch_ids``, as the document "PRP walking and host
data movement" describes.

Lines run in one simulator
--------------------------

Every line of ``dv/top/tests.txt`` runs in Verilator and in the simulator,
except the lines that carry ``+simulator=verilator``. Each of these repeats a
test that also runs in both simulators, with another seed and one of the
slave ready modes above: random_mixed with seeds 14 to 20, write_fua 34 and
36, flush_durable 35 and 37, fua_flush_random 76 to 78, and sgl_random 2 and
3 (the lines with seeds 20, 36, 37, 78 and 3 run both ports in the strict
mode ``aw_with_own_w``). Both
simulators draw the same stimulus from a seed, so what the second simulator
adds to a line is a check of what depends on the simulator, which is the
handling of unknown values out of the random start state and the order of
events between the testbench and the design. The base lines (random_mixed 11
to 13, write_fua 32, flush_durable 33, fua_flush_random 73 and sgl_random 1)
check that in both simulators, and a ready mode changes neither the reset
nor the start state, only the cycles in which a slave raises its readies.
We keep these lines in Verilator because its runs give the coverage data.
Every test that measures a requirement's target runs in both simulators.

Host read bound in the unit testbenches
---------------------------------------

The host AXI mux keeps the read latency estimate and the bound, and gives the
DMA unit the room left under it. The DMA unit offers only reads that fit that
room. Both sides have unit tests of their own, beside the pin checker of the
top level.

The common testbench (``dv/unit/common``) drives the mux from two read and two
write clients against a host model. Client 0 stands for the DMA unit and is
checked against a cycle model of the estimate and the bound, which we wrote
from the interface specification (section "Host DMA") at the mux's host pins.
In every cycle client 0's room must equal the model's bound less the beats
client 0 has outstanding, and every read address of client 0 at the host pins
must keep the pin rule that the top-level checker applies. The mux must never
take a read of client 0 that does not fit its room. With ``+room_client``
client 0 offers only reads that fit, as the DMA unit does, and a read it
offers must go on fitting until it is taken. Without it client 0 offers any
read, and at least one must be held at its room.

A host with a set latency (``+host_latency=N``) runs the traffic in phases,
and ``+switch_latency=M`` adds a phase at M cycles and a third one back at N.
Every phase must count a sample since it began and since the last reset. With
a fixed latency and no back-pressure, the estimate must have settled at the
end of each phase at the latency (or at the limit less the slack, if that is
lower), and the room plus the beats outstanding must equal the bound. With
jitter or back-pressure the estimate may not be below the latency.
``+in_order`` answers reads in order, ``+pace`` lets the host take read
addresses no faster than one beat a cycle, and ``+same_id`` puts client 0 on
IDs 0 and 1 alone, so that some read must go untimed because of an earlier
read on its ID. ``+mid_reset`` resets the mux twice in traffic, each time
once a read is being timed if one comes within a short wait, and the clients
offer new requests in the first cycle after it.

The mux is built three times. The first two have small figures, so that the
estimate settles within a few thousand cycles, and the third has the shipped
figures and reads of up to 64 beats.

.. list-table::
   :header-rows: 1
   :widths: 28 20 16 16 20

   * - Instance
     - Host registers
     - Limit
     - Floor
     - Slack
   * - axi_mux
     - yes
     - 32
     - 8
     - 2
   * - axi_mux_direct
     - no
     - 20
     - 4
     - 2
   * - axi_mux_full
     - yes
     - 1,024
     - 64
     - 32

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lines of ``dv/unit/common/tests.txt``
     - Host and client 0
   * - axi_mux-in_order_short, axi_mux-in_order_long
     - In order and paced at 4 and at 24 cycles, client 0 within its room.
   * - axi_mux-in_order_queued
     - In order at 12 cycles without pacing, so reads queue at the host and
       most samples are dropped.
   * - axi_mux-latency_cap
     - In order at 40 cycles, above the limit less the slack (30), so every
       sample is clipped and the bound settles at the limit.
   * - axi_mux-latency_switch
     - In order and paced, phases at 4, 24 and 4 cycles.
   * - axi_mux-latency_switch_fixed
     - Reordered across IDs, phases at 6, 20 and 6 cycles, client 0 offering
       reads of four beats whether they fit or not.
   * - axi_mux-latency_jitter
     - Reordered, phases at 8, 20 and 8 cycles with up to 12 more drawn for
       each read, and back-pressure.
   * - axi_mux-same_id, axi_mux-same_id_random
     - Client 0 on IDs 0 and 1, at 6 to 12 cycles within its room, and at 10
       to 30 cycles offering four-beat reads whether they fit or not.
   * - axi_mux-reset, axi_mux-reset_stall, axi_mux-reset_latency
     - Two resets in traffic, with a random host, with readies high only a
       quarter of the time, and in order at 10, 20 and 10 cycles with both
       resets in the first phase.
   * - axi_mux_direct-in_order, -fixed_latency, -same_id, -reset, -reset_stall
     - The same cases without host registers: in order at 3, 12 and 3
       cycles, reordered at 5 cycles, the two IDs at 5 to 9 cycles, and
       resets with readies high 70% and 25% of the time.
   * - axi_mux_full, -in_order, -fixed_latency, -reset, -same_id
     - The shipped figures: a random host, in order and paced at 40, 400 and
       40 cycles with client 0 asking for a 64-beat read in about one cycle
       in a hundred, reordered at 40 cycles, resets with back-pressure, and
       the two IDs at 40 to 60 cycles.

The DMA unit's testbench (``dv/unit/prp_dma``, and ``dv/unit/prp_dma_sgl``
with SGL) gives the unit its room as the mux does when it runs with
``+read_room=N``, a bound of N beats less the beats asked for and not yet
returned. Without the knob every read fits. The unit must never offer a read
that does not fit the room of its cycle, no read taken may carry the count
past the bound, and the count may never pass N. With ``+room_swing`` the
bound also moves at random between 64 beats (one 4 KiB read, the lowest bound
of the specification) and N. It rises at once, and a fall waits while a read
is offered and not taken, as in the mux. Every line with a room fails if the
room never fell below 64 beats, and every other check of its test applies as
usual.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Testbench
     - Lines with a room (seed, N)
   * - prp_dma
     - ns_mixed (3, 72), prp_shapes (4, 96), list_error (3, 64), ns_reads (3,
       64), and with the swing ns_mixed (4, 200), prp_shapes (5, 128) and
       reset (3, 72)
   * - prp_dma_sgl
     - sgl_mixed (4, 72), sgl_shapes (4, 64), sgl_errors (4, 96),
       sgl_prefetch (3, 64), and with the swing sgl_mixed (5, 160)

Cover points
------------

These are counted by the models and printed as ``cover:`` lines at the end of
each run. They are not yet collected into a coverage database, and no run
fails for a point that was missed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Where
   * - Host read data interleaved across IDs
     - host AXI model
   * - PRP list chained across pages, first list at a nonzero offset
     - host driver
   * - Host data window split across two pages
     - host driver
   * - DRAM responses out of order
     - DRAM model
   * - Media error with 1, 2 and 3 failed attempts
     - flash model
   * - CQ wrap with phase toggle
     - host driver
   * - Read overlapping a write to the same chunk
     - reference store
   * - Shared block references, zero chunks and blocks freed between checks
     - image check

Not yet covered
---------------

Task tags held per namespace are not visible at the ports, so token_buckets
checks slots only. The DNR bit of a Namespace Not Ready completion is not
checked, because the host model keeps only the status code.

LZ4 compression has no top-level test yet, because ``cbg_lz4`` is not
connected to the top level in this revision. Its own testbench is described
in the document "LZ4 compression farm", section "Verification", and the
reference model has no extent store yet.
