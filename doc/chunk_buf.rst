Chunk buffers
=============

cbg_chunk_buf holds Cfg.NumBufs buffers of 64 lines of 512 bits in four single-port RAM
banks. Line l of buffer b sits in bank ``l mod 4`` at address ``16b + l/4``, so a stream
of consecutive lines visits every bank in turn. Each bank grants one of its eight client
ports (three write, five read) per cycle in round robin, so a port that keeps requesting
is granted within seven cycles. A granted read returns its line exactly three cycles
later (CbReadLatency), with no back-pressure. Ready depends on valid, because a port is
ready only in the cycle its bank grants it.

Line i of a buffer holds chunk bytes 64i to 64i+63, and sector s is lines 8s to 8s+7.
Writes carry whole lines. A partial-chunk merge therefore writes only the lines of the
sectors it owns, and nothing else in the buffer changes.

Allocation
----------

Free buffer ids wait in a FIFO that is filled after reset with every id except the
last, which is reserved for admin data. The fill takes Cfg.NumBufs - 1 cycles, and
buf_ns_ok stays low until it is done. buf_ns_ok is asserted for a namespace while a
free buffer exists and the namespace is under its floor (ns_cfg.buf_floor) or the
shared pool (glb_cfg.shared_bufs) is not used up. A buffer starts with one reader. A
BufHold adds a reader and a BufRelease removes one, and at zero the buffer goes back
to the FIFO and to its namespace's accounting. Reader counts are four bits wide.

===============  ==============================================================
Output           Meaning
===============  ==============================================================
buf_ns_ok[ns]    registered, includes the allocation and release of this cycle
buf_alloc_ready  buf_ns_ok[buf_alloc_ns], combinational
buf_alloc_id     valid in the cycle buf_alloc_ready is asserted
buf_nonzero[b]   cleared at allocation, set the cycle after an accepted nonzero
                 write to buffer b
===============  ==============================================================

Reset
-----

No port is granted until the first cycle after rst_n rises, and buffer contents are
not reset. Assertions check the bounded wait of every port, the read latency, the free
count against the FIFO and the reader counts (no hold or release of a free buffer, no
overflow).

The unit is tested together with cbg_prp_dma in dv/unit/prp_dma.
Its chunk_buf test (described in PRP walking and host data movement) drives random reads and writes on the flash, hash and verify ports
of the admin buffer while host traffic runs on the other buffers, and checks the data,
the read latency and buf_nonzero against a model in the testbench.
