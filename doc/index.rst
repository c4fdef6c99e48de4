Fingerprint index (cbg_index)
=============================

The index maps a (domain, digest) pair to the flash block that holds that
content. It lives in card DRAM as 2^k buckets of four 64-byte entries, and
every digest has two candidate buckets. A 64-entry overflow store on chip
takes the digests whose two buckets are both full. The unit reaches DRAM only
through its client port of the metadata cache, one full line per request.

Operations
----------

Each request takes one of eight operation slots. The slot locks both
candidate buckets of its digest, reads the eight entry lines back to back,
and then passes through a single decide stage, one slot per cycle. The decide
stage also compares the digest against all 64 overflow entries, so the
overflow store changes only there and never needs a lock of its own. The
slot states, the cache request and answer paths and the response arbiter are
the common block ``cbg_op_slots``, shared with the block maps. Its ports open
one clock edge after reset.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Request
     - Outcome
   * - IdxLookup
     - IdxHit with the block and location of the matching entry (bucket
       entries first, bucket0 before bucket1, then the overflow store), else
       IdxMiss.
   * - IdxUpsert
     - Replaces the block of an existing entry in place. Otherwise the entry
       goes to the first free slot of the less loaded bucket (bucket0 on a
       tie), else to the lowest free overflow slot. IdxDone carries the
       location. With both buckets and the overflow store full the answer is
       IdxNotIndexed, and ``events.table_full`` is pulsed once.
   * - IdxReadLoc
     - IdxDone with domain, digest and block of the entry at the location,
       or IdxMiss when it is empty.
   * - IdxDelete
     - Clears the entry at the location only if it names the request's
       block (IdxDone), else IdxMiss. Deleting an entry that an upsert has
       since replaced therefore does nothing.

Every request answers IdxError instead when one of its line reads or its
line write fails, as described under DRAM errors.

The candidate buckets are ``digest[k-1:0]`` and ``digest[k+31:32]``. When
both are the same bucket, it is read twice and counted once for the load.

Locks and ordering
------------------

A slot waits for every older slot that holds one of its buckets, where at
least one of the two writes (IdxUpsert or IdxDelete). Lookups and location
reads share buckets freely. Operations on other buckets go ahead, so a
request waits at the port only when all eight slots are busy. Conflicting
operations therefore take effect in the order in which they were accepted.

The lock is released when the slot's line write is issued to the cache, or
at the decision when nothing is written. A write of an overflow line keeps
the lock until the cache has answered it, so that a failed write is undone
before the next operation on the same buckets is decided. This is safe because the cache
serves the requests to one line in acceptance order. The answer to a write
is sent only after the cache has answered the line write, so a caller that
releases a digest on the answer knows that the entry is in the cache.

IdxReadLoc and IdxDelete of an overflow slot read the on-chip copy and take
no bucket lock. They are ordered against operations that have already been
decided, which is what the freeing steps need, because they hold the digest.

Overflow store and its DRAM mirror
----------------------------------

Every overflow insert, replace or delete also writes the entry's line at
``index_base + 2^k * 256 + slot * 64``, in the bucket entry format. On every
rising edge of ``glb_cfg.enable``, including the first one after reset, the
unit waits until it is idle and reads these 64 lines back into the store.
``req_ready`` stays low until the last line has arrived. After a planned
reset the store therefore holds what it held before. Firmware must clear the
whole index region, buckets and overflow lines, before the first enable of a
new index.

DRAM errors
-----------

A cache answer with ``error`` set means that its data is not used. A slot
whose line read fails still collects its other lines, and then the decide
stage answers IdxError without writing a line, changing the overflow store or
raising table-full. The bucket lock is released at that decision. A failed
lookup is therefore never reported as a miss, which would let the caller
allocate a second copy of a stored chunk.

When the write of a decided line fails, the answer is IdxError. The cache has
dropped the write, so the bucket entry in DRAM keeps its old value. For an
overflow slot, the unit also puts back the entry that the decision replaced
(nothing for an insert, the old block for a replace, the deleted entry for a
delete), so the on-chip store matches the DRAM mirror again. The entry is put
back only while the slot still holds what the decision wrote. For example, a
failed delete whose slot has meanwhile been taken by another key's insert
stays done, and the insert's own mirror write, which the cache orders behind
the failed one, brings DRAM in line. Operations without a bucket lock
(IdxReadLoc and IdxDelete of an overflow slot) can see the new entry before a
failed write is undone.

A failed read during the overflow reload leaves that overflow slot empty.

Extent locations
----------------

This section is specified ahead of its RTL and is not built in this revision.
With compression the stored unit is an extent (block, slot), and an entry
carries its whole location beside the digest: block, slot, first sector,
compressed bit and exact length, at the bit positions given in the
specification's section on metadata with extents. The entry still fits one
line, and the bucket and overflow layouts do not change.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Request
     - Outcome with extents
   * - IdxLookup
     - IdxHit carries the whole location, so a duplicate's pin and commit
       need no block line read.
   * - IdxUpsert
     - Writes the whole location, both for a new entry and for one it
       replaces.
   * - IdxReadLoc
     - IdxDone carries domain, digest and the whole location.
   * - IdxDelete
     - Clears the entry only if it names the request's block and slot
       (IdxDone), else IdxMiss.

Deleting by (block, slot) matters once extents share a block. A pin that
finds an extent dying takes the miss path, and its new extent may land in the
same open block as the dying one. Its upsert replaces the digest's entry with
the new (block, slot). A delete that matched on the block alone would then
remove the new extent's entry when the old extent's free steps run, and the
new extent would stay stored but no longer be found by its duplicates.

Numbers for verification
------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Operations in flight
     - 8
   * - Line reads per lookup or upsert
     - 8, plus one write for an upsert
   * - Lookup latency with the cache at 60 cycles
     - 77 cycles measured at one lookup per 195 cycles, never waiting
   * - Overflow reload
     - 64 line reads after each rising edge of ``glb_cfg.enable``
   * - Cache request ids
     - bit 7 reload, bits 6:4 slot, bit 3 write, bits 2:0 line

Tests
-----

The unit testbench (``dv/unit/index``) runs the unit against a line memory
that answers in order per line and out of order across lines, and checks
every answer against a bucket and overflow model applied in acceptance
order. ``random`` mixes all four operations over 28 keys and 16 buckets.
``collide`` puts 90 keys on the same two buckets, which fills the overflow
store and reaches table full. ``reload`` resets the unit alone after filling
the overflow store and looks every key up again. ``throughput`` issues a
lookup every 195 cycles with the cache at 60 cycles and fails if one has to
wait.

``full`` uses two buckets and upserts 100 keys. It checks that all 8 bucket
entries and 64 overflow entries are taken and that the remaining upserts
answer IdxNotIndexed with one table-full pulse each. It then deletes one
overflow entry and one bucket entry, and after each delete a refused key must
be placed. The line memory can fail every access to a line, or only its
writes, and a failed read returns random data. ``dram_error`` fails one bucket
line and the writes of a whole bucket among random operations.
``overflow_error`` fails the mirror write of an overflow insert, of a replace
and of a delete, and checks that later lookups see the store as it was. Each
test ends by comparing the DRAM image with the model.
