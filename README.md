# Coburg-NVMe

Coburg-NVMe is the NVMe I/O command and data path of a deduplicating storage
card, written in SystemVerilog. It serves up to 128 I/O queue pairs and the
admin queue, 32 namespaces in 16 dedup domains and 1,024 commands in flight.
Every 4 KiB chunk of written data is fingerprinted with salted SHA-256 and
looked up in a fingerprint index in card DRAM, which decides whether the chunk
is written to a new flash block or references a block already stored.

Release 1.0 is revision 8ab33d0 (tag `v1.0`). Later revisions add SGL
addressing for Read, Write and Dataset Management, built in both shipped
configurations, and a round robin over namespaces for the host data moves.
The LZ4 compression unit `cbg_lz4` is built and tested on its own and is not
yet connected, so no data is compressed. The results below say which revision
each was measured on.

```
 BAR0 AXI-Lite ---+        +--- management AXI-Lite, mailbox irq
                  v        v
             +-----------------+   tables, weights, tokens
             |     cbg_qos     |--------------------------------+
             +-----------------+                                |
    doorbells |            ^ admin SQEs                         |
              v            |                                    |
  host   +--------------+  |  commands  +-------------+         |
  AXI <->| cbg_sq_fetch |-------------->| cbg_prp_dma |<---+    |
  mux    +--------------+               +-------------+    |    |
   ^  ^                   new task,     |  ^  lines        v    |
   |  |                   host data     v  |        +---------------+
   |  |  +-------------------------------------+    | cbg_chunk_buf |
   |  |  | cbg_inflight: sequencer, digest     |<-->+---------------+
   |  |  | table, LBA hazard table             |       ^        ^
   |  |  +-------------------------------------+       |        |
   |  |    |         |           |          |        |        |
   |  |    v         v           v          v        |        |
   |  | sha_farm  cbg_index  cbg_map_ref  cbg_backend-+---> flash queues
   |  |             |           |                          and streams
   |  |             +-----+-----+
   |  |                   v
   |  |            cbg_meta_cache ---> card DRAM AXI (256-bit)
   |  |
   |  +-- cbg_cq_post <--- task results --- cbg_inflight
   |         +--> MSI-X requests
   +-- SQE reads, PRP and data reads and writes, CQE writes
```

## Features

- NVMe 2.0 controller registers and doorbells on BAR0, up to 128 I/O queue
  pairs plus the admin queue, whose commands pass whole to firmware through a
  mailbox.
- SQ arbitration by round robin or weighted round robin with an urgent class,
  SQE fetch in bursts of up to 8, command checks, 1,024 command slots with a
  floor and a cap per namespace and an admin reserve, and CQ entries reserved
  at fetch over every SQ of a CQ.
- Read, Write (with FUA), Flush, Write Zeroes and Dataset Management
  deallocate with PRP1, PRP2 and chained PRP lists at dword offsets, in the
  512-byte and the 4 KiB LBA format. A partial chunk is merged with the old
  data and rehashed. Dataset Management ranges are checked against the
  namespace size before any chunk changes.
- SGL addressing for Read, Write and Dataset Management: Data Blocks at
  dword alignment and granularity, Segments and Last Segments, Bit Buckets in
  reads and lists that describe more than the transfer. Each list is walked
  at task creation and again per task when its data moves, with descriptor
  bounds, so a list that loops ends with an error. The first list beats of
  the commands queued behind a walk are read ahead. A Dataset Management
  range list is moved whole into a chunk buffer of its namespace and checked
  from there before any task is created. Slow lists of one namespace hold no
  other namespace, and a command's CQE follows every list read made for it.
- Per namespace: dedup on or off, dedup domain (16 domains), trust-hash or
  verify-by-compare on a hit, and constant-time completion.
- 24 SHA-256 engines at one round per cycle, each starting from its domain's
  salted midstate, dispatched by deficit round robin over domains and
  namespaces.
- A 256-entry digest table and an LBA hazard table that order writes with the
  same content or to the same chunk, with same-key forwarding, following a
  protocol that was model-checked in Murphi.
- A fingerprint index of two-choice buckets in card DRAM with a 64-entry
  overflow store mirrored in DRAM, block reference counts that are incremented
  before the old block is decremented, all-zero chunks kept as a flag, and a
  free-block ring with prefetch.
- A 256 KiB, 8-way write-back metadata cache with 32 MSHRs, way masks and MSHR
  caps per domain, and write-back requests for one line or every dirty line,
  answered after DRAM's write responses.
- FUA writes and Flush complete only once the L2P lines they depend on are
  written back to DRAM.
- Constant-time completion: per domain, running means of the digest-to-commit
  span of unique chunks, duplicates and duplicates that waited for another
  write of the same content, and a hold by the difference from the slowest
  mean, seeded by firmware. Each domain holds at most its share of the hold
  store, and beyond it releases its own oldest result early and counts it,
  so one domain's holds never delay another's completions.
- Flash back-end commands with credits and weights per domain, verify reads
  with byte compare, and two retries of media errors.
- Phase-tagged completions, CQ-full back-pressure per CQ, coalescing by count
  and time per MSI-X vector, and MSI-X requests after each CQE's write
  response.
- Error outcomes for host, DRAM and flash errors as the specification gives
  them: a DRAM error ends the task that needed the data with Internal Error
  and changes no count on its basis, and the controller reports fatal status.
- Token buckets per namespace, statistics counters and events for firmware.
- Host data moves (reads into chunk buffers, writes of read data and zeros)
  queued per namespace and direction and started round robin, so once a
  task's earlier tasks of its namespace have started, it waits for at most
  one task of each other namespace with work queued and three already on
  their way.
- A read-only register of the build's options and sizes (SGL support, engine
  and tag counts), from which firmware takes the SGLS value it reports.
- AXI masters that never make a VALID wait for its READY: on the DRAM and
  host ports a write's data may be taken before its address, so the slaves may
  hold AWREADY until they see write data, even only together with the first
  beat of that address's own burst.
- PRP list, SGL list and data reads keep a bound on their beats outstanding
  at the host that follows its measured read latency, so a host that answers
  reads in order returns few data beats ahead of an SQE fetch, and a host with
  several hundred cycles of read latency still keeps the write path at full
  rate.

## Build and test

The checks that CI runs:

```
make lint test elab coverage formal mutants
```

`.ci/run` installs the packages they need and runs these targets one by one.
Every target runs even when an earlier one fails, and the run ends with a
table of the seconds each target took.

`make lint` runs Verilator (`-Wall`) and slang on the full and the layout
configuration and on the LZ4 unit alone, and checks that the gate-level test's copy of the top's ports
matches `cbg_top`. `make test` builds every unit testbench and the top-level
testbench and runs every test on fixed seeds in Verilator and in the
simulator. A test line that carries `+simulator=verilator` runs in Verilator
alone: these lines repeat a test of both simulators with another seed and a
slave ready mode (`doc/test_plan.rst` says why the second simulator adds
nothing there), and no test that measures a target is among them. The
top-level tests start the design from a random initial state in both. The Verilator testbenches are built with line and branch counters,
so each Verilator run also writes the coverage data of its test and
`make coverage` compiles and runs nothing again. The testbenches listed in
`VERILATOR_O1_TESTBENCHES`, the top level among them, are compiled at -O1,
which more than halves the top level's compile time against Verilator's
default -Os, the two `sq_fetch` testbenches at -O0, which builds their one
large coroutine several times faster, and the others at -Os. The tests compared at both levels wrote the same
coverage data. Where ccache is installed, the Verilator runtime library is
compiled once for all testbenches, in a cache in the build folder. The
top-level testbench takes longest to compile,
so its build starts first and compiles on 6 jobs of its own
(`VERILATOR_TOP_JOBS`), while the unit testbenches, split for 2 jobs each
(`VERILATOR_JOBS`), compile within make's shared job slots. `make elab` reads the whole
design into synthesis and refuses latches, combinational loops, undriven and
multiply driven nets. `make coverage` merges the data of the Verilator runs
and checks line and branch coverage of the RTL against 90% (see
`dv/coverage/README.rst`). Run on its own, it first runs the Verilator tests
that have no result yet. `make formal` runs the proofs in `formal/`, which CI
starts one per core, and `make mutants` runs the planted faults of
`dv/mutants/mutants.tsv` against their tests. Outside CI, `make model` runs
the protocol models in `model/`, `make synth` runs synthesis and `make pnr`
runs the layout flow, the equivalence checks and the gate-level test (see
`syn/README.rst`). The commands of the team's synthesis, layout, simulation
and equivalence tools are kept in `tools/`, whose README gives their versions
and which tool runs each step.

## Documents

- `doc/interface.rst`: ports, registers, command behaviour and the outcome
  wherever requests meet. This is the specification the tests are written
  from.
- `doc/architecture.rst`: units, the chunk task, ordering rules, budgets.
- `doc/design_review.rst`: the review table of the architecture.
- `doc/test_plan.rst`: the tests and what each one covers.
- `doc/protocol_model.rst`: the Murphi models of the ordering protocol and of
  the extent store that LZ4 compression will use.
- `doc/lz4.rst`: the LZ4 compression farm.
- `sw/cbg_regs.h`: the register header for firmware.

## Measured results

Figures measured on this repository's own tests and flows, each with the make
target that produced it. Requirements' targets are shown as given there.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Unique 4 KiB writes, 8 queues at depth 32, DRAM at 60 cycles, back end at full rate | at least 21 bytes per cycle | On one namespace, over 384 completions after the first 320: with the host answering reads after 20 to 120 cycles, reordered across IDs, 23.25 bytes per cycle in both simulators; in order after 400 cycles (write responses after 20), 23.27 in both; in order after 300, 23.26 (simulator) and 23.27 (Verilator); reordered after 200 to 600, 23.29 and 23.27. On four namespaces of two queues each, write responses after 20 cycles, over 150 completions after the first 50: reads in order after 40 cycles, 23.69 in both; in order after 400, 23.52 in both; reordered after 200 to 600, 23.56 and 23.85. All on 9204bef | `make test`, top `perf_unique_writes` |
| Unique 4 KiB writes through SGL, all eight queues on one namespace, otherwise as above | at least 21 bytes per cycle | 23.28 and 23.24 (simulator), 23.27 and 23.28 (Verilator), with SGL1 a Data Block and a Last Segment of two Data Blocks | `make test`, top `perf_unique_writes_sgl` |
| Unique 32 KiB writes through SGL, all eight queues on one namespace, otherwise as above | at least 21 bytes per cycle | 23.27 and 23.24 (simulator), 23.27 and 23.25 (Verilator), with SGL1 a Last Segment of eight Data Blocks and a chain of four segments of two | `make test`, top `perf_unique_writes_sgl_32k` |
| 99th-percentile 4 KiB read latency at depth 4 through SGL, against PRP | | 629 against 645 cycles (simulator), 625 against 627 (Verilator) | `make test`, top `perf_unique_writes_sgl` |
| 99th-percentile 4 KiB read latency at depth 4 while another namespace reads and writes through lists of one 64-byte Data Block per segment | grows at most 25% | 670 to 694 cycles, +3.6% (simulator); 655 to 745 cycles, +13.7% (Verilator), each p99 the 297th of 300 reads, with the list namespace at 31 or 32 commands in flight throughout (7 and 8 of them completed in the window) | `make test`, top `sgl_isolation` |
| SGL writes into chunk buffers, 48 writes of 32 KiB | | 63.1 bytes per cycle with SGL1 a Data Block, 61.6 (simulator) and 61.8 (Verilator) with a Last Segment of two Data Blocks | `make test`, `prp_dma_sgl` `sgl_throughput` |
| Splitting of 64 SGL writes of 32 KiB on one namespace, SGL1 a Last Segment of two Data Blocks, list reads at 40 cycles | at least 0.2 tasks per cycle (one command per list round trip gives at most 0.11) | 0.235 and 0.228 tasks per cycle (Verilator), 0.237 and 0.232 (simulator), seeds 1 and 2 | `make test`, `prp_dma_sgl` `sgl_prefetch` |
| Another namespace's task beside 30 queued DmaToHost, DmaZeroHost or DmaToBuffer tasks of one namespace | one task of each other namespace and three on their way | started after 0, 0 and 1 of the 30 (both simulators), the DmaToHost 40 cycles after it was queued | `make test`, `prp_dma` `ns_writes`, `ns_zero`, `ns_reads` |
| Four saturating namespaces weighted 8:4:2:1, share over 100,000 cycles | each within 5% of its share | worst 2.3% off in one domain and 1.0% in four (simulator); 1.0% in one and in four (Verilator), on 9204bef | `make test`, top `perf_fairness`, `perf_fairness_domains` |
| 99th-percentile 4 KiB read latency at depth 4 while another domain floods unique writes at depth 128 | grows at most 25% | With a host that answers each read burst 20 to 120 cycles after taking its address (drawn per burst) and sends each beat from a random one of the due bursts, so that reads of different IDs return out of order: 660 to 685 cycles, +3.8% (simulator); 626 to 658 cycles, +5.1% (Verilator), on 9204bef | `make test`, top `perf_read_isolation` |
| The same with a host that answers reads in the order it took them, one beat a cycle | grows at most 25% | Reader alone 150 reads, then 150 beside a flood on four SQs at depth 32 that has run 25,000 cycles, flash commands 60 cycles. Reads and write responses at 40 cycles (seeds 3, 6, 8 and 11): 528 cycles alone, at worst 629 under the flood, +19.1% (simulator, seed 8), and 588, +11.4% (Verilator, seed 8). Both at 100 cycles (seeds 1, 2 and 12): 747 alone, at worst 822, +10.0% (simulator), and 806, +7.9% (Verilator). Reads alone at 100 cycles, write responses at 20 to 120: 705 to 765, +8.5% (simulator), and 725 to 799, +10.2% (Verilator). Reads alone at 40 cycles: 613 to 717, +17.0% (simulator), and 643 to 669, +4.0% (Verilator). The one-SQ flood of `perf_read_isolation` with reads and write responses at 100 cycles: 626 to 733, +17.1% (simulator), and 626 to 735, +17.4% (Verilator). All on 9204bef | `make test`, top `perf_read_isolation_in_order` and `perf_read_isolation` seed 55 |
| Constant-time mode, mean latency from submission to CQE of duplicate against unique 4 KiB writes, which take turns at 16 commands in flight (320 measured after 96) while another domain writes unique chunks at depth 16, flash latency 50 to 400 cycles | under 2% apart | 5,702.7 and 5,672.4 cycles, 0.54% apart (simulator); 5,677.6 and 5,659.8, 0.32% (Verilator) | `make test`, top `perf_constant_time` |
| Constant-time mode in verify mode, where duplicates are the slower class and unique chunks are held, mean latency from submission to CQE of duplicate against unique 4 KiB writes, which take turns at 16 commands in flight (320 measured after 256) while another domain reads from flash at depth 40, flash latency 50 to 400 cycles | under 2% apart | 7,229.2 and 7,251.9 cycles, 0.31% apart (simulator); 7,240.9 and 7,275.8 cycles, 0.48% apart (Verilator) | `make test`, top `perf_constant_time_verify` |
| Constant-time mode, mean latency from submission to CQE of duplicate against unique writes of 2 to 8 chunks, in pairs of equal size at 3 commands in flight with no other traffic (80 pairs measured after 12), flash latency 50 to 400 cycles | under 2% apart | 5,469.1 and 5,502.6 cycles, 0.61% apart (simulator); 5,471.3 and 5,511.7 cycles, 0.73% apart (Verilator) | `make test`, top `perf_constant_time_multi` |
| Constant-time mode, mean latency from submission to CQE of a guessed write of content that another tenant of the domain holds against one that it does not (half of those held by another domain, half new), on four queues at up to 8 commands in flight, where each guess follows one new content written to two LBAs at once, so that one of the two waits for the other (40 rounds per queue measured after 8), flash latency 50 to 400 cycles | under 2% apart | 5,232.6 and 5,299.0 cycles, 1.25% apart (simulator); 5,246.5 and 5,277.9, 0.59% (Verilator) | `make test`, top `ct_waited_guess` |
| Another domain's latency from submission to CQE, 800 single-chunk reads and unique writes in turn at depth 8, started 16,000 cycles after a constant-time domain with far-apart means (unique seed 256 and duplicate seed 120,000 cycles, share 24) began to flood unique 8-chunk writes at depth 64, flash latency 1 cycle | mean and 99th percentile at most 5% above the run with the mode off | on 0161160, mean 3,527.2 against 3,552.4 cycles and 99th percentile 9,698 against 10,159 (simulator), mean 3,527.4 against 3,558.9 and the same percentiles (Verilator); 2,152 early releases counted in the simulator's run | `make test`, top `ct_isolation` |
| SHA farm, 24 engines busy | | 4,225 cycles per chunk per engine, 23.27 bytes per cycle | `make test`, `sha_farm` `back_to_back` |
| Host read stream into chunk buffers, 48 Writes of 32 KiB | | 63.1 bytes per cycle | `make test`, `prp_dma` `throughput` |
| Host write stream from chunk buffers, 48 Reads of 32 KiB | | 63.0 bytes per cycle | `make test`, `prp_dma` `throughput` |
| Metadata cache hits | | one per cycle | `make test`, `meta_cache` `hit_throughput` |
| LZ4 unit, 24 engines busy on incompressible chunks | 23 bytes per cycle (the plan's budget) | 57.5 bytes per cycle, all answered raw; compressed sizes equal to `LZ4_compress_default`'s on repeated and periodic chunks and about 6% larger on text-like ones (ratio 1.82 against 1.93), every result decoded by `LZ4_decompress_safe` | `make test`, `lz4` `throughput`, `kinds` |
| Line and branch coverage of the RTL | 90% | 99.5% of lines (7,057 of 7,092), 98.7% of branches (2,691 of 2,726), the LZ4 unit at 96.6% and 93.4%, all 8 test-plan cover points hit, from the 526 passing Verilator runs of the two-core `.ci/run` of 3e47677 (the target failed there only because `wrr_urgent` failed, now a known failure) ; the eight-core run of bf021ab merged its 545 passing Verilator runs to 99.5% of lines (7,045 of 7,080) and 98.7% of branches (2,682 of 2,716), all 8 cover points hit; the eight-core run of 295fc3d merged its 591 passing Verilator runs to 99.5% of lines (7,103 of 7,138) and 98.8% of branches (2,706 of 2,740), all 8 cover points hit | `make coverage` |
| Full configuration, synthesis at the ASAP7 slow corner, 3.0 ns | 333 MHz | release: 1.44 million cells, 321,211 flops, 405 macros, 726,929 square micrometres, layout estimate met by 49 ps; with SGL (3ac5a10): 1.61 million cells, 361,265 flops, 438 macros, 760,829 square micrometres, met by 45 ps; after the later SGL work (94c3bac): 1.67 million cells, 373,503 flops, 457 macros, 773,248 square micrometres, met by 23 ps; with the read bound that follows the host's latency (9204bef, two threads): 1.68 million cells, 374,090 flops, 457 macros, 774,706 square micrometres, met by 2 ps, on the back end's dispatcher counts | `make synth-full` |
| Layout, per unit at the layout configuration, both corners, 3.0 ns | every net routed, no DRC, no negative slack, routed netlist equal to the RTL | one `make pnr` call passes over all eleven units: each routes every net with no DRC violation, meets setup (worst +188 ps, `index`) and hold (worst +3 ps at BC, `qos`) at both corners, and is proved equal to its RTL; with SGL (3ac5a10) `sq_fetch` and `prp_dma`, the two units it changes, were laid out again and pass every check (least setup slack +178 ps in `prp_dma`, least hold slack +7 ps at BC in `sq_fetch`), the other nine were not rerun; see `syn/README.rst`; after the later SGL work, `prp_dma` and `qos` (3e47677) and `sha_farm` and the LZ4 unit on its own (94c3bac) were laid out again and pass every check (least setup slack +105 ps in `prp_dma`, least hold slack +12 ps at BC in `qos`, `sha_farm` and `lz4`), and the other eight units were not rerun; after the port fixes, `cq_post`, `qos` and the LZ4 unit (5a1b5ed) were laid out again and pass every check (least setup slack +399 ps in `qos`, least hold slack +11 ps at BC in `cq_post`), and the other eight units were not rerun; with the DMA unit's read address masks, `prp_dma` (9204bef) was laid out again and passes every check (setup +137 ps and hold +2 ps at WC, hold +7 ps at BC), and the other ten units were not rerun | `make pnr`, `make pnr-prp_dma` |
| Gate-level test of the layout top's synthesized netlist from x | passes | `first_cycle_access` passes on 992,018 cells (release) and on 1,150,654 cells with SGL (3ac5a10), every control output known after reset, and on 1,193,901 cells of 3e47677 with the testbench of 1e03be5, which expects the layout configuration's build register, and on 1,190,989 cells of 0161160 with the host read limit, and on 1,185,971 cells of 9204bef, whose read bound follows the host's latency | `make pnr`, `make pnr-gate` |
| Protocol models | | the four runs of the message model pass with failed writes waiting for their turn in the chain, the largest in 276 s of its 300 s limit on a loaded machine; the models were not run again for this release, whose changes lie outside the protocol; the extent store's message model, run ahead of its RTL, passes its eleven runs (the largest 2.3 million states in 100 s) and each of its four runs with a rule removed finds its counterexample | `make model` |
| Formal proofs | | 8 of 8 pass in 50 s on two cores: digest table, SQ arbiter, chunk-buffer bank wait and host mux write order (wired and registered, with the bound on W waiting for AW) by full proofs; free ring past a wrap, and the wait bounds of the SHA, namespace and back-end dispatchers, by k-induction at small sizes (see `formal/README.rst`) | `make formal` |
| Mutants | 30 one-line faults, each killed, or proved equivalent and waived (at most two), and a share for later RTL | 42 rows (29 of the release's draws, since M15's line left the write engine, 5 over the SGL blocks, since M43's line left the walker, 4 over the namespace queues, the range-list move and the walker's list reads, M52 among them in place of M43, and 4 over the LZ4 unit): 40 killed and 2 waived, M11 with its equivalence proof and M38 with a proof that no longer passes (see the known issues); the whole table ran on bf14200 (39 killed, M43 line-gone, 2 waived) and M52 alone on 25abd37 (killed) ; the whole table ran again on bf021ab: 40 killed and 2 waived | `make mutants` |
| CI run (`.ci/run`) | 30 minutes on eight cores, 60 minutes on two | 98.5 minutes pinned to two cores with taskset on a clean clone of 3e47677, nothing else on those cores (lint 26 s, test 5,682 s, elab 3 s, coverage 8 s, formal 50 s, mutants 145 s), against 70 minutes before SGL; `make test` and `make coverage` failed there only on `wrr_urgent`, and `make mutants` on M47 (which named a test that never queues a prefetch, since changed) and M43 (line gone, since retired); the CI run that landed the release revision took 1,505 s on eight cores, and one of 2dae88f with SGL 40 minutes on eight cores beside a layout call; an eight-core run of bf021ab on a clean clone took about 19 minutes (lint 11 s, test 1,033 s, elab 1 s, coverage 6 s, formal 12 s, mutants 27 s) and failed only on `ct_isolation`, with the host read bound then at 96 beats, and therefore in `make coverage`; an eight-core run of 295fc3d on a clean clone passed every target in 18 minutes (lint 12 s, test 1,041 s, elab 2 s, coverage 5 s, formal 11 s, mutants 26 s) | `.ci/run` |

The rows that name revision 9204bef were measured on its RTL, in both
simulators with the seeds of `dv/top/tests.txt`; those that name 0161160
were measured there. The eight-core `.ci/run` of 295fc3d, with the same RTL
and the later top-level checker and tests, gave the same performance
figures in both simulators. The other
performance, coverage and CI figures come from the two-core `.ci/run` of
revision 3e47677 on a clean clone, whose RTL differs from this revision's in
the SHA and LZ4 farms' shared read port (the new SHA farm RTL was proved
equal to a netlist of the old one) and in the fixes of the completion
unit's queue table and statistics and the host read bound, which shift
their timing. `make test` fails if a target is missed in either simulator. The
LZ4 figures come from that run's unit tests. Synthesis and layout of the
release ran on revision 3ba62a2, those with SGL on revision 3ac5a10, and the
later ones on the revisions that `syn/README.rst` gives.

## Known issues

Each line gives the issue and its reason or state.

Features not built, failing tests and open checks:
- LZ4 compression is not built into the block. The compression unit
  `cbg_lz4` is built and passes its own tests, but the extent store, the
  decoders and the changes to the sequencer, the map, the index, the back end
  and completion posting that the specification describes are not, and no
  top-level test compresses data.
- The top-level test `token_buckets` fails its own bound and is on the
  known-failures list after two attempts at the design. A reader's
  99th-percentile latency beside two token-throttled read floods grows 18.4%
  to 32.5% (simulator) and 14.9% to 34.4% (Verilator) over seeds 1 to 6,
  against the 25% that the test borrows from the read-isolation target
  (before the round robin of host data moves it was 24.9% to 36.9% and 23.6%
  to 31.7%). The host write engine now serves namespaces in turn, so each
  flood task ahead of the reader is one of a bounded round, but the reader
  alone keeps the engine 55% busy and gets one turn in three while a bucket
  refill keeps both floods backlogged. The requirements' read-isolation
  target itself is met (`perf_read_isolation`). The measurements are in
  `dv/top/failures.md`.
- The top-level test `wrr_urgent` is on the known-failures list. The SQ
  fetch unit has not changed since the release, where the test passed, but a
  shift of a few cycles elsewhere made it count weighted SQE bursts as
  overtaking the urgent SQ. Probes showed those to be legal (the urgent
  burst's last beat was still in the fetch unit's beat FIFO), and the test
  now measures from that point. It still counts 1 or 2 bursts issued just
  after fetch tags free (Verilator seed 1, simulator seeds 2 and 5), which
  may be urgent grants waiting for a tag that the unit still holds, as its
  document allows. When a fetch tag is freed is not specified, so this is
  not settled. The case is in `dv/top/failures.md`.
- The gate-level test runs on the layout top only, because the full
  netlist (1.44 million cells) is too slow to simulate.
- Two mutants are waived (M11 and M38), and only M11's equivalence proof
  passes. The namespace queues changed the resolver's outputs, and M38's proof
  now leaves one of its 509 partitions (`pend_valid`) unproved at induction
  depths 2 and 8, so the M38 waiver is not established. It stays in
  `dv/mutants/waivers.txt` with that said. The proofs take up to 35 minutes
  each, so CI does not rerun them.
- The proofs run at small sizes: a 5-entry free ring with 2-bit values, the
  SHA dispatcher with 4 namespaces in 3 domains, the namespace dispatcher
  with 2 namespaces of unit cost, and the back end with 4 namespaces in 2
  domains. The invariants of the induction proofs name RTL registers, so a
  rename breaks them. The RTL's own `|->` assertions run only in simulation.
- The protocol models check the full mix of task kinds at two tasks only,
  and at three tasks verify mode never meets reads or partial writes. They
  leave out DRAM error responses. The store runs take up to 276 s of their
  300 s limit on a loaded eight-core machine, and on a machine loaded six
  times over `protocol_hazard` ran past the limit twice and
  `protocol_store_single` once. The extent model checks one domain, two slots
  and four sectors a block, and the full mix at two tasks only, and leaves out
  verify mode, decoder errors, partial writes and resets.
- Constant-time mode has no top-level test of verify mode with multi-chunk
  writes. A multi-chunk command completes with its slowest chunk, so unique
  commands of 2 to 8 chunks come out 0.2% to 0.8% slower than duplicates,
  and the gap grows with the spread of flash latency. After a change of load
  the means take about 64 chunks per class to follow, and the 2% target can
  be missed until then.
- The testbenches are not linted with slang (the RTL is).
- The constant-time unit test `ct_random` never reaches a domain's share, so
  early releases are tested only by the directed tests (`ct_share`,
  `ct_share_zero` and `ct_share_over` in `cq_post`, `ct_isolation` and
  `ct_share_zero` at the top level).
- The top-level test `ct_isolation` runs about 360 seconds in Verilator on a
  quiet machine with its 800 commands per run. The limit of a test is 1,800
  seconds, which a run can reach on a heavily loaded machine.
- The top-level assertion that write data follows an address offered at a
  master port within 256 cycles uses an estimated bound, sized for data
  writes that first read the chunk buffer, not a measured one.
- The ready mode `aw_with_w` of the DRAM and host models accepts a beat of an
  earlier burst as the data that releases an address. The strict mode
  `aw_with_own_w` waits for the address's own first beat and runs on both
  ports in five mixed-traffic lines, in Verilator only.
- The flash model keys its runs of media errors by operation and block, so
  two commands of one operation on one block in flight together share one
  run, and its record of which command failed after its retries can then
  be wrong. A retry after a recovered run now always succeeds in the model,
  so a run never starts on a retry.
- The in-order read-isolation test uses its host's fixed latency for write
  responses as well, except on two of its lines. At 100 cycles its reader's
  99th percentile alone is then 747 cycles, against 705 (simulator) and 725
  (Verilator) with write responses at 20 to 120 cycles, so its growth is
  taken from a higher base. The growth came out at +10.0% against +8.5% in
  the simulator, but at +7.9% against +10.2% in Verilator, so with faster
  write responses it can be larger.
- The interface specification includes the register map under a heading of
  the same name, so docutils reports the target "registers" twice and its
  two links to the register map do not resolve.
- The bucket test `bucket_rate_change` takes the byte bucket below zero
  with a 32 KiB write, because 24 writes of 4 KiB did not take it below
  zero in this testbench.

Design limits:
- The host read bound learns the host's latency only between bursts of read
  beats (interface specification, Host DMA). After a host speeds up in
  mid-stream the bound stays at its higher value, and SQE fetches wait
  behind more data beats, until the read channel idles. A host that slows
  down leaves idle cycles under the old bound, so the bound follows it.
- With at most 1,024 read beats outstanding, a host that answers reads L
  cycles after their address returns at most 1,024 x 64 / (L + 64) bytes
  per cycle, so above about 3,000 cycles unique writes would fall below 21
  bytes per cycle. This is reasoned, not measured.
- A Dataset Management command over SGL holds one chunk buffer of its
  namespace from the head of its queue until its last range is used. Its
  move gives the buffer back and tries again when the namespace's buffer
  grant drops, so with the shared pool nearly empty it can lose to other
  namespaces' tasks many times (460 retries for 77 moves in the unit test
  `sgl_dsm`, where every floor is 0), and no bound on that wait is proved.
  The DMA unit returns such a buffer only in a cycle without a buffer
  reference from the sequencer, also with no proved bound.
- The list prefetch keeps four two-beat windows per namespace, which takes
  16 register files in the walker instead of 8 and about 3,100 more flops,
  and the namespace queues of host data moves add a descriptor RAM (three
  register files in the layout configuration), so `cbg_prp_dma` has 63 macros
  in the layout configuration's synthesis, against 47 with SGL alone.
- The LZ4 unit answers a constant-time request exactly 4,875 cycles after the
  chunk's last line arrived only while its response port is ready and no
  fixed-time write-back line waits more than 8 cycles for the buffer port.
  Text-like chunks take about one cycle per byte, half of them reach the
  4,096-cycle matching limit (the rest of such a chunk is stored as
  literals), and their ratio is about 6% below `LZ4_compress_default`'s. Each
  engine keeps three copies of the chunk, one per read port, about four
  times the RAM the plan estimated. Its testbench runs the full
  configuration only.
- A list that loops costs a host round trip for every pass until the walk
  reaches its bound (floor(T / 2) + 16 descriptors at task creation, 2,064
  per task at DMA time), so a bare two-segment loop in a large command took
  about 310,000 cycles to end with Invalid Number of SGL Descriptors in the
  top-level tests. Only its own namespace waits meanwhile.
- SGL support more than doubles `cbg_prp_dma` (about 38,000 more flops and 26
  more register files in the layout configuration). Three 4,096-bit arrays
  (the resolver's list windows and the read engine's partial lines) sit at
  the RAM wrapper's flop limit and stay in flops, the resolver's waiting store
  keeps a copy of each waiting task's record, and the walker keeps each
  namespace's list position in flops. Its descriptor step is the SGL path
  with the least margin in the synthesis estimate.
- After a DRAM error the block table, free ring and index are rebuilt by
  firmware. A failed allocate leaks its block, and a failed write-back can
  leave a count too low, so nothing may allocate before the rebuild.
- Overwrites report their result after the decrement of the old block and
  any free steps, one to four metadata round trips later than the L2P update,
  so that a DRAM error in those steps still fails the command.
- A constant-time domain keeps its holds only up to its share of the hold
  store (16 of 256 entries after reset). Beyond it the domain's oldest held
  results leave early and are counted (`ct_early`), so a domain that keeps
  more results waiting than its share loses part of its timing protection.
  The shares of all domains must add up to at most the store, which firmware
  must ensure. With oversubscribed shares one domain can weaken another's
  holds, although completions still never wait for store space. One list
  (domain and class) releases at most one result every three cycles, and
  the means are not readable by firmware.
- A CQ's vector may be changed only while the CQ is disabled; otherwise its
  waiting CQEs can be signalled on the old vector.
- A domain at its MSHR cap parks up to its cap in further misses, and its
  further reads and writes wait in four slots per cache port, so other
  domains' requests pass. Only with all four slots of a port taken is that
  port held. A request to a line that has a waiting request waits for it,
  even from another domain (block-table lines are shared). The slots add
  about 4,500 flops in the layout configuration. A ninth outstanding whole-cache
  write-back, or a line write-back with no free waiter, is held at its port.
  The cache replaces by a rotating pointer, not LRU, and a fill error drops
  the writes queued on that line and answers them with an error.
- An index read-location or delete of an overflow slot takes no bucket lock
  and can see an overflow entry that a failed mirror write later undoes.
- Only one Dataset Management range list is checked at a time, and task
  creation reads one range per host round trip. An error on a range re-read
  ends the command after some of its tasks were created. A namespace with a
  slot floor and cap of 0 needs a shared slot to be answered with Namespace
  Not Ready.
- The namespace dispatcher keeps at most two picks per namespace that the
  token buckets have not seen, so a bucket is overshot by at most two
  commands. The bound relies on the buckets' three-cycle lag, which no check
  spans across the two units. A namespace waiting only for that count keeps
  its turn, and no other namespace is dispatched meanwhile. A holder whose
  `cmd_ns_ready` drops for a cycle while another namespace is eligible gives
  up the rest of its quantum, so flickering back-pressure can lower its
  share.
- The back end's round robin wraps at the width of its fields, which is right
  only for 16 domains and a power-of-two namespace count, as in both shipped
  configurations.
- A CQE whose write response reaches `cbg_cq_post` in the cycle after an
  MSI-X request of its vector is taken counts as covered by that request.
  This matches the specification's two cycles at the pins only with the host
  mux's register on the B channel, which `cbg_top` always builds.
- Weighted round robin skips an SQ that has a burst in flight, from its grant
  until its last SQE has taken a command slot or been dropped, so the weights
  shape the shares only while more SQs are backlogged than the 16 fetch tags
  can serve.
- Chained PRP lists are walked one read per list page, and the host write
  engine streams one task at a time (63.0 bytes per cycle), starting the
  buffer reads of the next while the last lines of the current one are on
  their way. DMA requests are still resolved in arrival order, so a request
  can wait behind the PRP list reads of earlier requests (at most eight
  first-page reads and one chain walk).
- `cbg_index.sv` holds about 640 lines of logic, and `cbg_sgl_resolve.sv`,
  `cbg_prp_split.sv` and `cbg_prp_dma.sv` (mostly instances and wiring) about
  600 each, at the split limit.
- The back end must take a write command before it sees that write's data,
  because the block offers a write's first beat only after its command was
  taken.
- CI misses its two-core time target, listed after three attempts at
  shortening it. Pinned to two cores, the run of 3e47677 took 98.5 minutes
  against 60 (before SGL it took 70), 5,682 s of it in `make test`. This
  revision's attempt ran `ct_isolation` on 800 commands instead of 1,200
  (500 to 360 s in Verilator), built the two `sq_fetch` testbenches at -O0
  (911 to 284 s) and ran 16 ready-mode repeats in Verilator alone, but the
  SGL testbenches and top-level lines have been added since the 70-minute
  run, `perf_unique_writes_sgl_32k` alone runs 412 s in Verilator,
  the Verilator builds took about 28 minutes before the first test ran, and
  the simulator elaborates the top level again for every test line. The
  eight-core time of this revision is not measured.
- In layout the port clock has one latency for both corners, so hold repair
  pads output paths by the gap between the fast and slow trees: 21,087 of the
  56,877 cells of `chunk_buf` are hold buffers. Hold at the fast corner is
  met with 5 to 7 ps to spare in `meta_cache` and `sq_fetch` (13 and 14 ps in
  `qos` and `prp_dma` since they were laid out again).
- The layout moves the register files of `cq_post`, `prp_dma` and `sq_fetch`
  off the M3 and M5 tracks with a script written for the pin geometry of
  `fakeregfile_128x64`. A change of macro needs that geometry checked again.
- The layout's equivalence step refuses a netlist older than its sources by
  file times only, so a netlist of other sources with older times runs to
  the check's time limit with no answer, which fails.
