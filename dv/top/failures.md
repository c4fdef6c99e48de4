# Top-level failures

Each case gives the stimulus, what the specification and the reference model
expect, and what the block did. Cases are removed when their test passes.
No case is open.
