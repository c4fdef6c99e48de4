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
   * - MapL2pSync
     - Sends McWriteBack for the L2P line of (ns, chunk) and answers MapOk
       once the cache has answered, or MapError if the cache reports a failed
       write-back.
   * - MapSyncAll
     - Sends McWriteBackAll and answers like MapL2pSync.

Entry positions come from the address bits, so an L2P or ring entry is
``addr[5:3]`` of its line and a block table entry ``addr[5:4]``. Any request
whose line access fails answers MapError, as described under DRAM errors.

Line locks
----------

Each request takes one of eight slots and waits for every older slot on the
same line where at least one of the two writes. L2P lookups of one line
therefore overlap, and operations on other lines run side by side. Operations
on one line take effect in the order in which they were accepted. The slot
states, the cache request and answer paths and the response arbiter are the
common block ``cbg_op_slots``, which the index uses as well. Its ports open
one clock edge after reset.

The lock is held from the line read to the issue of the line write, or to the
read answer when nothing is written. A push holds it until its line write is
answered, as described under Free ring. Releasing at the issue keeps counts exact
because the cache serves one line's requests in order. The protocol model
found a lost count update without the lock. The answer is sent after the
cache has answered the write.

The two sync operations take no lock and wait for no slot. The cache keeps
the order of the requests to one line, so a write-back issued after a line
write covers it. A caller that syncs an L2P line after the answer to its
MapL2pUpdate therefore gets the new entry into DRAM, even while another slot
holds the line's lock. A sync can never be held up by a lock, and no
operation ever waits for a sync.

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
it and advances the tail when the cache has answered its line write without
error. The next push waits for that answer, so it reads the line of the new
tail. A prefetch read only covers entries below the tail as it stood when the
read was issued, so the prefetched copy never misses a pushed block and
never holds an entry whose write failed.

An allocation that finds the FIFO empty while the ring is not waits at the
request port for the prefetch read, which holds other requests for about one
cache latency. It never waits for blocks that are being freed. When the head
equals the tail, it answers MapRingEmpty.

DRAM errors
-----------

A cache answer with ``error`` set means that the unit uses none of the data.
A failed read ends the operation at once. Nothing is written, the line lock
is released and the answer is MapError. A failed line write also answers
MapError. The cache has then dropped the write, so the count, L2P entry or
location in DRAM keeps its old value. Counts can only stay too high this way,
never drop too low.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Failed access
     - Outcome
   * - Read or write of an L2P or block table line
     - MapError. The entry keeps its old value.
   * - Block table line of MapAlloc
     - MapError. The block has already left the ring, so it leaks until
       firmware rebuilds the block table.
   * - Ring line read or write of MapPush
     - MapError. The tail does not move.
   * - Prefetch read of a ring line
     - The line is dropped. The unit reloads the ring with its own head and
       tail, which empties the FIFO and sends the prefetch back to the head,
       and issues no further prefetch. The next allocation answers MapError
       without taking a block and restarts the prefetch, so later
       allocations retry the read. The head has not moved, so no free block
       is lost.
   * - Write-back of MapL2pSync or MapSyncAll
     - MapError.

We answer an allocation with MapError rather than retry inside the unit,
because an allocation waiting at the request port holds every other request
behind it, and a line that keeps failing would hang the unit. The internal
reload waits for a cycle without a push commit, because a load in that cycle
would lose the tail's step. A ring load by firmware clears a pending prefetch
failure.

Extents, packing and close
--------------------------

This section is specified ahead of its RTL and is not built in this revision.
With compression the unit keeps one open block per domain on chip (block
number, fill pointer and slots used, 16 entries) and mirrors it in that
block's line, which grows to 64 bytes with four slots as given in the
specification's section on metadata with extents. A line now holds a single
block, so a line lock is a block lock. Every change to a line stays one
read-modify-write under its lock, including a close and the clearing of a
live bit, so two of them on one block always take effect one after the other.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Request
     - Outcome with extents
   * - MapAlloc
     - Carries the sector count (1 to 8). Eight sectors take the block at
       the ring head, which is written closed with slot 0. Fewer go into the
       domain's open block if it has a free slot and room after its fill
       pointer. Otherwise the open block is closed first and a new block is
       opened from the ring. MapOk carries block, slot and first sector. An
       empty ring answers MapRingEmpty, after the close.
   * - MapPin, MapDecrement, MapSetLoc
     - Act on the count or location of one (block, slot). MapReachedZero
       also tells whether the extent is compressed. MapDecrement never
       touches the live bit.
   * - MapClearLive
     - Clears the live bit of one slot. If the block is closed and no slot
       is live, pushes the block to the ring. Answers MapOk once both writes
       are answered.
   * - MapGiveBack
     - For a failed write: takes the slot's count from 1 to 0 and then acts
       as MapClearLive.
   * - MapPush
     - Unchanged. The free steps of a raw extent use it, with no write of
       the block's line.
   * - MapCloseAll
     - Closes the open block of every domain in turn, pushing each one that
       has no live slot, and answers once the last line write is answered.
       Firmware starts it through BLK_CLOSE.

The free steps of a packed extent are decrement, index read, delete under
the digest, and MapClearLive. The live bit must not be cleared by the
decrement. A close between the decrement and the delete would then find no
live slot and push a block that the index still names, and the extent protocol
model finds exactly that when the rule is switched off. A raw block is closed at
allocation and has one slot, so no close can meet its death, and its push
needs no line write.

An open block is never pushed, even when none of its slots is live, because
the unit would go on packing into it. Its dead slots and their sectors stay
unused until the block is closed and freed. The close adds the sectors after
the fill pointer to the sectors_empty statistic.

A close inside MapAlloc comes before the ring is read, so a block that the
close pushes can serve the same allocation. If the ring was empty, the
allocation then waits for the prefetch read of that block, like any
allocation that finds the FIFO empty while the ring is not.

Freeing a packed extent costs one more line write than a raw one (the live
bit), and a close costs one, so an overwriting compressed chunk takes about
13.5 line accesses against 12 for a raw one.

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
     - bit 7 prefetch, bits 6:4 slot, bit 3 write (0 for a write-back)

Tests
-----

The unit testbench (``dv/unit/map_ref``) drives the unit against a line memory
that answers in order per line and out of order across lines, and checks every
answer against a count, L2P and ring model applied in acceptance order. An
allocation is sent only while no push is unanswered, so the model knows the
ring. ``random`` mixes the seven read-modify-write operations on 24 blocks
in six lines and pushes every block whose count reaches zero. ``line_lock`` sends
four pins on one line in consecutive cycles and fails if a line is read again
before its write. ``saturate`` starts a block at 2^32 - 2, so one pin succeeds
and the next answers MapSaturated. It then overwrites an L2P entry that maps
the saturated block, decrements the block, pins it back to 2^32 - 1 and
decrements it again, and checks the final counts and answer counts against
values worked out by hand. ``ring`` wraps a 13-entry ring many times, runs it
empty and refills it by pushes.

The line memory can fail every access to a line, or only its writes and
write-backs. A failed read returns random data. ``dram_error`` fails two block
table lines and two L2P lines among random operations that include syncs, and
then fails every McWriteBackAll. ``ring_error`` fails the ring line at the
head before the ring is loaded, checks that allocations answer MapError until
the line reads again and the retry succeeds, and then fails one push.
``sync`` sends MapL2pSync right behind MapL2pUpdate of the same line, among
other updates and MapSyncAll, and checks that every sync was answered after
a write-back of its line. The model applies each failure when the request is
accepted, so failures are switched on only while nothing is in flight. Each
test ends by comparing the block table, L2P lines, ring pointers and ring
entries with the model.
