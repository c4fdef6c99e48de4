# Coburg-NVMe

Coburg-NVMe is the NVMe I/O command and data path of a deduplicating storage
card, written in SystemVerilog. It serves up to 128 I/O queue pairs and the
admin queue, 32 namespaces in 16 dedup domains and 1,024 commands in flight.
Every 4 KiB chunk of written data is fingerprinted with salted SHA-256 and
looked up in a fingerprint index in card DRAM, which decides whether the chunk
is written to a new flash block or references a block already stored.

Release 1.0 is revision 8ab33d0 (tag `v1.0`). Later revisions add SGL
addressing for Read and Write commands, built in both shipped configurations.
The results below say which revision each was measured on.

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
- SGL addressing for Read and Write: Data Blocks at dword alignment and
  granularity, Segments and Last Segments, Bit Buckets in reads and lists
  that describe more than the transfer. Each list is walked at task creation
  and again per task when its data moves, with descriptor bounds, so a list
  that loops ends with an error. Slow lists of one namespace hold no other
  namespace, and a command's CQE follows every list read made for it.
  Dataset Management over SGL is not built yet.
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
- AXI masters that never make a VALID wait for its READY: on the DRAM and
  host ports a write's data may be taken before its address, so the slaves may
  hold AWREADY until they see write data.

## Build and test

The checks that CI runs:

```
make lint test elab coverage formal mutants
```

`.ci/run` installs the packages they need and runs these targets one by one.
Every target runs even when an earlier one fails, and the run ends with a
table of the seconds each target took.

`make lint` runs Verilator (`-Wall`) and slang on the full and the layout
configuration, and checks that the gate-level test's copy of the top's ports
matches `cbg_top`. `make test` builds every unit testbench and the top-level
testbench and runs every test on fixed seeds in Verilator and in the
simulator. The top-level tests start the design from a random initial state
in both. The Verilator testbenches are built with line and branch counters,
so each Verilator run also writes the coverage data of its test and
`make coverage` compiles and runs nothing again. The testbenches listed in
`VERILATOR_O1_TESTBENCHES`, the top level among them, are compiled at -O1,
which more than halves the top level's compile time against Verilator's
default -Os, and the others at -Os. The tests compared at both levels wrote the same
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
- `sw/cbg_regs.h`: the register header for firmware.

## Measured results

Figures measured on this repository's own tests and flows, each with the make
target that produced it. Requirements' targets are shown as given there.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Unique 4 KiB writes, 8 queues at depth 32, DRAM at 60 cycles, back end at full rate | at least 21 bytes per cycle | 23.27 bytes per cycle (both simulators) | `make test`, top `perf_unique_writes` |
| Unique 4 KiB writes through SGL, all eight queues on one namespace, otherwise as above | at least 21 bytes per cycle | 23.27 and 23.32 (simulator), 23.28 and 23.26 (Verilator), with SGL1 a Data Block and a Last Segment of two Data Blocks | `make test`, top `perf_unique_writes_sgl` |
| 99th-percentile 4 KiB read latency at depth 4 through SGL, against PRP | | 663 against 634 cycles (simulator), 649 against 638 (Verilator) | `make test`, top `perf_unique_writes_sgl` |
| 99th-percentile 4 KiB read latency at depth 4 while another namespace reads and writes through lists of one 64-byte Data Block per segment | grows at most 25% | 677 to 715 cycles, +5.6% (simulator); 638 to 721 cycles, +13.0% (Verilator) | `make test`, top `sgl_isolation` |
| SGL writes into chunk buffers, 48 writes of 32 KiB | | 63.1 bytes per cycle with SGL1 a Data Block, 61.6 (simulator) and 61.8 (Verilator) with a Last Segment of two Data Blocks | `make test`, `prp_dma_sgl` `sgl_throughput` |
| Four saturating namespaces weighted 8:4:2:1, share over 100,000 cycles | each within 5% of its share | worst 0.5% off in one domain (simulator; 0.4% in Verilator), 1.3% in four domains (both) | `make test`, top `perf_fairness`, `perf_fairness_domains` |
| 99th-percentile 4 KiB read latency at depth 4 while another domain floods unique writes at depth 128 | grows at most 25% | 599 to 692 cycles, +15.5% (simulator); 648 to 671 cycles, +3.5% (Verilator) | `make test`, top `perf_read_isolation` |
| Constant-time mode, duplicate against unique mean latency | under 2% apart | 5,698 and 5,692 cycles, 0.12% apart (simulator); 5,672 and 5,714, 0.73% (Verilator) | `make test`, top `perf_constant_time` |
| Constant-time mode in verify mode, where duplicates are the slower class and unique chunks are held | under 2% apart | 7,289 and 7,308 cycles, 0.26% apart (simulator); 7,279 and 7,310 cycles, 0.43% apart (Verilator) | `make test`, top `perf_constant_time_verify` |
| Constant-time mode, commands of 2 to 8 chunks | under 2% apart | 5,494 and 5,482 cycles, 0.21% apart (simulator); 5,571 and 5,510 cycles, 1.09% apart (Verilator) | `make test`, top `perf_constant_time_multi` |
| Constant-time mode, a guessed write of content another tenant holds against one it does not | under 2% apart | 5,230 and 5,247 cycles, 0.33% apart (simulator); 1.59% (Verilator) | `make test`, top `ct_waited_guess` |
| Another domain's completion latency while a constant-time domain with far-apart means floods unique writes | mean and 99th percentile at most 5% above the run with the mode off | mean 4,063 against 4,083 cycles, 99th percentile 8,383 against 8,402 (simulator); 4,080 against 4,131 and 8,416 against 8,433 (Verilator); 3,392 (simulator) and 3,416 (Verilator) early releases counted | `make test`, top `ct_isolation` |
| SHA farm, 24 engines busy | | 4,225 cycles per chunk per engine, 23.27 bytes per cycle | `make test`, `sha_farm` `back_to_back` |
| Host read stream into chunk buffers | | 63.1 bytes per cycle | `make test`, `prp_dma` `throughput` |
| Metadata cache hits | | one per cycle | `make test`, `meta_cache` `hit_throughput` |
| Line and branch coverage of the RTL | 90% | with SGL: 99.7% of lines (6,122 of 6,139), 99.2% of branches (2,284 of 2,302), all 8 test-plan cover points hit, from the 488 passing Verilator runs of the `.ci/run` of 2dae88f (the target failed there only because two runs failed, see the CI row) | `make coverage` |
| Full configuration, synthesis at the ASAP7 slow corner, 3.0 ns | 333 MHz | release: 1.44 million cells, 321,211 flops, 405 macros, 726,929 square micrometres, layout estimate met by 49 ps; with SGL (3ac5a10): 1.61 million cells, 361,265 flops, 438 macros, 760,829 square micrometres, met by 45 ps | `make synth-full` |
| Layout, per unit at the layout configuration, both corners, 3.0 ns | every net routed, no DRC, no negative slack, routed netlist equal to the RTL | one `make pnr` call passes over all eleven units: each routes every net with no DRC violation, meets setup (worst +188 ps, `index`) and hold (worst +3 ps at BC, `qos`) at both corners, and is proved equal to its RTL; with SGL (3ac5a10) `sq_fetch` and `prp_dma`, the two units it changes, were laid out again and pass every check (least setup slack +178 ps in `prp_dma`, least hold slack +7 ps at BC in `sq_fetch`), the other nine were not rerun; see `syn/README.rst` | `make pnr` |
| Gate-level test of the layout top's synthesized netlist from x | passes | `first_cycle_access` passes on 992,018 cells (release) and on 1,150,654 cells with SGL (3ac5a10), every control output known after reset | `make pnr` |
| Protocol models | | the four runs of the message model pass with failed writes waiting for their turn in the chain, the largest in 276 s of its 300 s limit on a loaded machine; the models were not run again for this release, whose changes lie outside the protocol | `make model` |
| Formal proofs | | 8 of 8 pass in 61 s on two cores: digest table, SQ arbiter, chunk-buffer bank wait and host mux write order (wired and registered, with the bound on W waiting for AW) by full proofs; free ring past a wrap, and the wait bounds of the SHA, namespace and back-end dispatchers, by k-induction at small sizes (see `formal/README.rst`) | `make formal` |
| Mutants | 30 one-line faults, each killed, or proved equivalent and waived (at most two), and a share for later RTL | 36 rows (30 of the release, 6 drawn over the SGL blocks): 34 killed, 2 waived with equivalence proofs (M11, M38), in 48 s on eight cores in the `.ci/run` of 2dae88f; the proof of M38 was run again on the changed resolver and passes | `make mutants` |
| CI run (`.ci/run`) | 30 minutes on eight cores, 60 minutes on two | 70 minutes pinned to two cores with taskset on a clean clone, the other six cores busy with other work (lint 19 s, test 3,981 s, elab 3 s, coverage 7 s, formal 63 s, mutants 124 s, all passed); the CI run that landed the release revision took 1,505 s; with SGL, a `.ci/run` of 2dae88f on a clean clone on eight cores, with a layout call and other work beside it (load up to 37), took 40 minutes (lint 24 s, test 2,280 s, elab 3 s, coverage 9 s, formal 26 s, mutants 48 s) and failed `make test` and `make coverage` on two lines, `sgl_psdt_opcodes` (a test that did not yet expect this revision's answer to Dataset Management over SGL, fixed in c65a7f3) and `ct_isolation` in Verilator (past the old 900-second limit, now 1,800 s); on the final revision both passed again, `ct_isolation` in 411 s on the quiet machine | `.ci/run` |

The performance figures of the release come from the CI run of revision
8ab33d0, and the SGL figures from a `.ci/run` of revision 2dae88f on a clean
clone, in both simulators with the seeds of `dv/top/tests.txt`. `make test`
fails if a target is missed in either. Synthesis and layout of the release
ran on revision 3ba62a2, whose RTL, constraints and layout scripts are those
of the release, and those with SGL on revision 3ac5a10, whose RTL is that of
this revision.

## Known issues

Each line gives the issue and its reason or state.

Features not built, failing tests and open checks:
- Dataset Management over SGL is not built. A deallocate (or a Dataset
  Management without it) with PSDT 01b or 10b passes fetch and completes with
  Invalid Field in Command and no effect, as the specification says for this
  revision. The top-level test `sgl_dsm_split_ranges`, which expects the
  planned behaviour, is on the known-failures list.
- The planned prefetch of the first list beat of every queued SGL command is
  not built. A namespace walks one multi-chunk SGL command at a time, when it
  heads its queue, so a namespace fed only multi-chunk SGL commands splits
  about one command per list round trip. Commands of one chunk need no walk,
  which is why the unique-write target holds for 4 KiB SGL writes.
- The top-level test `token_buckets` fails its own bound and is on the
  known-failures list. A reader's 99th-percentile latency beside two
  token-throttled read floods grows 24.9% to 36.9% (simulator) and 23.6% to
  31.7% (Verilator) over seeds 1 to 6, against the 25% that the test borrows
  from the read-isolation target. The growth is queueing at the host write
  engine, which every namespace shares: the floods read unwritten chunks, so
  their zeros and the reader's data are written one task at a time in queue
  order, and a bucket refill releases flood commands in bunches. The
  specification does not divide the host write path between namespaces, and
  the requirements' read-isolation target itself is met
  (`perf_read_isolation`). The measurements are in `dv/top/failures.md`.
- The gate-level test runs on the layout top only, because the full
  netlist (1.44 million cells) is too slow to simulate.
- Two mutants are waived as equivalent (M11 and M38). Their eqy proofs take
  up to 35 minutes each, so CI does not rerun them; they were run on the
  current text of both modules (M38 again after the resolver gained its SGL
  output).
- The proofs run at small sizes: a 5-entry free ring with 2-bit values, the
  SHA dispatcher with 4 namespaces in 3 domains, the namespace dispatcher
  with 2 namespaces of unit cost, and the back end with 4 namespaces in 2
  domains. The invariants of the induction proofs name RTL registers, so a
  rename breaks them. The RTL's own `|->` assertions run only in simulation.
- The protocol models check the full mix of task kinds at two tasks only,
  and at three tasks verify mode never meets reads or partial writes. They
  leave out DRAM error responses. The store runs take up to 276 s of their
  300 s limit on a loaded eight-core machine.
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
- The top-level test `ct_isolation` runs 450 to 520 seconds in Verilator on
  a quiet machine. With SGL built, in a CI run on an eight-core machine whose
  load stood at 35, it ran past the old 900-second limit of a test, which is
  now 1,800 seconds.
- The top-level assertion that write data follows an address offered at a
  master port within 256 cycles uses an estimated bound, sized for data
  writes that first read the chunk buffer, not a measured one.
- The DRAM and host models' mode that takes an address only with write data
  accepts a beat of an earlier burst as that data, which is legal but looser
  than a slave that waits for the address's own first beat.

Design limits:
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
- Firmware learns from its own build whether SGL support is built, since no
  register shows it, and reports the SGLS value of the register header only
  then.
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
- Weighted round robin skips an SQ that has a fetch in flight, so the weights
  shape the shares only while more SQs are backlogged than the 16 fetch tags
  can serve.
- Chained PRP lists are walked one read per list page, and the host write
  engine streams one task at a time (60.2 bytes per cycle).
- `cbg_index.sv` holds about 640 lines of logic, and `cbg_sgl_resolve.sv` and
  `cbg_sgl_walk.sv` about 600 each, at the split limit.
- The back end must take a write command before it sees that write's data,
  because the block offers a write's first beat only after its command was
  taken.
- CI misses its two-core time target: pinned to two cores the run took 70
  minutes against 60, nearly all of it in `make test`, after two attempts at
  shortening it (faster compiles of eleven testbenches, a compiler cache, one
  lint and elaboration per core). Every test runs in both simulators, the
  top-level runs take about 3,500 CPU seconds, the fifteen Verilator builds
  took 1,924 s of wall time in that run (two at a time, `sq_fetch` alone
  538 s), the simulator elaborates the top level again for every test line,
  and `ct_isolation` alone runs 531 s in Verilator. That was before SGL
  support. SGL adds six testbenches and eleven top-level lines, and the
  two-core time with it has not been measured. The eight-core run with SGL
  took 40 minutes against 30 on a machine shared with a layout call.
- In layout the port clock has one latency for both corners, so hold repair
  pads output paths by the gap between the fast and slow trees: 21,087 of the
  56,877 cells of `chunk_buf` are hold buffers. Hold at the fast corner is
  met with 3 to 7 ps to spare in `qos`, `meta_cache`, `prp_dma` and
  `sq_fetch`.
- The layout moves the register files of `cq_post`, `prp_dma` and `sq_fetch`
  off the M3 and M5 tracks with a script written for the pin geometry of
  `fakeregfile_128x64`. A change of macro needs that geometry checked again.
- The layout's equivalence step refuses a netlist older than its sources by
  file times only, so a netlist of other sources with older times runs to
  the check's time limit with no answer, which fails.
