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
       its command's data is caught by the read check.
   * - Host NVMe driver
     - SQ and CQ rings in host memory, PRP1 with a random dword offset, PRP2
       as a page or a list pointer with a random qword offset, chained lists
       (a short first list page forces chaining), SQ tail and CQ head
       doorbells through BAR0, CQE consumption with phase checking, and SQ
       head tracking from each CQE.
   * - Interrupt checker
     - Counts the CQEs that become visible per MSI-X vector. Every MSI-X
       request must leave the number of requests at or below the number of
       visible CQEs of its vector, and at every quiescent point the last
       request of each vector must come after its last visible CQE.
   * - DRAM model
     - 256-bit AXI4 slave with settable latency (60 cycles by default) and
       jitter, out-of-order responses by ID, back-pressure, and a backdoor to
       read and preload the image. Every burst must be one 64-byte line (two
       beats at a line-aligned address) with all strobes set.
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
       Delete I/O SQ and CQ, Set and Get Features for the queue count), stops
       fetch, waits for idle and cleans the cache.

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
against an independent list walker.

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
       Only triple failures reach the host, each exactly once.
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

The reset tests (first_cycle_access, reset_mid_traffic and planned_reset)
also check on every falling edge of a reset that each ready and valid output
of the block is low, and every test checks that no control output is unknown
out of reset and that valid payloads stay stable until ready. Every start-up
also reads CAP, VS and the CSR identification registers,
and sends Set Features (number of queues) through the admin queue to check
that firmware's dword 0 reaches the CQE. Every test ends with a quiescent
check. The tests from write_fua on cover
behaviour that the specification lists as not yet built or that lies outside
the first top-level scope, and they stand in the known-failures list until it
lands.

Performance targets
-------------------

Four tests measure the requirements' targets and fail when a figure misses
its target. They run the models at the rates the targets name: DRAM at 60
cycles with no jitter or back-pressure, and the flash back end at full rate.
At full rate the flash model takes a command and a 64-byte data beat every
cycle in each direction and completes a command one cycle after its last
write beat, or streams a read's 64 beats back to back. The host never
back-pressures, keeps its 20 to 120 cycle read latency and places every
buffer on a page boundary. Firmware sizes the shared pools so that the floors
and the pools together take every slot, tag and buffer of the block.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Stimulus and measurement
   * - perf_unique_writes
     - Namespace 1 with dedup on, 8 queues each held at 32 unique 4 KiB
       writes. After 320 completions the window runs to the 704th, so it
       holds 384 chunks, and the rate is their bytes over the window's
       cycles.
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
       order, from submission to CQE.

``make test`` runs these tests in Verilator and in the simulator. The figures
below come from the same build and run commands that it uses for the top
testbench, with the seeds of ``dv/top/tests.txt``, run one test at a time.
Shares are given for namespaces 1 to 4 in order.

.. list-table::
   :header-rows: 1
   :widths: 26 24 25 25

   * - Test
     - Target
     - Verilator
     - Simulator
   * - perf_unique_writes
     - at least 21 bytes per cycle
     - 23.26 bytes per cycle (384 chunks in 67,607 cycles)
     - 23.30 bytes per cycle (384 chunks in 67,509 cycles)
   * - perf_fairness
     - shares within 5% of 8:4:2:1 over 15
     - 0.5352, 0.2641, 0.1338, 0.0669 (worst -1.0%)
     - 0.5325, 0.2671, 0.1336, 0.0668 (worst -0.2%)
   * - perf_fairness_domains
     - as above
     - 0.5343, 0.2654, 0.1336, 0.0668 (worst -0.5%)
     - 0.5325, 0.2671, 0.1336, 0.0668 (worst -0.2%)
   * - perf_read_isolation
     - p99 growth at most 25%
     - 641 to 664 cycles (+3.6%)
     - 643 to 677 cycles (+5.3%)

Every target is met. Each run took at most 246 seconds of wall time in
Verilator (under 50 seconds of CPU time) and at most 156 seconds in the
simulator, on an eight-core machine with other jobs running. The block
completes about 23.3 bytes per cycle in the throughput and fairness tests, and the shares
follow the dispatcher's weights in both fairness variants.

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

The constant-time target (the means of duplicate and unique writes), the
token-bucket and full-pool cases of the design
review, overlapping reads of one hot chunk, adjacent 512-byte writes to one
chunk in flight together, host AXI errors on SQE and CQE accesses, DRAM
error responses, and a table-full index have no top-level test
yet.
