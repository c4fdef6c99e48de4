LZ4 compression farm
====================

cbg_lz4 compresses 4 KiB chunks in the LZ4 block format (no frame, no
checksum) for the sequencer. A request names the task's tag, its chunk
buffer, its namespace and domain, and whether the command is constant-time.
The farm copies the chunk into one of its Cfg.NumLz4 engines (24 in the full
configuration, 4 in the layout configuration), compresses it greedily, and
writes a result of at most 3,584 bytes back over the start of the same
buffer. The response gives the exact compressed length, or ``raw`` when the
block would be longer, in which case the buffer is left as the host wrote it.
Any LZ4 decoder accepts the blocks, since the engines keep the format's end
rules.

The unit is not wired into ``cbg_top`` yet.

Ports
-----

All request and response types are type parameters with the package's types
as defaults.

===================  =========  ==============================================
Port                 Direction  Meaning
===================  =========  ==============================================
clk, rst_n           in         clock, asynchronous active-low reset
req_valid/ready/req  in         ``lz4_req_t``: tag, buf_id, ns, domain,
                                fixed_time
rsp_valid/ready/rsp  out        ``lz4_rsp_t``: tag, raw, length (exact when
                                raw is 0, else 0). rsp_ready may be held
                                low. Answers then wait, and a fixed-time
                                answer is late by its wait.
cb_rd_valid/ready    out        chunk-buffer line reads (``cb_rd_req_t``)
cb_rd_rsp_valid      in         read data, in request order
cb_wr_valid/ready    out        whole-line writes (``cb_wr_req_t``)
ns_cfg, dom_cfg      in         ``sha_weight`` of namespaces and domains
idle                 out        nothing queued, in an engine, held or on a port
===================  =========  ==============================================

The read and write ports follow the chunk buffer's port timing: a read
returns its line in order after the buffer's read latency, and a write is a
whole 64-byte line. Every tag is answered exactly once.

Dispatch
--------

Requests wait in the SHA farm's dispatcher (``cbg_sha_dispatch``), which we
instantiate as it is. It keeps one linked list per namespace and picks a
domain by deficit round robin and then a namespace of that domain the same
way, one chunk per weight unit, with the SHA weights of ``ns_cfg`` and
``dom_cfg``. Its queue entry type is the request without ``fixed_time``, so
the farm keeps that flag in a table of one bit per tag, written when the
request is taken and read when the job leaves the dispatcher. A job goes to a
free engine by round robin.

Engine
------

An engine loads its chunk (64 lines) over the shared read port. Each line is
written into three copies of the chunk at once, because matching needs
random reads on two sides and the writer needs the literals at the same time.
A copy has two single-port banks of 32-byte words, even words in one and odd
words in the other, so any 16 bytes can be read in one access and are
returned three cycles later.

Matching then starts, and the cycle of the last loaded line is the engine's
time zero for the budget and for the fixed answer time below. The match
finder and the sequence writer run side by side, joined by a queue of four
sequences.

Match finder
~~~~~~~~~~~~

The front of the finder looks up one input position per cycle in a pipeline
of ten stages, so back-to-back positions never wait for each other.

=====  =====================================================================
Stage  Work
=====  =====================================================================
0      read 16 bytes at the position from copy A
3      hash the first 4 bytes (multiply by 0x9E3779B1, first half)
4      hash, second half: the top 10 bits of the product
5      read the hash table entry
6      write the position into that entry
7      check the entry (generation, earlier position) and read 16 bytes at
       the candidate from copy B
10     count the equal leading bytes (0 to 16), clamp to the end rule, queue
=====  =====================================================================

The table write comes one stage after the read. A read that meets the write
of the same entry in that cycle takes the written position, since the RAM
returns undefined data then. Results wait in a queue of 16 in position order,
and the front only issues a lookup while the pipeline and the queue together
hold fewer than 16.

The scan stage takes one result per cycle. A miss just moves on. A hit of 4
to 15 bytes (or one cut short by the end rule) is a short match: it goes to
the writer, and every queued or in-flight position inside the match is
dropped in the same cycle. The positions behind its end stay, as long as they
follow on from the end without a gap, so a run of short matches costs one
lookup per input byte and no restart. A hit of all 16 bytes is extended: the
front stops, and copies A and B are compared 16 bytes a cycle from 16 bytes
past the start until a difference or the end rule's limit. The front then
restarts behind the match, about eleven cycles before its first result.

The step rule is the reference fast compressor's. The front counts lookups
since the last match, and its step is one more byte for every 64 of them, so
a chunk of random data takes about 690 lookups instead of 4,085. After a
match the count is the number of queued positions kept, so the step is back
to one.

The hash table has 1,024 entries of a valid bit, an 8-bit generation and a
12-bit position. Each chunk uses the next generation, so a stale entry never
names a position of another chunk, and the table is cleared only after reset
and once every 255 chunks (1,024 cycles, while the engine takes no job). A
request may arrive in the first cycle after reset, but no engine takes a job
for those 1,024 cycles.

End rules
~~~~~~~~~

The engine keeps the LZ4 block rules, so every decoder accepts its output.

* No match starts after byte 4,084, so the last match starts at least 12
  bytes before the end. The front issues no lookup past that position.
* No match ends after byte 4,091, so the last 5 bytes are literals. Lengths
  are clamped to that limit before they are queued.
* A match is at least 4 bytes long, and its offset is 1 to 4,084 (never 0),
  since the candidate must be an earlier position of the same chunk.
* The last sequence holds literals only, from the end of the last match to
  byte 4,095.

Sequence writer
~~~~~~~~~~~~~~~

The writer sizes each sequence before it writes it: the token, the literal
length bytes, the literals, and for all but the last the offset and the
match length bytes. Length bytes are counted with comparisons against
multiples of 255, without a divider. A sequence that would take the block
past 3,584 bytes ends the task as raw, stops the finder, and nothing is
written back. Otherwise the writer emits pieces of up to 16 bytes per cycle
(the token with up to 15 length bytes, 16 literals from copy W, or the offset
with up to 13 length bytes), and a packer gathers them into 64-byte lines of
the output RAM. The last line is padded with zeros.

For example, a sequence of 20 literals and a 40-byte match at offset 300 is
sized at 1 + 1 + 20 + 2 + 1 = 25 bytes and written in four cycles: the token
``0xFF`` with the literal length byte 5, 16 literals, 4 literals, then the
offset bytes ``0x2C 0x01`` with the match length byte 21.

Write-back
~~~~~~~~~~

A compressed result is read from the output RAM, one line per cycle through a
queue of four, and written to lines 0 to ceil(length / 64) - 1 of the task's
buffer. The answer leaves only after the last line has left the write port.
Fixed-time engines win the write port over the others.

Budget cut
~~~~~~~~~~

Matching is cut at 4,096 cycles. The finder then ends any extension at the
bytes already found equal, hands the rest of the chunk to the writer as the
last literals, and the block stays valid. The cut bounds the engine's time
for any content. Random data never reaches it. Text-like data runs at about
one cycle per byte, since most lookups fall inside matches, and a few of
those chunks reach it in their last bytes (see the figures below).

Fixed answer time
-----------------

A fixed-time request is answered FixedCycles = 4,875 cycles after the cycle
in which its engine received the chunk's last line, compressed or raw,
whatever the content. The time before that (dispatch and loading) does not
depend on the chunk's content. The value is the engine's worst case:

==================  ======  ================================================
Part                Cycles  Bound
==================  ======  ================================================
Matching            4,096   the budget cut
Cut                 8       ending an extension and the last sequence
Writer              307     7 sequences (4 queued, 1 in progress, 1 from an
                            extension, the last) at 5 cycles each, 256
                            cycles for 4,096 literals, 16 for the pipeline
                            and the last line
Write-back          464     56 lines, each waiting up to 8 cycles at the
                            chunk buffer's write port, and 16 cycles of
                            latency
Total               4,875
==================  ======  ================================================

The engine is free as soon as it is done. Its answer waits in the engine's
hold slot in the farm, and the slot hands it to the response register one
cycle before the due time, ahead of any plain answer. An engine that finishes
a second fixed-time chunk while its slot is still full waits for the slot,
which frees at the earlier due time. Due times are counted on a 16-bit cycle
counter, so every due time is distinct across engines and lies less than
2^15 cycles ahead.

The answer time is exact when the response port is ready in the cycle before
the due time. It is not covered when several fixed-time engines write back at
once and one of them waits for the others' lines beyond its 8 cycles per
line.

RAMs and sizes
--------------

Every array over 4,096 bits goes through the RAM wrappers.

================  ==========================  ======  ============  ===========
RAM               Shape                       Copies  Wrapper       Macros
================  ==========================  ======  ============  ===========
Chunk copy        2 banks of 64 x 256 bits    3       cbg_ram_sp    6 x 64x256
Hash table        1,024 x 21 bits             1       cbg_ram_1r1w  8 x 128x64
Output            56 x 512 bits               1       cbg_ram_sp    2 x 64x256
================  ==========================  ======  ============  ===========

That is 16 macros and 15.5 KiB of chunk and output storage per engine, 64
macros in the layout configuration and 384 in the full one. This is about
four times the plan's estimate of one 4 KiB copy per engine, because the two
matching sides and the writer each need their own read port. The pipeline
registers take about 8,000 flops per engine.

Synthesis of the layout configuration (4 engines) against the ASAP7 slow
corner gave 146,980 cells, 34,901 registers and 64 macros, with the 3.0 ns
clock met by 80 ps in the synthesis tool's estimate of the layout. The
longest path lies in the SHA farm's dispatcher, from the domain pointer to a
namespace's deficit. The layout of the same configuration (``make pnr-lz4``,
on the larger core for units with many macros) has 184,219 cells in
83,398 um^2, with a worst setup slack of 423 ps and a worst hold slack of
45 ps at the slow corner (1,411 ps and 14 ps at the fast one), no unrouted
net and no routing violation. The equivalence check of the routed netlist
against the RTL passed.

Budgets
-------

Loading takes 64 lines over the shared read port, one line per cycle at
best, so the port limits the farm to 64 bytes per cycle of input. Matching
takes at most 4,096 cycles and write-back at most 56 lines. With 24 engines
the throughput on incompressible data is therefore bounded by the read port,
not by the engines, which spend about 770 cycles on such a chunk (64 loading
and about 707 matching, then a raw answer with no write-back).

Verification
------------

The unit testbench (dv/unit/lz4) runs the full configuration (24 engines)
against a chunk-buffer model with random read latency and random acceptance
on both ports. Every compressed answer is decoded with liblz4's
``LZ4_decompress_safe`` over its exact length and must give back the chunk.
The testbench also walks the block itself and checks every sequence against
the end rules, checks that exactly the result's lines were written, and
rebuilds the block size from the sequences the engine handed its writer. A
raw answer must leave the buffer untouched, and the sequences the engine had
found by then must already take more than 3,584 bytes, which checks the raw
decision against the engine's own parse. ``LZ4_compress_default`` is run on
every chunk for the ratio report only.

Chunks are made by generators in the testbench:

==========  ================================================================
Kind        Content
==========  ================================================================
random      random bytes (incompressible)
equal       one byte value
period      a random pattern of 1 to 16 bytes repeated
text        words drawn from 80 random words with a skew, with spaces,
            commas and line breaks (about 2:1 for LZ4_compress_default)
far         16 random bytes, zeros, and the first 7 bytes again at 4,084: a
            match at the largest offset, ending at the end rule's limit
late        the same with the copy at 4,085, one past the last match start
tail        text, with its first 64 bytes again at 4,032, so a match would
            run into the last five bytes
step        a random head of 3,072 bytes, then its first 1,024 bytes again
edge        random, with its first 470 to 600 bytes again at 3,400, so the
            block lands near 3,584 bytes on either side
==========  ================================================================

==============  ==============================================================
Test            Checks
==============  ==============================================================
kinds           every kind, with random and with heavy port back-pressure;
                random chunks answer raw and all-equal chunks compress; most
                far chunks end with the match at 4,084 of offset 4,084 (a hash
                collision may hide it)
step            fewer than 1,024 lookups in the random head, and the repeat
                behind it still found
fixed_time      fixed-time answers exactly 4,875 cycles after the last line,
                alone and overlapping with plain requests, for fast and slow
                chunks; the same request-to-answer time in an idle farm
fixed_wait      24 fixed-time text chunks at once, every line taken after six
                cycles at the write port: each answer comes once, decodes to
                its chunk and is never early, and some come late
drr_ns,         four saturated namespaces share the engines within 5% of their
drr_domain,     weights, over namespaces, domains and both
drr_mixed
backpressure    answers held back, 50% read and 30% write acceptance
reset           reset in mid-chunk with a request waiting, which is taken in
                the first cycles after reset; reset while idle
throughput      every engine busy on random chunks, at least 23 bytes per cycle
==============  ==============================================================

Every test runs in both simulators (``make suite-verilator-lz4
suite-sim-lz4``). The figures below are from the Verilator run of test line 1
(kinds, six chunks of each kind), with matching counted from the last loaded
line to the writer's end and ratios taken over all chunks of a kind (a raw
chunk counts as 4,096 bytes).

======  ===========  ==========  =======  ===  ======  =======
Kind    Mean cycles  Max cycles  Lookups  Cut  Ratio   Default
======  ===========  ==========  =======  ===  ======  =======
random  707          707         692      0    raw     1.00
equal   285          285         12       0    157.5   157.5
period  291          299         18       0    126.7   126.7
text    4,101        4,106       4,069    3    1.82    1.93
far     310          310         29       0    89.0    89.0
late    301          301         28       0    83.6    83.6
tail    4,080        4,105       4,042    1    1.83    1.95
step    880          882         608      0    1.31    1.32
edge    900          914         752      0    1.05    1.14
======  ===========  ==========  =======  ===  ======  =======

The last column is the ratio of ``LZ4_compress_default`` on the same chunks,
and Cut counts the chunks that reached the budget cut.

Four of the six edge chunks were raw. In the Verilator run of test line 2,
one raw edge chunk would have taken 3,574 bytes from
``LZ4_compress_default``, which finds more of the repeat. The engine's own
sequences had already taken more than 3,584 bytes there, so its answer was
right for its parse.

In the step chunks the front made 596 lookups below byte 3,072, against
3,072 positions. Throughput with 24 engines on random chunks was 57.5 bytes
per cycle (421 chunks in 30,000 cycles), limited by the read port. A
fixed-time request in an idle farm, with a read latency of 6 cycles, was
answered 4,952 cycles after it was taken (77 cycles of dispatch and loading,
then 4,875), while the same chunks without the flag took 370 to 4,226 cycles.
The fairness tests matched the weights within 0.2% over 945 chunks.

Our ratio on text is about 6% below ``LZ4_compress_default``, which uses a
larger table (4,096 entries or more), inserts a position inside each match
and extends each match backwards. Text runs at about one cycle per byte, so
about half of the text chunks reach the budget cut. In the runs we looked at
(the kinds test in the simulator, seeds 1 to 3) the cut came while the last results drained, with
the last match already ending at byte 4,085 to 4,088, so no match was lost.
