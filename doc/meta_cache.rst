Metadata cache
==============

cbg_meta_cache is the write-back cache between card DRAM and its two clients,
cbg_index and cbg_map_ref. It holds Cfg.CacheBytes in 64-byte lines with
Cfg.CacheWays ways, so the full configuration has 512 sets and the layout
configuration 64. Tags sit in a 1R1W RAM with one word per set (valid, dirty
and tag for every way), and line data in a single-port RAM of
sets x ways words of 512 bits. Both RAMs have registered outputs.

The unit is split into six modules and a package of shared types:

==========================  ==================================================
Module                      Contents
==========================  ==================================================
``cbg_meta_cache``          pipeline registers, tag and data RAMs, tag sweep
                            after reset
``cbg_meta_cache_issue``    priority of internal ops, client admission and
                            port arbitration
``cbg_meta_cache_compare``  compare stage: hit, MSHR match, victim choice and
                            every state change of an op
``cbg_meta_cache_mshr``     MSHRs, queued requests, fill buffers, DRAM reads,
                            parking and promotion of capped misses
``cbg_meta_cache_rsp``      response queues and credits, write-back waiters,
                            sweeps for McWriteBackAll and clean
``cbg_meta_cache_wb``       write-back slots and the DRAM write channels
==========================  ==================================================

Requests
--------

A request names one line and carries ``op``:

==================  ==========================================================
``op``              Effect and answer
==================  ==========================================================
McRead              Answered with the line.
McWrite             Replaces the whole line, answered once performed.
McWriteBack         Writes the line back if it is dirty and marks it clean.
                    Answered after the DRAM write responses of that line.
McWriteBackAll      Writes back every line dirty when the request is taken.
                    Answered after all those write responses. The address is
                    ignored.
==================  ==========================================================

The answer carries the request's ``id`` and ``op``. For the two write-back
requests ``error`` is set if any write response the answer waited for was
SLVERR or DECERR, and ``rdata`` is zero.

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
the acceptance order: a request is accepted in the cycle it enters S0, or is
taken into a waiting slot (see MSHR cap below), and ``req_ready`` of a port
is asserted only in such a cycle. Note that ``req_ready`` of one port
depends on ``req_valid`` and the address of the other port's request and on
the op, domain and address of its own request. A back-to-back stream of hits
runs at one per cycle from one port or shared between both. With a request
waiting on each port the two ports alternate.

Internal ops have priority over new client requests in S0, in this order:
replays of queued requests, fills, victim retries, clean steps. They come only
from MSHRs and sweeps, so clients still get most cycles under heavy miss
traffic.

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
acceptance order, whatever their op. When the fill data is in, a fill op
writes it into the data RAM and the queue is replayed through the pipeline,
where each queued request behaves like a hit. The MSHR is freed by the replay
of its last queued request.

If every way of the mask is held by an MSHR, or the victim is dirty and no
write-back slot is free, the MSHR waits without a way. It retries when
another MSHR of the same set retires or a write-back completes. Hits and
misses to other sets carry on meanwhile.

A client request enters only while there are enough free MSHRs and queue
entries for it and for the client requests already in S1 and S2. Because of
this the compare stage never stalls.

MSHR cap
--------

``dom_cfg.mshr_cap`` (0 for no cap) limits the misses of a domain that hold a
way or a DRAM read. A new miss of a domain at its cap, or of a domain that
already has parked misses, takes a parked MSHR: it keeps its line, so later
requests to that line queue behind it as usual, but it takes no way and
starts no fetch. When one of the domain's misses retires, a parked MSHR of
the domain is promoted and continues like any other miss. Hits and the
requests of other domains pass a parked miss, on the same port as well.

Parked MSHRs come from the same pool of 32, so a domain may park at most as
many misses as its cap. Firmware keeps the domains fully apart by keeping the
sum of twice the caps within the 32 MSHRs. For example, with a cap of 2 a
domain can have 2 lines in flight from DRAM and 2 more parked.

A read or write of a domain that holds twice its cap (active and parked,
counting its requests in S1 and S2 as misses) cannot enter, because it might
miss. Such a request is taken off its port into one of four waiting slots of
that port, and the requests behind it go on. A waiting request enters the
pipeline as soon as its domain has room again, ahead of new requests from
either port, because it was taken from its port first. The port is held only when all four
of its slots are taken.

The slots matter because both clients share a domain's room. A flooding
domain's index misses alone keep it at twice its cap, and without the slots
each of its map_ref requests would hold the map_ref port for about one DRAM
round trip, with another domain's L2P hits waiting behind it.

Per-line order is kept in two ways. A request whose line matches a waiting
request, on either port, is held at its port until that waiting request has
entered. A request goes into a waiting slot only if the other port does not
offer the same line in that cycle. Waiting requests therefore all have
different lines and may enter in any order. Write-back requests never wait in
a slot.

Write-back requests
-------------------

A McWriteBack goes through the pipeline like a hit. If its line has an MSHR
it is queued behind that MSHR's requests and acts when it is replayed. If the
line is present and dirty, S2 clears the dirty bit and reads the line into a
write-back slot in the same data slot, so a client write to the line accepted
right after the McWriteBack lands after the read-out and stays dirty. If the
line is clean or absent nothing is written. In every case the request then
waits in one of eight waiters for the write-back slots that hold its line,
the new one and any eviction or clean already in flight, and is answered once
they have their write responses. Because a McWriteBack reaches S2 two cycles
after it is issued, it is let in only while more write-back slots are free
than there are ops in S1 and S2, and a queued one is replayed under the same
rule.

A McWriteBackAll joins the next sweep. A sweep visits every set in order,
one clean step in flight at a time, and writes back every dirty way. It waits
for the write-back slots that were busy when it started and for every slot
taken while it scans, evictions included, because any of them may hold a
line that was dirty when the request was taken. The sweep is done when all
these slots have their write responses, and the requests that joined it are
then answered in order, with ``error`` set if any of those responses failed.
A request taken while a sweep runs joins the next sweep, which starts as
soon as the running one is done and its answers are out. Up to eight
McWriteBackAll can wait at once, over both ports, and a further one is held
at its port. Client requests of every domain keep flowing during a sweep.

Answers of write-back requests come from the waiters, not from S5. A waiter
is answered in a cycle in which S5 does not answer the same client, and while
an answer waits its client's new requests are held, so such a cycle comes
within five cycles. A write-back answer can therefore come after the answers
of later requests to the same line.

DRAM traffic
------------

Every DRAM access is one 64-byte line as a two-beat INCR burst (``len`` = 1),
low half first. Reads are issued by MSHR number and may complete in any order.
A fill is not issued while a write-back of the same line is still waiting for
its write response, and a write-back waits for an older write-back of the same
line, because DRAM does not order transfers with different IDs. A write-back
offers its AW and its first W beat in the same cycle, and the two channels
then complete in either order, because a slave may wait for WVALID before it
raises AWREADY. The next write-back starts only when both are done, so address
and data are never more than one burst apart. All channel readies are
honoured, and R and B are always accepted from the first clock edge after
reset.

===================  =========  =====================================================
Resource             Count      Note
===================  =========  =====================================================
MSHRs                32         Cfg.NumMshrs, AXI read ID = MSHR number
Queued requests      64         primaries and secondaries, with their write data
Write-back slots     8          AXI write ID = slot number
McWriteBack waiters  8          shared by both clients
McWriteBackAll       8          waiting requests, shared by both clients
Response queue       16         per client, counting every op that may answer
Waiting slots        4          per client, reads and writes of a domain without room
===================  =========  =====================================================

Errors
------

A fill with a non-zero ``resp`` on either beat invalidates the way. Every
request queued on that MSHR is answered with ``error`` = 1 and is otherwise
dropped, so a queued write is not performed and a queued McWriteBack writes
nothing. A write response with a non-zero ``resp``, whether it belongs to an
eviction, a clean or a write-back request, loses that line's update in DRAM
and sets ``error`` on every write-back answer that waited for it. The line
stays clean in the cache. Every failed fill beat and write response pulses
``events.dram_error`` for one cycle, merged into one pulse when they meet in
one cycle.

Clean and reset
---------------

A ``clean_req`` pulse joins the next sweep, like a McWriteBackAll, and
``clean_busy`` is asserted from the next cycle until that sweep is done.
A ``clean_req`` during a sweep therefore keeps ``clean_busy`` asserted
through the following sweep. Lines written by requests answered before
``clean_req`` are in DRAM when ``clean_busy`` falls.

After reset the cache writes every tag word to zero, one set per cycle, with
``req_ready`` and ``idle`` low. Dirty lines, waiting write-back requests and
sweeps are lost by a reset. ``idle`` is asserted when no request, MSHR,
write-back, response, waiter or sweep is pending.

Verification
------------

The testbench (dv/unit/meta_cache) runs the layout configuration against a
flat memory model, in which a read returns the last write to its line in
acceptance order, and a DRAM model with out-of-order responses, interleaved
read bursts, back-pressure on all channels and a latency of 60 cycles by
default (``+latency``). Write data reaches the DRAM model only when its write
response is sent. Responses are checked by ID for op, data and error, and
reads and writes for order per line within a port. The testbench keeps every
value written to each line, so at each write-back answer it checks that DRAM
holds the line as of the request or newer. For a McWriteBackAll that holds for
every line whose write was answered before the request was taken. After a
final clean the DRAM image must equal the flat model.

The DRAM model pairs write addresses and data bursts in order, whichever
comes first. By default its AWREADY and WREADY are independent coin tosses.
With ``+ready`` they follow one of the rules that an AXI slave may use, and
each rule holds one READY until the other channel of the same burst has been
seen:

==============  ===============================================================
``+ready``      Write channel readies
==============  ===============================================================
free            independent (default)
aw_with_w       AWREADY only in a cycle with WVALID, and the address is taken
                together with the first beat of its burst
aw_after_w      AWREADY only once a beat of the burst is offered or taken
w_after_aw      WREADY only once the address of the burst is offered or taken
both            aw_after_w and w_after_aw together
==============  ===============================================================

Besides the overall cycle limit, a test fails when requests are outstanding
and none is answered for 20,000 cycles.

==================  ==========================================================
Test                What it adds
==================  ==========================================================
random              1,024 lines over every set, 40% writes
conflict            24 lines on each of 2 sets (more lines than ways)
one_way             every domain limited to one way, colliding lines
overlap             random overlapping way masks
cap                 random MSHR caps of 0 to 3, active and parked misses
                    checked against the cap every cycle
clean_mid           clean requests during traffic
reset               reset in mid-traffic, requests from the first cycle after
                    it, sweep length checked
dram_error          failing fills on read-only lines, 5% failing write
                    responses
hit_throughput      back-to-back hits from one port and from both
writeback           write-back of a dirty, a clean and an absent line (DRAM
                    writes counted), and of a line whose clean is in flight,
                    then random traffic with 10% McWriteBack
writeback_race      a McWriteBack and writes of its line presented together
                    on both ports, then 20% McWriteBack on 24 lines of 2 sets
writeback_all       random traffic with McWriteBack and McWriteBackAll
writeback_all_two   a second McWriteBackAll taken while the first one's sweep
                    runs, with traffic on both ports
writeback_mix       70% writes to 24 lines on each of 8 sets, so that many
                    misses evict a dirty line, with 10% McWriteBack and 0.4%
                    McWriteBackAll, once under each ``+ready`` rule other
                    than free. Except under aw_with_w, some write data must
                    be taken ahead of its address
write_error         failing write-back, eviction, clean and McWriteBackAll
                    responses with the expected answers, then random traffic
                    in which every failed response must give one
                    ``dram_error`` pulse
reset_writeback     reset in mid-traffic with write-back requests waiting
cap_isolation       a domain with cap 2 reading fresh lines at 200 cycles of
                    DRAM latency beside another domain's hits on the same
                    port; the hits must be answered within 40 cycles
cap_ports           a domain with cap 1 reading and writing fresh and
                    recently used lines, on port 0 without limit and now and
                    then on port 1, where a hit of another domain follows
                    each fresh miss and must be answered within 40 cycles
                    of the miss being offered
==================  ==========================================================

The writeback test also runs under ``+ready=both`` and writeback_all_two under
``+ready=aw_with_w``.

Each writeback_mix run wrote about 4,000 bursts for 8,000 requests. Under
aw_after_w, w_after_aw and both, between 630 and 710 of them had their data
taken ahead of the address in the two simulators. With the data held back
until the address was taken, as the cache did before, the runs under
aw_with_w, aw_after_w and both stopped with no answer for 20,000 cycles, and
the run under w_after_aw took no data ahead of an address.

The hit throughput test measured one hit per cycle from one port and from both
ports together (2,000 hits in 2,000 cycles). In cap_isolation the hits were
answered within 10 cycles. With the issue stage changed to hold the port at
the cap, as the cache did before parking, the same test saw waits of up to
500 cycles. In cap_ports the hits were answered within 12 cycles. With the
waiting slots taken out, the same test saw waits of up to 598 cycles.
