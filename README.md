# Coburg-NVMe

Coburg-NVMe is the NVMe I/O command and data path of a deduplicating storage
card, written in SystemVerilog. It serves up to 128 I/O queue pairs and the
admin queue, 32 namespaces in 16 dedup domains and 1,024 commands in flight.
Every 4 KiB chunk of written data is fingerprinted with salted SHA-256 and
looked up in a fingerprint index in card DRAM, which decides whether the chunk
is written to a new flash block or references a block already stored.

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
  data and rehashed.
- Per namespace: dedup on or off, dedup domain (16 domains), trust-hash or
  verify-by-compare on a hit.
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
- A 256 KiB, 8-way write-back metadata cache with 32 MSHRs and way masks per
  domain.
- Flash back-end commands with credits and weights per domain, verify reads
  with byte compare, and two retries of media errors.
- Phase-tagged completions, CQ-full back-pressure per CQ, coalescing by count
  and time per CQ, and MSI-X requests after each CQE's write response.
- Token buckets per namespace, statistics counters and events for firmware.

## Build and test

The checks that CI runs:

```
make lint test elab coverage formal
```

`make lint` runs Verilator (`-Wall`) and slang on the full and the layout
configuration. `make test` builds every unit testbench and the top-level
testbench and runs every test on fixed seeds in Verilator and in the
simulator, from a random initial state in Verilator. `make elab` reads the
whole design into synthesis and refuses latches, combinational loops,
undriven and multiply driven nets. `make coverage` measures line and branch
coverage of the RTL against 90% (see `dv/coverage/README.rst`), and
`make formal` runs the proofs in `formal/`. Outside CI, `make mutants` runs
the planted faults of `dv/mutants/mutants.tsv` against their tests,
`make model` runs the protocol models in `model/`, and `make synth` runs
synthesis (see `syn/README.rst`). The commands of the team's synthesis,
layout, simulation and equivalence tools are kept in `tools/`, whose README
gives their versions and which tool runs each step.

## Documents

- `doc/interface.rst`: ports, registers, command behaviour and the outcome
  wherever requests meet. This is the specification the tests are written
  from.
- `doc/architecture.rst`: units, the chunk task, ordering rules, budgets.
- `doc/design_review.rst`: the review table of the architecture.
- `sw/cbg_regs.h`: the register header for firmware.

## Measured results

Figures measured on this repository's own tests and flows, each with the make
target that produced it. Requirements' targets are shown as given there.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Unique 4 KiB writes, 8 queues at depth 32, DRAM at 60 cycles, back end at full rate | at least 21 bytes per cycle | 23.26 (Verilator), 23.30 (simulator) bytes per cycle | `make test`, top `perf_unique_writes` |
| Four saturating namespaces weighted 8:4:2:1, share over 100,000 cycles | each within 5% of its share | worst 1.0% off in one domain, 0.5% in four domains | `make test`, top `perf_fairness`, `perf_fairness_domains` |
| 99th-percentile 4 KiB read latency at depth 4 while another domain floods unique writes at depth 128 | grows at most 25% | 641 to 664 cycles, +3.6% (Verilator); +5.3% (simulator) | `make test`, top `perf_read_isolation` |
| Constant-time mode, duplicate against unique mean latency | under 2% apart | not measured, the mode is not built | |
| SHA farm, 24 engines busy | | 4,225 cycles per chunk per engine, 23.27 bytes per cycle | `make test`, `sha_farm` `back_to_back` |
| Host read stream into chunk buffers | | 63.1 bytes per cycle | `make test`, `prp_dma` `throughput` |
| Metadata cache hits | | one per cycle | `make test`, `meta_cache` `hit_throughput` |
| Line and branch coverage of the RTL | 90% | 99.5% of lines, 98.6% of branches | `make coverage` |
| Full configuration, synthesis at the ASAP7 slow corner, 3.0 ns | 333 MHz | 1.33 million cells, 296,000 flops, 401 macros, 705,800 square micrometres; the layout estimate meets 3.0 ns by 53 ps | `make synth` |
| Protocol models | | no violation in 7 runs, each under five minutes | `make model` |
| Formal proofs | | digest table and SQ arbiter proved, free ring to depth 12 | `make formal` |
| Mutants | 30 drawn, survivors need a test or an equivalence proof | 23 killed, 7 survived | `make mutants` |

No layout has been run yet (`make pnr` does not exist), so there is no routed
timing, and the synthesis figures are estimates.

## Known issues

Each line gives the issue and its reason or state.

Features not built and failing tests:
- Constant-time completion is specified (three classes per domain, held by the
  difference from the slowest mean) but not built, so its 2% target has no
  test yet.
- FUA writes and Flush complete before their L2P lines are written back to
  DRAM. The top-level tests `write_fua` and `flush_durable` fail and are on the
  known-failures list.
- `make pnr` does not exist yet: no layout, routed timing, equivalence check
  of a netlist or gate-level simulation has been run.
- `make mutants` fails: 7 of the 30 mutants survive their named tests (M01,
  M06, M11, M12, M18, M20, M21). Each needs a new test or an equivalence
  proof, so mutants are not yet in the CI command.

Tests and checks still missing:
- Top-level tests of a throttled namespace beside a reader, an admin command
  under a full slot pool, an Asynchronous Event Request held during controller
  disable, adjacent 512-byte writes to one chunk in flight together, reads of
  one hot chunk checked for overlap, SQE fetch and CQE write errors, DRAM
  error responses, a full index and a saturated reference count. Most of these
  are covered only by unit tests.
- Formal: the free-ring proof is bounded at depth 12, short of a full wrap of
  the ring, and the digest-table proof runs at 3 tags. The chunk-buffer bank
  wait and the host mux's write order are not proved. The RTL's own `|->`
  assertions run only in simulation.
- The protocol models check the full mix of task kinds at two tasks only, and
  at three tasks verify mode never meets reads or partial writes. The hazard
  run takes 204 s of its 300 s limit on a two-core machine.
- The 48-bit carry of the statistics counters is not exercised.
- The testbenches are not linted with slang (the RTL is).

Design limits:
- A write that fails with Capacity Exceeded leaves its hazard chain in its
  turn rather than at once, as the protocol model assumed. Younger tasks see
  the same data, later. This variant was not model-checked.
- Dataset Management reads its range list one beat at a time and holds up task
  creation for other namespaces meanwhile. Range lengths are not checked
  against the namespace size.
- Chained PRP lists are walked one read per list page, and the host write
  engine streams one task at a time (60.2 bytes per cycle).
- The dispatcher samples token and queue-room bits when it picks a namespace,
  so up to four more commands may follow. `cbg_prp_dma` keeps room for them,
  and a token bucket may go briefly negative.
- A namespace with a slot floor and cap of 0 can never take a slot, and an SQ
  whose next SQE names it stays parked.
- The metadata cache replaces by a rotating pointer, not LRU. A domain at its
  MSHR cap stalls its own port, hits included. A fill error drops the writes
  queued on that line and answers them with an error.
- DRAM error results (`MapError`, index errors) raise the fatal event but the
  sequencer continues the task on its normal path.
- Synthesis reports 28 reads that can pass the end of 129-entry queue arrays
  (`make elab` warnings). The index is always in range in operation.
- `cbg_inflight.sv` holds about 900 lines of logic, past the 600-line split.
- Several units meet 3.0 ns by thin margins in the synthesis estimate (qos 11
  ps, sha_farm 2 ps), and the plain netlist timing with ideal clocks is
  negative until layout buffers the wide nets.
- A CI run of `make lint test elab coverage formal` took 24 minutes on this
  machine with 8 cores, inside the 30-minute aim but over the 10-minute one.
