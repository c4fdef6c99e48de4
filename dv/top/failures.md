# Top-level failures

Each case gives the stimulus, what the specification and the reference model
expect, and what the block did. Cases are removed when their test passes.

## token_buckets, seed 1

- Stimulus: namespace 1 reads 300 chunks at depth 4, first alone and then
  beside namespaces 3 (byte bucket, 2,048 bytes per 256 cycles) and 4
  (command bucket, one per 256 cycles), each flooding reads of unwritten
  chunks at depth 48. The reader's window starts with a write of both rate
  registers, which sets the two levels to their bursts (8 KiB and two
  commands).
- Expected: the reader's 99th-percentile latency grows at most 25%, the bound
  the test takes from the read-isolation target.
- Seen: every data, bucket, level and slot check passes, and the reader's
  99th percentile grows as below.

| Seed | 1 | 2 | 3 | 4 | 5 | 6 |
|---|---|---|---|---|---|---|
| Simulator | 28.0% | 28.6% | 24.9% | 36.9% | 25.8% | 25.6% |
| Verilator | 29.8% | 23.6% | 28.6% | 31.7% | 23.7% | 30.2% |

### Cause

The growth comes from the host write path, which every namespace shares and
which the interface specification does not divide between namespaces. We
timed every reader command at the internal handshakes with a probe in the
testbench, which is not kept in the repository. The probe matched 299 or
300 of the 300 reads of each phase. The stages are these:

| Stage | From | To |
|---|---|---|
| fetch | host submission | `cmd_open` (doorbell, SQ arbitration, SQE fetch) |
| dispatch | `cmd_open` | `cmd` to cbg_prp_dma |
| create | `cmd` | `task_new` |
| hazard | `task_new` | L2P lookup request taken |
| lookup | L2P lookup request | its answer |
| backend | L2P answer | back-end answer (request, arbitration, flash read) |
| dma_wait | back-end answer | host write engine takes the task |
| host_write | write engine takes the task | DMA answer after the last write response |
| result | DMA answer | `task_done` |
| cqe | `task_done` | CQE in host memory |

Over seeds 1 to 6 in the simulator the stages measured as follows, in
cycles. Verilator gives the same picture, with dma_wait at 41 to 63 (p50) and
190 to 276 (p99) beside the floods, and cqe 18 to 24 cycles slower on the
mean.

| Stage | Alone p50 | Alone p99 | Beside p50 | Beside p99 | Mean growth |
|---|---|---|---|---|---|
| fetch | 102 to 112 | 201 to 221 | 97 to 104 | 221 to 240 | -8 to +1 |
| dispatch | 4 | 4 to 9 | 4 | 4 to 8 | 0 |
| create | 5 | 11 to 12 | 5 | 11 to 12 | 0 |
| hazard | 10 | 10 to 11 | 10 | 11 | 0 |
| lookup | 12 | 12 to 13 | 12 | 13 | 0 |
| backend | 74 | 148 to 189 | 74 | 144 to 160 | -5 to 0 |
| dma_wait | 6 | 17 | 36 to 62 | 203 to 324 | +51 to +62 |
| host_write | 139 to 145 | 191 to 192 | 139 to 151 | 191 to 192 | -4 to +4 |
| result | 4 | 4 | 4 | 4 | 0 |
| cqe | 99 to 108 | 169 to 191 | 113 to 124 | 203 to 253 | +15 to +27 |
| total | 471 to 483 | 621 to 641 | 524 to 542 | 762 to 877 | +58 to +77 |

Everything the specification arbitrates per namespace stays flat: the
reader's dispatch turn, its slots and tags, its hazard wait and its back-end
commands. The floods read unwritten chunks, so each of their commands is a
4 KiB DmaZeroHost that goes through the same sequencer DMA queue and the same
write engine as the reader's data, one task at a time in queue order. Their
buckets admit 24 bytes per cycle between them, and the write engine is busy
55% to 57% of the cycles with the reader alone and 87% to 88% beside the
floods. A reader task then waits for the task being written and for the ones
queued ahead of it, which at p99 adds 200 to 320 cycles, or three to five
tasks of about 66 cycles each. The CQE write is a single beat on the same W
channel, so it also waits for the data burst that holds the channel. In
perf_read_isolation, for comparison, the write flood leaves dma_wait at 6
cycles (p50) and 17 (p99) and the engine busy 57% of the cycles.

Two properties of the throttled traffic make its host writes arrive in
bunches, and both are allowed by the register map (Registers, Namespace table
and token buckets):

- The dispatcher may pick a namespace twice before `ns_eligible` shows the
  first dispatch, so a bucket that just turned positive releases two
  commands. In seed 1, 82 of namespace 4's 163 dispatches and 42 of namespace
  3's 83 came within 32 cycles of that namespace's previous one. Namespace 4
  therefore sends two commands every 512 cycles instead of one every 256.
- The rate writes at the start of the window refill both buckets to their
  bursts, and 6 (seed 1) and 7 (seed 4) flood commands were dispatched within
  the first 32 cycles. The reader's reads submitted 6 and 9 cycles after the
  writes take 829 to 1,105 cycles, and the reads of the first 9 cycles are two
  to four of the four slowest in every seed. The test's p99 is the fourth
  slowest of 300.

Leaving out the reads submitted in the first 1,024 cycles of the window, the
growth is 25.9%, 14.9%, 22.3%, 29.7%, 15.7% and 19.3% on seeds 1 to 6
(simulator).

We also ran variants in the simulator on seeds 1, 2 and 4. They start the
reader 8,000 cycles after the floods without writing the rates again, so no
refill to the bursts falls in its window.

| Variant | p99 growth |
|---|---|
| namespace 3 alone, bucket as in the test | 5.3% to 11.4% |
| namespace 4 alone, bucket as in the test | 7.6% to 14.4% |
| both namespaces, buckets as in the test | 17.8% to 24.2% |
| both namespaces without buckets, paced by the host at the same rates | 10.0% to 12.1% |

Finally we changed the dispatcher and the buckets in a copy of the RTL, so
that a second unseen pick is allowed only while both levels cover another
4 KiB command. This removes the paired dispatches of throttled namespaces and
leaves unthrottled ones as they were. In the simulator perf_read_isolation,
perf_fairness, perf_fairness_domains, wrr_urgent, random_mixed (seed 11) and
ct_isolation still pass, and the performance figures among them equal those of
the release. The test then grows 16.2%, 30.5%, 22.8%, 10.0%, 17.3% and 20.9%
on seeds 1 to 6 in the simulator (6.6% to 18.1% without the first 1,024
cycles) and 16.5%, 15.5%, 25.0%, 17.6%, 15.2% and 20.1% in Verilator. The
refill at the start of the window still puts the reader's first reads behind
four to six flood commands. The change is not part of the design.

### Verdict

This is not a fault of the block as specified. The interface specification
(Requests that meet, Queues and resources) arbitrates only the namespace
dispatcher, the SHA farm, the back end and the slot, tag and buffer floors per
namespace, and says nothing on the order or share of host writes between
namespaces. Those arbitrated stages do not grow. The requirements' 25% target
is stated for a flood of unique writes, whose data crosses the host read
channel and does not share the write engine with the reader, and it is met
(perf_read_isolation). For throttled reads the specification bounds only what
the buckets admit: the burst plus the rate for every refill, with at most two
commands of overshoot. For this test that is at most four commands per
namespace at a refill (32 KiB together, about 530 cycles of host writes) and
24 bytes per cycle on average. It gives no bound on another namespace's
latency.
