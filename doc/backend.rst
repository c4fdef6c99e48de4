Flash back end
==============

cbg_backend turns the sequencer's back-end requests into flash commands and
moves the data between chunk buffers and the flash streams. Every accepted
request takes a context, and the context number is the request's flash tag,
so a tag is free again only once the request has been answered. There are
Cfg.NumTags contexts, one for every task, so ``req_ready`` only drops if the
sequencer had more requests out than it has tasks.

==========  ==============  ===========================================================
Request     Flash command   Data
==========  ==============  ===========================================================
BeWrite     write           64 buffer lines read over cb_out and sent on flash_wr
BeRead      read            beats of the sectors in ``sectors`` written over cb_in
BeVerify    read            every beat compared with the buffer line read over cb_cmp
BeFlush     flush           none
BeZeroFill  none            zero lines written over cb_in into the sectors in ``sectors``
==========  ==============  ===========================================================

Scheduling
----------

A request with a flash command waits in a linked-list queue of its namespace.
A deficit round robin picks the next command, first among domains and then
among the namespaces of that domain, with a cost of one per command. A domain
is served ``dom_cfg.backend_weight`` commands in a row and a namespace
``ns_cfg.backend_weight`` commands in a row (weight 0 counts as 1). A domain
takes part only while it has fewer than ``dom_cfg.backend_credits`` commands
out (0 for no limit). A command holds its credit from its first issue to its
final completion, retries included, so a domain out of credits only stops its
own queues. Retries go out ahead of new commands.

For example, with domain 0 at weight 3 and domain 1 at weight 1, both with
work queued, the commands go out as 0, 0, 0, 1, 0, 0, 0, 1 and so on.

Data paths
----------

Write data follows the order in which flash accepted the write commands. The
streamer reads the buffer one line per cycle and keeps reads in flight only
while its eight-beat output queue has room for their responses, which come
exactly three cycles after acceptance. With no back-pressure the stream runs at
one beat per cycle, also from one command into the next.

Read beats come in through a skid buffer, so ``flash_rd_ready`` is a register.
A beat is written into the buffer (read) or sent to the compare (verify), one
per cycle. The beats of one command must be contiguous, and a beat whose tag
has no read or verify command out fires an assertion. Zero fills use the
buffer write port in the cycles that read beats leave free.

Completions
-----------

A completion is handled once every read beat of its command has been written
or compared. A media error sends the same command out again, with its data
again for a write, up to three attempts in all.

==========================  ==========  ==============================
Outcome                     Response    Stats pulses
==========================  ==========  ==============================
success                     BeOk        none
verify with a difference    BeMismatch  verify_mismatch
media error, retried        none yet    media_retry
third media error           BeMediaErr  media_error
third media error, verify   BeMismatch  media_error, verify_mismatch
==========================  ==========  ==============================

A zero fill is answered with BeOk once its last line write was accepted.
Responses come in completion order, not request order. ``idle`` is asserted
when no context is in use and the data paths are empty.

Compressed extents and decoders
-------------------------------

This section is specified ahead of its RTL and is not built in this revision.
With compression a request names an extent (first sector and sector count)
instead of a whole block, and the flash command carries both fields. A write
streams ``8 x count`` buffer lines from the start of the task's buffer, where
the compression farm has left the LZ4 stream, and the streamer writes zeros
after the exact length. A read, verify or merge read of a raw extent works as
before. A read of a compressed extent goes through a decoder, in two steps
that hold different resources.

First, when the flash read is issued, the request takes only an input RAM
from a pool. An input holds 3,584 bytes (56 lines), and the pool has
``4 x NumLz4Dec`` inputs (32 in the full configuration, 8 in the layout
configuration). Each domain has a floor of inputs that only it may take and a
cap on the inputs it holds, both set in the compression domain table. A
domain takes from its floor first and then from the shared rest (the pool
minus every floor), up to its cap. A command that finds no input it may take
stays in its queue and the arbiter passes to the next domain, so the read
beat stream is never held and one domain's merges cannot take every input.
The read beats are written into the input.

Second, once every beat of an extent has arrived, the extent waits for a
decoder. The NumLz4Dec decoders (8 in the full configuration, 2 in the layout
configuration) are granted by deficit round robin over domains, with the
domain's ``backend_weight`` and a cost of one extent, so no decoder is held
across flash latency. A decoder parses at least one sequence per cycle and
copies up to 16 bytes per cycle into its own 4 KiB window, and the input is
freed when the decode ends. Completed window lines go to the task's buffer
for a read or merge (only the lines of the sectors in ``sectors``, as for a
raw read) or to the comparator for a verify.

The decoder gets the exact length with the request and checks the stream as
it goes. It stops at the first of these faults:

- a match offset of 0, or one that points before the first byte produced,
- output that would pass 4,096 bytes,
- a sequence that reads past the exact length,
- input that ends at the exact length with fewer than 4,096 bytes produced,
- 4,096 bytes produced before the input reaches the exact length.

A stream with a fault answers BeDecodeErr for a read or merge and BeMismatch
for a verify, and pulses decoder_error. A valid stream of 4,096 bytes has at
most 1,024 sequences, and at 16 bytes per cycle its copies take at most 256
cycles, so a decode ends within 1,280 cycles plus the decoder's pipeline,
which must be at most 32 cycles deep. A malformed stream stops earlier. A
verify of a
constant-time command is answered 1,312 cycles after its decoder grant,
whatever the decode took, and the decoder itself is free as soon as it is
done. The result waits in the request's context meanwhile.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Input RAMs
     - ``4 x NumLz4Dec``, 3,584 bytes each
   * - Decoders
     - NumLz4Dec, at least one sequence and up to 16 bytes per cycle
   * - Decode of a valid stream
     - 300 to 600 cycles for typical data, at most 1,280 plus a pipeline of
       at most 32
   * - Constant-time verify answer
     - 1,312 cycles after the decoder grant
   * - Decoder arbitration
     - deficit round robin over domains, ``backend_weight``, cost 1 extent

We reserve only inputs at issue because the review of the plan found that
decoders reserved at issue are held across flash latency. A flood of
unaligned 512-byte-format writes over compressed data then merge-reads
through every decoder, and a reader of compressed data in another domain
waits behind about 256 merges. The tests of this section are to be written
with the RTL: decoder unit tests on streams from LZ4_compress_default and
LZ4_compress_HC and on streams that end early or late, and the top-level
read-isolation test with a flood of unaligned writes over compressed data.

Verification
------------

The testbench (dv/unit/backend) drives random requests from a sequencer model
against a flash model (variable latency, out-of-order completions, media errors
on the first 1, 2 or 3 attempts of a command, corrupted read data for
verifies, flushes that wait for earlier writes) and a chunk buffer model with
the fixed read latency. Expected results, block contents and buffer contents
come from the models. Each test also checks the stats pulses against the
injected errors and that no flash command is left at the end.

===============  ==============================================================
Test             What it adds
===============  ==============================================================
random           all five request kinds, back-pressure everywhere
media_errors     40% of commands with injected media errors, corrupted verifies
credits          random credits and weights, checked at every flash command
weights          two domains at weights 3 and 1, share of the picks checked
write_rate       back-to-back writes with no back-pressure
read_rate        reads, verifies and zero fills with no back-pressure
===============  ==============================================================

The write stream measured 3,072 beats in 3,072 cycles over 48 writes, and
read beats were never held off while the buffer port was free. The weights
test gave 288 and 95 picks (3.03 to 1) while both domains had work queued.
