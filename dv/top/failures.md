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

## wrr_urgent, seed 1

- Stimulus: 36 SQs in three weighted classes (weights 4, 2 and 1, burst 2)
  with 32 commands each, then an urgent SQ joins with its own backlog.
- Expected by the test: no weighted SQE burst is issued between the moment
  the urgent SQ is eligible again and its next burst. The test cannot see
  eligibility at the host, so it takes the cycle in which the urgent burst's
  last beat leaves the fetch unit's beat FIFO (replayed from the beats'
  arrival) plus the shortest turn seen after that cycle, and leaves out
  bursts issued while all 16 fetch tags are out at the host.
- Seen: the SQ fetch unit has not changed since the release, where the test
  passed, but a timing shift of a few cycles elsewhere made the earlier
  criterion (turn counted from the last beat at the host) count 2 to 4
  overtakes in both simulators. Probes of the unit's eligibility terms showed
  that at each of those weighted grants the urgent SQ was still busy with its
  previous burst, whose last beat waited in the beat FIFO behind beats of
  other bursts, so the order was legal. The present criterion removes those
  cases. It still counts 2 bursts in Verilator (seed 1), 2 with seed 2 and 1
  with seed 5 in the simulator. In every one, the urgent SQ's own tag went
  to a weighted SQ about 10 cycles after its last beat left the FIFO, the
  next tag to free went to another weighted SQ 2 to 4 cycles later, and the
  urgent SQ issued only on the tag after that, while 13 to 15 tags were out
  at the host. The unit may still hold a tag whose burst the host has
  finished, and an urgent grant can wait for a tag, which the unit document
  allows. The unit document does not say when a fetch tag is freed, so
  whether these are overtakes is not settled.

