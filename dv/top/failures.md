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
  99th percentile grows as below. The test's p99 is the fourth slowest of 300
  reads, so it moves by several points from seed to seed.

| Seed | 1 | 2 | 3 | 4 | 5 | 6 |
|---|---|---|---|---|---|---|
| Simulator | 31.8% | 18.4% | 26.3% | 27.3% | 24.0% | 32.5% |
| Verilator | 34.2% | 34.4% | 23.2% | 14.9% | 23.7% | 19.9% |

The host write path now serves namespaces in round robin, task by task (DMA
unit document, Namespace queues), and its write engine streams tasks back to
back. With round robin alone, before the engine change, the figures were
26.2%, 26.1%, 26.6%, 23.1%, 24.6% and 33.4% (simulator) and 27.8%, 20.4%,
22.3%, 29.7%, 22.1% and 16.2% (Verilator). Before either change they were
28.0% to 36.9% (simulator) and 23.6% to 31.7% (Verilator).

### Cause

The growth is the reader's wait for the shared PRP write engine. We timed
every reader task from the cycle it joined its namespace's write queue to the
cycle the engine took it, with a probe in the testbench that is not kept in
the repository (simulator, seed 6, final design):

| Phase | p50 | p90 | p99 | max |
|---|---|---|---|---|
| Alone | 4 | 4 | 4 | 4 |
| Beside the floods | 43 | 136 | 247 | 389 |

The slowest reader tasks waited for one or two of the reader's own earlier
tasks and one or two tasks of each flood namespace, which is what round
robin gives: when both floods have tasks queued after a bucket refill, the
reader gets one task in three. Alone, the reader keeps the engine 55% busy
and streams its tasks back to back. The floods' buckets admit 24 bytes per
cycle between them, and with the arrival-order engine the engine was 87% to
88% busy beside them, so each of the reader's tasks that finds the floods
backlogged waits a round. Any scheduler that also bounds the floods' wait, as
the specification now requires, lets a refill bunch take two of every three
turns while it lasts.

Two properties of the throttled traffic, both allowed by the register map
(Registers, Namespace table and token buckets), make the floods' host writes
arrive in bunches. The dispatcher may pick a namespace twice before
`ns_eligible` shows the first dispatch, so a bucket that just turned positive
releases two commands, and the rate writes at the start of the window refill
both buckets to their bursts.

### Verdict

The specification bounds a task's wait behind other namespaces (Requests that
meet, Queues and resources) and the block meets that bound in the unit tests
(prp_dma `ns_writes`, `ns_zero`, `ns_reads`, `ns_mixed`). The test's
25% borrows the read-isolation target, which is stated for a flood of unique
writes and is met (perf_read_isolation, 3.6% in Verilator). With the floods'
bunches served fairly, the reader's p99 still grows past 25% on four seeds in
the simulator and two in Verilator.
