Block maps and reference counts (cbg_map_ref)
=============================================

This unit owns three DRAM regions: the L2P table of each namespace, the block
table with each block's reference count and index location, and the free-block
ring. Every operation is a read or a read-modify-write of one 64-byte line
through the metadata cache. The unit keeps the line locks itself, so the cache
never holds a line for it.

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Request
     - Outcome
   * - MapL2pLookup
     - MapOk with the entry of (ns, chunk).
   * - MapL2pUpdate
     - Writes the new entry and answers MapOk with the old one.
   * - MapPin
     - Count + 1 and MapOk. A count of 0 answers MapDying and a count of
       2^32 - 1 answers MapSaturated, both without a write.
   * - MapDecrement
     - Count - 1. MapReachedZero with the block's index location when the
       count reaches 0, else MapOk. A decrement of a count of 0 answers
       MapError and writes nothing. A saturated count decrements normally.
   * - MapSetLoc
     - Writes the index location and answers MapOk.
   * - MapAlloc
     - Takes the block at the ring head, writes its entry with count 1, the
       request's domain and location none, and answers MapOk with the block.
       An empty ring answers MapRingEmpty at once.
   * - MapPush
     - Writes the block at the ring tail, advances the tail and answers MapOk.

Entry positions come from the address bits, so an L2P or ring entry is
``addr[5:3]`` of its line and a block table entry ``addr[5:4]``.

Line locks
----------

Each request takes one of eight slots and waits for every older slot on the
same line where at least one of the two writes. L2P lookups of one line
therefore overlap, and operations on other lines run side by side. Operations
on one line take effect in the order in which they were accepted.

The lock is held from the line read to the issue of the line write, or to the
read answer when nothing is written. Releasing at the issue keeps counts exact
because the cache serves one line's requests in order. The protocol model
found a lost count update without the lock. The answer is sent after the
cache has answered the write.

Free ring
---------

The ring has ``glb_cfg.ring_entries`` entries of 8 bytes at ``ring_base``.
``ring_head`` is the next entry handed out and ``ring_tail`` the next entry a
push writes. The ring is empty when they are equal. Both are loaded by
``ring_load_valid`` and read back by firmware before a planned reset.

A prefetcher reads ring lines ahead of the head into a 16-entry FIFO, one line
at a time, whenever eight entries are free in it. A read takes the entries
from the prefetch pointer to the end of the line, to the tail, or to the end
of the ring, whichever comes first. The head moves only when an allocation
takes a block from the FIFO, so prefetched blocks still count as free in DRAM.

Pushes run one at a time. A push reads the tail's line, writes the block into
it and advances the tail when its line write is issued. A prefetch read that
is issued later is ordered behind that write in the cache, and a read issued
earlier stops at the old tail. The prefetched copy therefore never misses a
pushed block.

An allocation that finds the FIFO empty while the ring is not waits at the
request port for the prefetch read, which holds other requests for about one
cache latency. It never waits for blocks that are being freed. When the head
equals the tail, it answers MapRingEmpty.

Numbers for verification
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Operations in flight
     - 8
   * - Prefetch FIFO
     - 16 entries, refilled at 8 free
   * - Block table entry
     - count [31:0], domain [35:32], location kind [37:36], bucket [67:38],
       slot [73:68]
   * - Cache request ids
     - bit 7 prefetch, bits 6:4 slot, bit 3 write

Tests
-----

The unit testbench (``dv/unit/map_ref``) drives the unit against a line memory
that answers in order per line and out of order across lines, and checks every
answer against a count, L2P and ring model applied in acceptance order. An
allocation is sent only while no push is unanswered, so the model knows the
ring. ``random`` mixes all seven operations on 24 blocks in six lines and
pushes every block whose count reaches zero. ``line_lock`` sends four pins on
one line in consecutive cycles and fails if a line is read again before its
write. ``saturate`` covers pins at 2^32 - 2 and 2^32 - 1, a decrement from
2^32 - 1 and a pin of a dying block. ``ring`` wraps a 13-entry ring many
times, runs it empty and refills it by pushes. Each test ends by comparing the
block table, L2P lines, ring pointers and ring entries with the model.
