Metadata cache
==============

cbg_meta_cache is the write-back cache between card DRAM and its two clients,
cbg_index and cbg_map_ref. It holds Cfg.CacheBytes in 64-byte lines with
Cfg.CacheWays ways, so the full configuration has 512 sets and the layout
configuration 64. Tags sit in a 1R1W RAM with one word per set (valid, dirty
and tag for every way), and line data in a single-port RAM of
sets x ways words of 512 bits. Both RAMs have registered outputs.

Pipeline
--------

Every access goes through one pipeline, one op per cycle:

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
S0     pick an op, start the tag read (and the queued write data or fill data read)
S1     wait for the RAMs
S2     compare tags, look up MSHRs, choose a victim, write the new tag word
S3     data RAM read or write
S4     wait for the data RAM
S5     read data back, response pushed into the client's response queue
=====  ===========================================================================

S2 sees the tag words written in the two cycles before it through a small
forwarding register, because its own tag read was issued before those writes.
Since all state changes happen in S2, one op at a time, two accesses to the
same line are always handled in the order they entered S0. We call that order
the acceptance order: a request is accepted in the cycle it enters S0, and
``req_ready`` of a port is asserted only in a cycle where its request can
enter. Note that ``req_ready`` of one port depends on ``req_valid`` of the
other port and on the domain of its own request, through the MSHR cap. A back-to-back stream of hits runs at one per cycle from one port or
shared between both. With a request waiting on each port the two ports
alternate.

Internal ops have priority over new client requests in S0, in this order:
replays of queued requests, fills, victim retries, clean steps. They come only
from MSHRs and the clean scan, so clients still get most cycles under heavy
miss traffic.

Misses
------

A request that finds neither its line nor an MSHR for it allocates an MSHR
and a queue entry, and picks a victim among the ways of its domain's mask
(``dom_cfg.way_mask``, 0 meaning all ways) that no other MSHR holds. Empty
ways go first, then a rotating pointer picks one. The new tag is written at
once with dirty cleared, and a dirty victim is read out in the same data slot
into one of eight write-back slots. A read miss then fetches the line from
DRAM. A write miss needs no fetch, because every write covers the whole
line.

Later requests to a line with an MSHR are queued behind the primary in
acceptance order, reads and writes alike. When the fill data is in, a fill op
writes it into the data RAM and the queue is replayed through the pipeline,
where each queued request behaves like a hit. The MSHR is freed by the replay
of its last queued request.

If every way of the mask is held by an MSHR, or the victim is dirty and no
write-back slot is free, the MSHR waits without a way. It retries when
another MSHR of the same set retires or a write-back completes. Hits and
misses to other sets carry on meanwhile.

A client request enters only while there are enough free MSHRs and queue
entries for it and for the client requests already in S1 and S2, and while
its domain is under ``dom_cfg.mshr_cap`` (0 for no cap). Because of this the
compare stage never stalls. A domain at its cap holds back its own port until
one of its MSHRs retires, including hits of that domain.

===================  =========  =====================================================
Resource             Count      Note
===================  =========  =====================================================
MSHRs                32         Cfg.NumMshrs, AXI read ID = MSHR number
Queued requests      64         primaries and secondaries, with their write data
Write-back slots     8          AXI write ID = slot number
Response queue       16         per client
===================  =========  =====================================================

DRAM traffic
------------

Every DRAM access is one 64-byte line as a two-beat INCR burst (``len`` = 1),
low half first. Reads are issued by MSHR number and may complete in any order.
A fill is not issued while a write-back of the same line is still waiting for
its write response, and a write-back waits for an older write-back of the same
line, because DRAM does not order transfers with different IDs. W beats follow
their AW. All channel readies are honoured, and R and B are always accepted.

Errors
------

A fill with a non-zero ``resp`` on either beat invalidates the way. Every
request queued on that MSHR is answered with ``error`` = 1 and is otherwise
dropped, so a queued write is not performed. A write response with a non-zero
``resp`` is only reported. Both pulse ``events.dram_error`` for one cycle
(one pulse per failed beat or response, merged when they meet in one cycle).

Clean and reset
---------------

A ``clean_req`` pulse starts a scan of every set that writes back each dirty
line and clears its dirty bit, while traffic continues. ``clean_busy`` is
asserted from the next cycle until the scan is done and every write-back has
its response. A ``clean_req`` during a scan restarts it from set 0. Lines
written by requests answered before ``clean_req`` are in DRAM when
``clean_busy`` falls.

After reset the cache writes every tag word to zero, one set per cycle, with
``req_ready`` and ``idle`` low. Dirty lines are lost by a reset. ``idle`` is
asserted when no request, MSHR, write-back, response or clean is pending.

Verification
------------

The testbench (dv/unit/meta_cache) runs the layout configuration against a
flat memory model, in which a read returns the last write to its line in
acceptance order, and a DRAM model with out-of-order responses, interleaved
read bursts, back-pressure on all channels and a latency of 60 cycles by
default (``+latency``). Write data reaches the DRAM model only when its write
response is sent. Responses are checked by ID for data, error and order per
line within a port, and after a final clean the DRAM image must equal the flat
model.

===============  =============================================================
Test             What it adds
===============  =============================================================
random           1,024 lines over every set, 40% writes
conflict         24 lines on each of 2 sets (more lines than ways)
one_way          every domain limited to one way, colliding lines
overlap          random overlapping way masks
cap              random MSHR caps of 0 to 3, checked every cycle
clean_mid        clean requests during traffic
reset            reset in mid-traffic, requests from the first cycle after it,
                 sweep length checked
dram_error       failing fills on read-only lines, 5% failing write responses
hit_throughput   back-to-back hits from one port and from both
===============  =============================================================

The hit throughput test measured one hit per cycle from one port and from both
ports together (2,000 hits in 2,000 cycles).
