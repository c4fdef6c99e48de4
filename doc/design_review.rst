Coburg-NVMe design review
=========================

The architecture was reviewed before any RTL was written, and again later
with the second set of cases at the end of the table. Rows 17 and 18 came
from a review of the finished RTL rather than of the plan, and row 19 from a
top-level test. Each finding below is a concrete case that broke the design,
with the change that fixed it and the run that shows the fix holds. A row whose test is not written yet says
so, and the test plan lists what is still missing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Two tasks with one key reach the digest or hazard table in consecutive
       cycles. The second compares before the first's entry is written, so
       one digest gets two blocks, or two partial writes to one chunk both
       merge from the old block and one completed write is lost.
     - high
     - Every compare also matches the operations still in the table's
       pipeline and links behind them.
     - Top level: ``dup_hashed_at_once`` (one block for 16 concurrent
       copies) and ``partial_merge_race`` (runs of 512-byte sectors of one
       chunk written from four queues at once).
   * - 2
     - One namespace fills its floor and the whole shared slot pool with
       commands waiting for tokens or for a full CQ. Another namespace with
       an empty floor cannot be fetched, and neither can the admin queue.
     - high
     - A per-namespace cap on the shared pool, an admin reserve, drop and
       rewind of an SQE that finds no slot, and fetch gated by CQ space.
     - Unit: ``sq_fetch`` test ``slots`` (floor, cap, admin reserve, drop
       and rewind with back-off). Top level: ``admin_pool_full`` and
       ``token_buckets`` (throttled namespaces beside a reader).
   * - 3
     - A flood of large writes holds every task tag, and tasks were created
       in dispatch order, so a 4 KiB read waits about 6,000 cycles behind a
       32-chunk command and the read-latency target fails.
     - high
     - Task tags get a per-namespace floor and a shared pool, and tasks are
       created round robin over the namespaces that have resources.
     - Unit: ``prp_dma`` test ``ns_round_robin`` (a namespace without
       buffers holds up no other). Not written: the read-latency target test
       with large and 4 KiB flood
       writes.
   * - 4
     - In verify mode 64 writes of one content each hold the digest while
       they pin, read the block and compare, so the last waits for 64 serial
       flash reads.
     - medium
     - A hit releases the digest right after its pin and verifies outside
       ownership. A mismatch drops the pin as an ordinary decrement.
     - ``verify_duplicates`` and ``verify_corrupt``.
   * - 5
     - Twenty reads of one hot chunk wait for each other's flash reads,
       because reads were chained behind older reads.
     - medium
     - A read's lookup waits only for older writes, Write Zeroes and
       deallocates.
     - Unit: ``inflight`` test ``reads_overlap``. Top level:
       ``hot_chunk_reads`` checks the data of concurrent reads of one chunk
       under overwrites, but not that they overlap.
   * - 6
     - A reset in mid-traffic drops dirty cache lines and leaves the block
       table, maps and free ring torn in DRAM.
     - medium
     - None in hardware, because crash consistency of card DRAM is
       firmware's. A planned reset follows stop, idle and clean, and firmware
       restores the metadata after an unplanned one.
     - ``reset_mid_traffic`` and ``planned_reset``.
   * - 7
     - The host clears CC.EN with 300 commands in flight. Firmware deletes
       the queues, the host frees its pages and creates CQ 1 again, and an
       old task writes into freed pages and posts a stale CQE into the new
       CQ.
     - high
     - Firmware stops fetch globally or per SQ, in-flight commands run to
       completion, and firmware waits for the per-SQ outstanding count or the
       idle flag before it completes Delete SQ, clears CSTS.RDY or reports
       shutdown.
     - ``cc_disable_in_flight`` and ``delete_sq_in_flight``.
   * - 8
     - Holding duplicates to a running mean of unique latency only adds
       delay, so the duplicate mean ends about 3% above the unique one. The
       mean also mixes command sizes and starts at zero after reset.
     - high
     - Each chunk is held by the difference of the per-domain running means
       of the digest-to-commit span, seeded by firmware, and unique chunks
       are held instead when verify makes duplicates slower.
     - ``perf_constant_time`` (trust mode, single-chunk writes),
       ``perf_constant_time_verify`` (verify mode, unique chunks held),
       ``perf_constant_time_multi`` (commands of 2 to 8 chunks) and
       ``ct_mode_change`` at the top level, ``ct_hold``, ``ct_lists`` and
       ``ct_random`` in the ``cq_post`` testbench. Verify mode with
       multi-chunk writes has no top-level test.
   * - 9
     - Four namespaces weighted 8:4:2:1 flood unique writes. The queue forms
       at the SHA dispatcher, which served domains only, so namespaces of one
       domain were served first come, first served.
     - high
     - The SHA dispatcher and the back-end arbiter run deficit round robin
       over domains and then over the namespaces of each domain.
     - Unit: ``sha_farm`` tests ``drr_ns`` and ``drr_domain`` (8:4:2:1,
       every share within 1%) and ``backend`` test ``weights``. Top level:
       ``perf_fairness`` (one domain) and ``perf_fairness_domains`` (four
       domains).
   * - 10
     - Sixteen domains cannot own disjoint ways of an 8-way cache, and an
       index operation holding two buckets of one set would deadlock if
       locked lines had to stay resident.
     - medium
     - Way masks may overlap and firmware groups domains. Locks are address
       locks in their owning unit, and the cache never pins a line or waits
       on a lock holder.
     - Unit: ``meta_cache`` tests ``one_way`` and ``overlap``, ``map_ref``
       test ``line_lock``, ``index`` test ``collide``. Not written at the top
       level: the read-latency target test with
       disjoint masks.
   * - 11
     - A planned reset clears the free ring's head and tail and the 64-entry
       index overflow store, which exist only on chip. Every new write then
       fails with Capacity Exceeded although blocks are free, or a ring
       declared full hands out a mapped block, and content indexed only in
       the overflow store is stored a second time.
     - high
     - Firmware reads the ring head and tail before the reset and loads them
       again with the ring-load register. The overflow store is mirrored in
       DRAM and reloaded by the index whenever the controller is enabled.
     - Unit: ``index`` test ``reload`` and ``map_ref`` test ``ring``. Top
       level: ``planned_reset`` restores the ring, but its index never
       reaches the overflow store.
   * - 12
     - A tenant writes a fresh chunk to two LBAs at once. The second write
       waits for the first's index update and then hits, with a span as long
       as a unique write's. Enough such pairs pull the duplicate mean up to
       the unique mean, the hold falls to zero, and the tenant can then probe
       for another tenant's content by timing.
     - high
     - Duplicates that waited for a digest owner form a third class with its
       own running mean, and each class is held by its difference from the
       slowest class's mean.
     - ``ct_waited_guess`` at the top level and ``ct_classes`` in the
       ``inflight`` testbench.
   * - 13
     - Two SQs share a CQ of eight entries. Each passes the CQ room check
       against its own outstanding count, so 16 commands are fetched. The
       host stops reading the CQ and clears CC.EN, the held commands keep
       their slots, and the idle flag never rises.
     - high
     - Fetch reserves a CQ entry for every command, counted per CQ over all
       of its SQs, and shortens the burst to the free room.
     - Unit: ``sq_fetch`` test ``cq_reserve``. Top level:
       ``cc_disable_in_flight``.
   * - 14
     - A FUA write completes after its data reached flash, while its L2P
       entry is still a dirty cache line. An unplanned reset loses the line,
       and nothing outside it ties the block to the LBA.
     - high
     - A FUA write, and every write before a Flush, completes only after its
       L2P line is written back to DRAM.
     - Top level: ``write_fua``, ``flush_durable``, ``fua_flush_random`` and
       ``reset_after_fua``.
   * - 15
     - An Asynchronous Event Request stays outstanding on the admin queue and
       holds a command slot, so the idle flag never rises and controller
       disable, shutdown and a planned reset wait forever.
     - high
     - Admin commands held by firmware do not count toward the idle flag, and
       firmware can release one through the mailbox without a CQE, which also
       returns its CQ 0 reservation.
     - Unit: ``cq_post`` test ``discard``. Top level: ``aer_cc_disable``.
   * - 16
     - The block is reset alone while DRAM holds half of a write burst or a
       flash read is outstanding. After reset the next write completes the
       old burst, or the old read completes under a reused tag.
     - medium
     - The specification requires the host DMA port, the DRAM port and the
       flash back end to be reset with the block, discarding outstanding
       transactions. The testbench resets its models with the block.
     - Top level: ``reset_mid_traffic``, whose models are reset with the
       block.
   * - 17
     - A DRAM controller takes an address only together with its first data
       beat, which AXI4 allows. The cache's write-back offered its W beats
       only after AWREADY, so its first write-back deadlocked the cache and
       every unit behind it. The wired host mux had the same dependency,
       because it recorded an AW for its W order only when the host took it.
     - high
     - A write-back offers its address and first beat in the same cycle and
       ends when both are taken, in either order. The wired host mux records
       an AW on the first cycle it is offered. Assertions at the top check
       that every VALID holds until READY and that no AW waits long without
       write data.
     - Unit: ``meta_cache`` test ``writeback_mix`` in every DRAM ready mode,
       ``writeback`` and ``writeback_all_two`` with the address held for
       data, and the ``common`` tests ``axi_mux`` in every host ready mode
       for both mux forms. Top level: ``random_mixed``, ``write_fua``,
       ``flush_durable`` and ``fua_flush_random`` with DRAM and host ready
       modes. Formal: the W lead property of ``axi_mux``.
   * - 18
     - A constant-time domain with its class means far apart holds every
       result for tens of thousands of cycles. Held results had given back
       their task tags, so at the full write rate they filled the shared hold
       store, and the result at the store's input then stalled every result
       behind it, of every domain and CQ.
     - high
     - Every domain has a share of the store, set by firmware and reset to a
       sixteenth of it. A domain at its share releases its own oldest held
       result early and counts it, so the store never refuses a result and
       only that domain's hold weakens.
     - Unit: ``cq_post`` tests ``ct_share``, ``ct_share_zero`` and
       ``ct_share_over``, ``qos`` register tests. Top level:
       ``ct_isolation`` and ``ct_share_zero``.
   * - 19
     - Found by a top-level test. A reader's 4 KiB reads ran beside two
       namespaces whose token buckets released their read floods in bunches.
       The PRP write engine took DMA requests in arrival order, one task at a
       time, so each reader task waited behind every flood DmaZeroHost queued
       ahead of it, three to five tasks at p99, and the reader's p99 grew 24%
       to 37% against the 25% target. A read backlog of one namespace held
       the next read task of another in the same way.
     - high
     - Resolved PRP tasks wait in one queue per namespace and direction, and
       the read and write engines take them in round robin over namespaces.
       The write engine asks for its next task only near the end of the
       current one. PRP and SGL write bursts alternate at the write merge.
     - Unit: ``prp_dma`` tests ``ns_writes``, ``ns_zero``, ``ns_reads`` and
       ``ns_mixed``, and ``throughput`` for the write stream's rate. Top
       level: ``perf_read_isolation`` and ``perf_unique_writes``. The
       reader of ``token_buckets`` still grows past 25% on some seeds,
       because it gets one turn in three while both floods are backlogged,
       and that test stays a known failure.

Review of the SGL addressing plan
---------------------------------

The plan for SGL addressing was reviewed on its own before any of its RTL, by
working cases through it against the existing cbg_prp_dma design. Rows S1 to
S10 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A Segment at X holds a zero-length Data Block and a Segment pointing
       back to X. Every descriptor rule passes and no byte is consumed, so
       the walk never ends and the namespace and the idle flag hang. A host
       that rewrites a list into a loop does the same to the walk at DMA
       time.
     - high
     - Each walk has a bound on the descriptors it reads, floor(T / 2) + 16
       at task creation and 2,064 per task at DMA time. One more fails the
       command or the task with Invalid Number of SGL Descriptors.
     - Unit: ``sgl_walk`` ``bound``, ``sgl_resolve`` ``bound``,
       ``prp_dma_sgl`` ``sgl_errors``. Top level: ``sgl_loop_lists``.
   * - S2
     - One namespace reads through lists of one 64-byte Data Block per
       segment. Each of its DMA steps needs 64 dependent list reads while
       the shared write engine streams only its task, so another namespace's
       reads wait, and its writes hold every host read ID.
     - high
     - The resolver has eight contexts with piece FIFOs, at most four per
       namespace, and a waiting store per namespace. The write engine may
       switch context at every burst. SGL data reads use one ID per
       context, apart from the PRP engine's IDs.
     - Unit: ``sgl_resolve`` ``isolation`` and ``cap``, ``sgl_write``
       ``late``, ``sgl_walk`` ``slow_ns``. Top level: ``sgl_isolation``.
   * - S3
     - A read task that lies wholly in Bit Buckets issues no write, so no
       write response answers its DmaToHost and the command never completes.
     - high
     - Each context counts its own bursts and write responses, and a task is
       answered once its last piece is taken and its responses are in. A
       task with no burst is answered at once. Tasks of different contexts
       are answered in the order they finish rather than in order.
     - Unit: ``sgl_write`` ``buckets``, ``prp_dma_sgl`` ``sgl_bucket``.
       Top level: ``sgl_bucket_reads``.
   * - S4
     - A Dataset Management range list over SGL with a range split across
       two Data Blocks cannot be parsed by the beat parser, and a slow
       segmented list holds the single check pass while other namespaces'
       Dataset Management commands wait.
     - medium
     - An SGL range list is moved into a chunk buffer of the namespace's
       own reservation by an SGL request through the resolver and the read
       engine, which take any piece shape, and the check and task creation
       read the ranges from that buffer. The check never waits on host
       memory, and a slow list holds only its own namespace's resolver
       queue.
     - Unit: ``prp_dma_sgl`` ``sgl_dsm``, ``sgl_read`` ``lists``. Top level:
       ``sgl_dsm_split_ranges``, ``sgl_psdt_opcodes``.
   * - S5
     - A list read error between two pieces that share a buffer line frees
       the read ID with beats still arriving and a partial line kept, so the
       next task on that ID takes stale bytes of another tenant.
     - medium
     - The resolver ends the task's pieces with an error mark. The read
       engine answers the mark only after every beat issued on the ID has
       arrived, and drops the partial line.
     - Unit: ``sgl_read`` ``error_mark``, ``sgl_resolve``
       ``error_drain``, ``prp_dma_sgl`` ``sgl_mark``.
   * - S6
     - Eight queues of one namespace send 4 KiB writes whose SGL1 is a Last
       Segment. One walk at a time per namespace splits one command per host
       round trip, about 14 bytes per cycle against the 21 required.
     - medium
     - A command of one chunk needs no walk, because its cursor is SGL1. The
       walker prefetches the first list beat of the commands at positions 1
       to 3 of each namespace queue into windows of their own, so the walks
       of one namespace run back to back.
     - Unit: ``sgl_walk`` ``prefetch``, ``prefetch_ids``, ``prp_dma_sgl``
       ``sgl_prefetch``. Top level: ``perf_unique_writes_sgl``.
   * - S7
     - A command fails on its first descriptor while a prefetched list read
       is still out. Its CQE is posted first, the host frees the list, and
       the late read meets freed memory.
     - medium
     - The walk's end entry and the resolver's error mark wait until every
       list read they issued has returned, and cmd_split waits for the end
       entry. List reads keep the idle flag low.
     - Unit: ``sgl_walk`` ``early_end``, ``prefetch_end``, ``sgl_resolve``
       ``error_drain``. Top level: ``sgl_early_error``.
   * - S8
     - The plan claimed under 1% of host read bandwidth for lists. With
       whole-beat reads at DMA time it is 2% to 3.5% and a round trip per
       DMA step.
     - low
     - Budget restated, and the targets are measured on SGL commands.
     - Top level: ``perf_unique_writes_sgl``.
   * - S9
     - A list changed between the walks can give neither an error nor the new
       data, so the plan's claim was wrong.
     - low
     - The specification says undefined data in the command's own blocks or
       an error, never a hang or an access outside its buffer.
     - Top level: ``sgl_list_rewrite``.
   * - S10
     - The specification failed PSDT other than 0 for every command and
       said that a command failing its SGL checks has no effect, which
       contradicts the partial effect of list errors.
     - low
     - PSDT 11b fails every command, Flush and Write Zeroes ignore DPTR, and
       only the checks of PSDT and SGL1 have no effect.
     - Unit: ``sq_fetch_sgl`` ``psdt``. Top level: ``sgl_psdt_opcodes``.
   * - S11
     - Found in the RTL review. With at most four contexts per namespace,
       two namespaces with slow lists held all eight resolver contexts, and a
       third namespace's requests waited for their list reads. Four such
       namespaces likewise held all eight walker read IDs.
     - high
     - A namespace that holds no context may take any free one, and one
       that holds some takes another only while two stay free. A namespace
       with a walker read in flight issues a second only while two IDs stay
       free.
     - Unit: ``sgl_resolve`` ``isolation_two``, ``sgl_walk``
       ``slow_four``.
   * - S12
     - Found in the RTL review. The walker took a start while in reset and
       acted on read data and pops in the first cycle after it.
     - low
     - The walker's inputs open at the first clock edge after reset, as every
       other port does.
     - Unit: ``sgl_walk`` ``reset``.

Review of the LZ4 and extent store plan
---------------------------------------

The plan for LZ4 compression and the extent store was reviewed before any of
its RTL, by working cases through it against the requirements and the
specification of the built block. Rows L1 to L5 are its findings, and the
plan and the specification carry each fix. The reviewer found no fault in
two allocations into one open block, a close meeting the death of a block's
last extent, a pin meeting a dying slot, write failures or a reset with open
blocks, and the extent protocol model checks the first four of these.
Compression is not built in this revision, so apart from the model runs
every test in this table is still to be written, together with the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Compression time depends on the content. A constant-time tenant
       writes unique chunks whose compression time lies far from that of a
       probe chunk C, which drags its domain's unique mean away from C's. A
       new C then completes at its own compression time and a held duplicate
       at the mean, so one write shows whether another tenant holds C,
       although the class means agree. Namespaces with and without
       compression in one domain hold duplicates to a mixed unique mean, over
       10% off for the namespace without it, and verify decodes add the same
       kind of content-dependent time to duplicates.
     - high
     - For constant-time commands the compression farm answers a fixed time
       after it took the chunk, and a verify decode answers a fixed 1,312
       cycles after its decoder grant. Means and hold lists are kept per
       domain and compress mode.
     - Not written: top-level constant-time test with a probe whose
       compression time lies far from its domain's mean, comparing duplicate
       and unique latency per write, and the same with compressing and
       non-compressing namespaces in one domain.
   * - L2
     - With compression the hold grows to about 4,500 cycles, so about 26
       results of a domain are held at once at the full write rate, against a
       reset share of 16. Every further duplicate forces an early release,
       and a rewrite of stored data completes about 1,700 cycles early.
     - medium
     - A hold store of twice the task tags (512 in the full configuration)
       and a reset share of 32 per domain.
     - Not written: constant-time test of a domain rewriting stored data with
       compression on, checking the 2% target and the early-release count.
   * - L3
     - Decoders reserved at flash issue are held across the flash latency. A
       flood of unaligned 512-byte-format unique writes over compressed data
       merge-reads through every decoder, and a reader of compressed data in
       another domain waits behind about 256 merges, which roughly doubles
       its p99. The decode time was also not bounded at 600 cycles.
     - medium
     - Only an input RAM is reserved at issue, from a pool with a floor and
       a cap per domain. Decoders are granted by deficit round robin over
       domains once the extent has arrived. Eight decoders in the full
       configuration, each at least one sequence per cycle, and the bound
       restated as 1,280 cycles plus the pipeline.
     - Not written: read-isolation test with a flood of unaligned
       512-byte-format writes over compressed data.
   * - L4
     - The plan stored only the sector count. An LZ4 block has no end
       marker, so LZ4_decompress_safe fails on a padded length, and the
       planned check of every stored extent against lz4 could not run.
     - medium
     - The exact length is stored with the extent (block line, L2P and
       index entries) and passed to the decoder, which checks that the
       stream ends there.
     - Not written: reference-model check of every stored extent with
       LZ4_decompress_safe over its exact length, and decoder unit tests of
       streams that end early or late.
   * - L5
     - Clearing the live bit after the delete is a second write of the block
       line and a close is another, so the claim that DRAM accesses stay as
       they are was wrong, and namespaces without compression would pay too.
     - low
     - A raw block is closed at allocation and has one slot, so it is
       pushed right after its delete with no further line write. The budget
       is restated at about 13.5 line accesses per overwriting compressed
       chunk.
     - Not written: DRAM access counts reported by the unique-write tests
       with and without compression. The model runs ``extent_*`` of
       ``make model`` check the raw free path.
