# Top-level failures

Each case gives the stimulus, what the specification and the reference model
expect, and what the block did. Cases are removed when their test passes.

## mshr_cap_isolation, Verilator

- Stimulus: namespace 1 (domain 0) reads 64 cached chunks at depth 4, once
  alone and once beside a unique-write flood of domain 1 whose MSHR cap is 1.
- Expected: the test's rule, borrowed from the read-isolation target because
  the specification gives no figure for the MSHR cap, is a growth of the
  reader's 99th percentile of at most 25%.
- Seen: 646 to 876 cycles (35.6%). The simulator run of the same test gives
  632 to 711 cycles (12.5%). The flood also competes with the reader at the
  flash back end and the host DMA port, which the cap does not separate.
