Coburg-NVMe architecture
========================

The block takes NVMe commands from the host's submission queues, cuts their
data into 4 KiB chunks and runs every chunk as a small task through a fixed
set of servers: the host DMA engine, the SHA farm, the fingerprint index, the
map and reference-count unit, and the flash back end. One sequencer,
``cbg_inflight``, owns every task, decides its next step and keeps the tasks
that touch the same chunk or the same content in a safe order. Metadata lives
in card DRAM behind one write-back cache, so the index, the maps and the
counts all see one coherent memory.

.. code-block:: text

    BAR0 AXI-Lite ---+         +--- management AXI-Lite, mailbox irq
                     v         v
                  +---------------+   tables, weights, tokens
                  |    cbg_qos    |-------------------------------+
                  +---------------+                               |
          doorbells |        ^ admin SQEs                         |
                    v        |                                    |
    host  +--------------+   |  commands  +-------------+         |
    AXI <>| cbg_sq_fetch |--------------->| cbg_prp_dma |<---+    |
    mux   +--------------+                +-------------+    |    |
     ^ ^                       new task,     |  ^  lines     |    |
     | |                       host data     v  |            v    |
     | |   +------------------------------------+   +---------------+
     | |   | cbg_inflight: sequencer, digest    |<->| cbg_chunk_buf |
     | |   | table, hazard table                |   +---------------+
     | |   +------------------------------------+      ^       ^
     | |     |         |          |         |          |       |
     | |     v         v          v         v          |       |
     | |  sha_farm  cbg_index  cbg_map_ref  cbg_backend-+--> flash queues
     | |             |          |                            and streams
     | |             +----+-----+
     | |                  v
     | |           cbg_meta_cache ---> DRAM AXI (256-bit)
     | |
     | +-- cbg_cq_post <--- task results --- cbg_inflight
     |        +--> MSI-X requests
     +-- SQE reads, PRP and data reads and writes, CQE writes

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Job
     - Main storage (full size)
   * - ``cbg_qos``
     - BAR0 registers and doorbell decode, management CSR and mailbox, token
       buckets, all weights, statistics
     - counters and tables in flops
   * - ``cbg_sq_fetch``
     - SQ tail shadows, arbitration, SQE fetch, command checks, command slots,
       the namespace dispatcher
     - slot RAM, 1,024 entries
   * - ``cbg_prp_dma``
     - per-namespace command queues, chunk split, PRP walking, host reads into
       buffers and writes out of them
     - per-task segment RAM
   * - ``cbg_chunk_buf``
     - 256 chunk buffers of 4 KiB in four line-interleaved banks, allocation,
       reader counts, all-zero detection
     - 16,384 x 512 bits
   * - ``cbg_sha_farm``
     - 24 SHA-256 engines with deficit round-robin dispatch by domain and
       namespace
     - midstates, 16 x 256 bits
   * - ``cbg_inflight``
     - task tags, task contexts, the sequencer, the digest table and the LBA
       hazard table
     - context RAM, 256 entries
   * - ``cbg_index``
     - lookup, upsert, read and delete over two-choice buckets, bucket locks,
       overflow store
     - 64-entry overflow store
   * - ``cbg_meta_cache``
     - 256 KiB, 8-way, 64-byte lines, write-back, 32 MSHRs, way masks and
       MSHR caps per domain, write-back requests answered after their DRAM
       write responses
     - 4,096 x 512 bits data
   * - ``cbg_map_ref``
     - L2P lookups and updates, block-table pin, allocate, decrement and
       index location, free ring with prefetch, line locks
     - prefetch FIFO
   * - ``cbg_backend``
     - flash commands with credits per domain, data streams, verify compare,
       retries
     - tag table
   * - ``cbg_cq_post``
     - per-command accounting, CQE posting with phase, CQ-full handling,
       coalescing, MSI-X requests
     - per-slot record RAM

The LZ4 compression farm ``cbg_lz4`` (``rtl/lz4``) is built and tested on
its own, ahead of the extent store it serves. It is not connected to
``cbg_top`` yet, so no command is compressed in this revision. Its design is
in the document "LZ4 compression farm".

Shared blocks (FIFOs, skid buffers, arbiters, RAM wrappers and the host AXI
mux) are in ``rtl/common``. The host AXI mux joins the DMA unit and the fetch
and completion units on the host port. It bounds the read beats that the DMA
unit has outstanding, because a host that answers reads in order would
otherwise make an SQE fetch wait behind up to 4,096 data beats. The bound
follows the host's measured read latency, as the interface specification
gives it (Host DMA), up to ``HostReadBeats``, so a fast in-order host holds
few beats ahead of a fetch while a host with several hundred cycles of
latency still keeps the write path busy. Every unit takes the configuration struct
``cbg_cfg_t`` and its message structs as parameters from ``cbg_pkg``. The full
configuration has 24 engines, 256 buffers, 256 tags and a 256 KiB cache. The
layout configuration, used for place and route, has 4 engines, 32 buffers, 64
tags and a 32 KiB cache.

Interfaces between units
------------------------

Every unit takes ``cbg_cfg_t`` and its message types as parameters, and the
message structs are defined once in ``cbg_pkg``. Ports that carry a payload
use valid and ready in the AXI manner: a valid stays up with a stable payload
until ready, a ready may depend on valid, and a valid never depends on
ready. A port with valid and no ready is a one-cycle pulse that its receiver
always takes (doorbells, table writes, slot frees, events). Level outputs
such as the idle flags and the per-namespace ``ok`` vectors come from flops.

The sequencer's servers answer one request with one response carrying the
task tag, in any order across tags, and a task never has two requests out.
A client always sinks the responses it asked for, so no server can be blocked
by the unit that asked it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Interface
     - Rule
   * - Tag and buffer allocation
     - ``tag_ns_ok`` and ``buf_ns_ok`` say per namespace that a tag or buffer
       can be granted. The allocation's ready is that bit for the requested
       namespace, and the granted id is valid in the same cycle, so
       ``cbg_prp_dma`` takes a tag and a buffer together.
   * - Commands to ``cbg_prp_dma``
     - ``cmd_ns_ready`` leaves room for four more commands of the namespace,
       because the dispatcher samples it when it picks.
   * - Chunk buffer ports
     - A read answers exactly three cycles after it is accepted, with no
       back-pressure, so a client reserves room for every read it issues.
       ``buf_nonzero`` shows every write accepted a cycle earlier.
   * - Metadata cache ports
     - Reads and full-line writes of one 64-byte line are performed in the
       order they were accepted over both ports. Responses to different lines
       may come back in any order, and each port has its own response queue.
       A write-back request covers the data as of its acceptance and is
       answered after its DRAM write responses, so its answer can follow
       those of later requests to the same line.
   * - Command accounting
     - ``cmd_open`` reaches ``cbg_cq_post`` before the command is dispatched,
       ``cmd_split`` after the command's last task was created, and one
       ``task_done`` per task. A read's ``task_done`` follows its data write
       responses.
   * - CQ reservation
     - ``cq_consumed`` returns CQ entries to ``cbg_sq_fetch`` when the host
       moves a CQ head, and for every admin command that firmware releases
       without a CQE.

Life of a command
-----------------

A doorbell write lands in ``cbg_qos``, which passes the new tail to
``cbg_sq_fetch``. The SQ arbiter grants the queue, and a burst of up to eight
SQEs is read from host memory. Each SQE is checked and takes a command slot.
A command that fails a check is completed at once. The others wait in a list
per namespace until the namespace dispatcher, a deficit round robin over
namespaces that have tokens, sends them to ``cbg_prp_dma``.

``cbg_prp_dma`` keeps a short queue per namespace and creates tasks round robin
over the namespaces that can get a task tag and, where the task carries data,
a chunk buffer. So a namespace that has run out of buffers never holds up
another one. Each task covers one 4 KiB chunk. Its host address pieces come
from PRP1, PRP2 and the PRP list and are stored per task, so later steps name
only the task tag.

From there ``cbg_inflight`` runs the task. Every server answers one tagged
request with one tagged response, and a task has at most one request
outstanding. For a unique write with dedup on, the steps are: host data in,
zero check, hash, digest acquire, index lookup (miss), allocate a block, flash
write, index upsert, block-table index location write, digest release, then
commit. A duplicate write instead pins the found block (increments its count)
and releases the digest, after which it commits. Commit writes the L2P entry,
receives the old one, and decrements the old block. A decrement that reaches
zero frees the block: its index entry is deleted if it still names the block,
and the block goes back on the free ring. The task reports its result after
its last metadata step, so a DRAM error in any of them still turns the result
into Internal Error.

A FUA write additionally writes back the L2P line of its chunk (``MapL2pSync``)
right after the L2P update and before the decrement, and reports only after
DRAM has acknowledged that line. A hit also flushes the back end, as the flash
write of a miss carries FUA itself. The task leaves its hazard chain at the L2P
update, so younger tasks of the chunk do not wait for the write-back. A Flush
is one task without a chunk. It writes back every dirty metadata line
(``MapSyncAll``), then flushes the back end and reports after both.

A read waits for older writes of its chunk, looks up the L2P entry, reads the
block from flash into a buffer (or sends zeros), releases the chunk and writes
the data to the host. ``cbg_cq_post`` counts each command's task results and
writes the CQE once all have arrived, then requests the MSI-X vector after the
CQE's write response.

Ordering rules
--------------

Exact reference counts with a thousand commands in flight rest on a few rules.
They were model-checked before the RTL of the sequencer, index and map units
was written (see the protocol model document).

Hazard chains
  The hazard table links the tasks of one (namespace, chunk) in creation
  order. A commit, and the old-data lookup of a partial write, waits for every
  older task of that chunk: an older write, Write Zeroes or deallocate until
  it has committed, an older read until its data is in the buffer. A read's
  lookup waits only for older writes, Write Zeroes and deallocates, so reads
  of a hot chunk overlap. Data movement, hashing and the digest steps never
  wait on the chain.

Digest ownership
  The digest table matches (domain, digest). One task owns a digest at a time
  and later tasks with the same digest queue behind it in arrival order. The
  owner keeps the digest from after hashing until the cache has answered the
  index and block-table writes it needed: the pin for a hit, or the flash
  write, upsert and index location write for a miss. An owner never waits on a
  hazard chain or another digest.

Pin before commit
  A hit increments the found block before commit. The pin fails if the count
  is zero (the block is being freed) or at 2^32 - 1. Both failures continue as
  a miss, and the upsert replaces the digest's entry with the new block. The
  increment always comes before the decrement of the old block, so rewriting
  an LBA with its own content takes a count of 1 to 2 and back to 1.

Freeing
  When a decrement reaches zero, the block's index location is read from its
  block-table entry. If the index entry there still names the block, the task
  takes ownership of that digest like a writer, deletes the entry under the
  bucket lock and releases it. Only then is the block pushed on the free ring.

Index upsert
  One index operation locks both buckets of its digest. Upsert replaces an
  existing (domain, digest) entry, else fills the less loaded bucket, else the
  overflow store, else reports not indexed and raises the table-full event.
  Delete matches on the block number, so deleting a replaced entry does
  nothing.

Verify
  In verify mode a hit releases the digest right after its pin and then reads
  and compares the block. The pin keeps the block alive. A mismatch or a
  failed read drops the pin as an ordinary decrement and stores the chunk as
  a new, unindexed block.

Back-to-back keys
  The digest and hazard tables take one operation per cycle and write an
  entry one or two cycles after its compare. Every compare also sees the
  operations still in the pipeline: a pending acquire of the key is the tail,
  and a tail whose release is pending counts as gone. So two tasks on one key
  in consecutive cycles, and a release followed at once by an acquire, are
  ordered as if they were far apart. The protocol model showed that
  forwarding acquires alone leaves a waiter linked behind a released owner,
  never to be granted.

No deadlock
  Hazard waits point only at older tasks. Digest waits point at owners, which
  wait only on the cache, the back end, free-ring prefetch and hash engines.
  Allocation never waits for blocks being freed, since an empty ring fails the
  write with Capacity Exceeded. Bucket and line locks are address locks held
  in the unit that owns them, and the cache never pins a line for them.

Resources and flow control
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Resource
     - Count
     - Rule
   * - Command slots
     - 1,024
     - A floor per namespace, a shared pool with a cap per namespace and a
       reserve for admin commands. An SQE that finds no slot is dropped with
       the rest of its burst, the SQ's fetch pointer is rewound to it and the
       SQ is skipped until its namespace frees a slot.
   * - CQ entries
     - per CQ
     - Reserved per command at fetch, counted over every SQ of the CQ and
       returned when the host consumes the CQE.
   * - Task tags
     - 256
     - A floor per namespace and a shared pool, held until the task's free
       steps end.
   * - Chunk buffers
     - 256
     - A floor per namespace and a shared pool, allocated at task creation and
       returned by the last reader. The last buffer is kept for firmware's
       admin data.
   * - Flash credits
     - per domain
     - The most flash commands a domain may have outstanding.
   * - MSHRs
     - 32
     - A cap per domain. A domain at its cap parks up to as many misses
       again, so its hits and other domains' requests pass.
   * - Host reads
     - 64
     - The PRP and data reads of ``cbg_prp_dma``. SQE fetch has its own IDs.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Figure
     - Budget
   * - SHA engine
     - 64 rounds and one feed-forward cycle per compression and 65
       compressions per chunk, so 4,225 cycles. 24 engines give 23.3 bytes per
       cycle, and the 21 bytes per cycle target needs 90% occupancy with the
       next chunk ready at every engine.
   * - Chunk buffer
     - Four banks of single-port 512-bit RAM give 256 bytes per cycle against
       about 64 needed at 21 bytes per cycle (host in, hash, flash out).
   * - Buffers in use
     - One chunk per 195 cycles at 21 bytes per cycle, resident about 6,000
       cycles, so about 32 buffers.
   * - DRAM
     - About 12 line accesses per unique chunk (8 of them for the lookup),
       about 4 of the 32 bytes per cycle available.
   * - Digest and hazard tables
     - One operation per cycle, key compare in flops in two stages, with
       forwarding of operations still in the pipeline.
   * - Fairness
     - 100,000 cycles at 23 bytes per cycle are about 568 chunks. The weight-1
       share of 8:4:2:1 is 38 chunks, and 5% of it is 1.9 chunks. Quanta are
       one chunk per weight unit.
   * - Timing
     - A 32-bit add takes 1.1 ns at the slow corner. The SHA round (h + K + W
       added a cycle ahead, then a five-operand carry-save tree and one add),
       the 129-queue arbiter and the 256-entry key compare each fit one 3.0 ns
       stage. RAM outputs are registered.

Constant-time mode
------------------

Unique and duplicate chunks share every step up to the digest, so the only
difference in their latency lies between digest and commit. ``cbg_cq_post``
keeps, per domain, running means of that span for unique chunks, for plain
duplicates and for duplicates that waited for another owner of their digest.
Each chunk's result is held by the difference between the slowest mean and its
own class's mean before it counts toward its command's completion. Holding
only ever adds delay, which is why we hold by the difference of means rather
than to a fixed target. Waited duplicates get their own class because they
are as slow as unique chunks, and mixing them into the duplicate mean would let
a tenant shrink the hold and then probe another tenant's content.
