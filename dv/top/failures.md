# Top-level failures

Each case gives the stimulus, what the specification and the reference model
expect, and what the block did. Cases are removed when their test passes.

## token_buckets, seed 1

- Stimulus: namespace 1 reads 300 chunks at depth 4, first alone and then
  beside namespaces 3 (byte bucket, 2,048 bytes per 256 cycles) and 4
  (command bucket, one per 256 cycles), each flooding reads at depth 48.
- Expected: the reader's 99th-percentile latency grows at most 25%, the bound
  the test takes from the read-isolation target.
- Seen: 622 cycles alone and 796 beside (28.0%) in the simulator, 624 and 810
  (29.8%) in Verilator. The same test gave 37.2%, 24.9% and 36.9% on seeds 2,
  3 and 4 on the revision before the write-back change as well, so the bound
  does not hold in general. Every data and bucket check of the test passes.
