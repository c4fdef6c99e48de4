Coburg-NVMe interface specification
====================================

Coburg-NVMe is the NVMe I/O command and data path of a deduplicating storage
card. It fetches NVMe commands from up to 128 host I/O submission queues and the
admin queue, moves their data through on-chip chunk buffers, fingerprints every
4 KiB chunk with salted SHA-256 and decides per chunk whether to write a new
flash block or to reference a block that is already stored. All metadata
(fingerprint index, logical-to-physical maps, block table with reference
counts, free-block ring) lives in card DRAM. Admin commands pass whole to the
management processor, which also owns every configuration table.

This page specifies what is seen at the block's ports and registers. The unit
structure behind them is described in the architecture document.

Clock and reset
---------------

The block has one clock, ``clk`` (333 MHz target), and one active-low
asynchronous reset, ``rst_n``, released synchronously to ``clk`` by the
integrator. Every port is synchronous to ``clk``.

While ``rst_n`` is low, every ready and valid output of the block is low, so no
port accepts or offers a transfer. A transfer offered in the first cycle after
``rst_n`` rises is accepted at the latest in the second cycle, because each
port opens at the first clock edge after reset. The metadata cache then sweeps
its tags, and I/O commands are fetched only after firmware has enabled the
controller, which it can do only after the sweep (the idle flag is low during
it).

Reset clears all control state of the block. It does not reset the block's
neighbours, so the integrator must reset the host DMA port, the DRAM controller
port and the flash back end together with the block, discarding every
transaction that is outstanding on them before ``rst_n`` is released. A DRAM
write burst or flash command that is left half done across a reset of the
block alone would complete against the next transfer. The testbench resets its
models with the block and checks this.

Commands in flight and dirty metadata lines are lost by a reset. A planned
reset therefore follows the procedure in `Planned reset`_, after which the
DRAM image is consistent. After an unplanned reset the DRAM metadata may be
torn, and firmware restores or rebuilds it before it enables the controller.

Ports
-----

Each AXI port follows AMBA AXI4 or AXI4-Lite. The signal names below are the
port prefixes; the full lists are in the top-level module ``cbg_top``.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Port prefix
     - Direction
     - Use
   * - ``s_bar_*``
     - slave
     - BAR0 from the PCIe controller. AXI4-Lite, 16-bit address, 32-bit data.
   * - ``m_host_*``
     - master
     - Host DMA. AXI4, 64-bit address, 512-bit data, 8-bit ID.
   * - ``msix_*``
     - master
     - MSI-X vector requests, valid-ready with an 11-bit vector number.
   * - ``m_dram_*``
     - master
     - Card DRAM. AXI4, 40-bit address, 256-bit data, 6-bit ID.
   * - ``flash_cmd_*``, ``flash_cpl_*``
     - master, slave
     - Flash back end command and completion queues, valid-ready.
   * - ``flash_wr_*``, ``flash_rd_*``
     - master, slave
     - Flash write and read data, AXI4-Stream, 512-bit data.
   * - ``s_mgmt_*``, ``mgmt_irq``
     - slave, output
     - Management processor CSR and mailbox. AXI4-Lite, 16-bit address,
       32-bit data, and a level interrupt.

BAR0 and the management port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both AXI4-Lite slaves take one transaction at a time, answer every access with
OKAY, read unmapped addresses as zero and ignore writes to them. Byte strobes
other than all ones are treated as all ones. The BAR0 slave accepts a write at
least every second cycle, which is the doorbell rate the block is built for.

Host DMA
~~~~~~~~

Every host access is an INCR burst of 64-byte beats (``awsize`` and ``arsize``
are 6). An address may be aligned to four bytes only. Its data then sits on the
byte lanes that AXI gives for that address. A write's address may lie below its
first byte within the first beat, and the strobes mark exactly the bytes
written. No burst crosses a 4 KiB boundary. IDs 0 to 127 belong to PRP
list and data reads and to data writes, IDs 128 to 255 to SQE fetches and CQE
writes. Read data of different IDs may be interleaved by the host. An error
response (SLVERR or DECERR) is handled as described in `Errors`_.

PRP list, SGL list and data reads (IDs 0 to 127) are held to a bound on the
beats they have outstanding, counted from the cycle their address is taken
until each beat is taken. SQE fetches are not counted. The bound follows the
host's read latency, so that a host that answers reads in order returns only
a few data beats ahead of an SQE fetch, while a slow host still receives
enough reads to keep the write path busy.

The block times one of these reads at a time at its pins. A read is timed
when, in the cycle its address is taken, no earlier read on its ID is
outstanding (one whose last beat is taken in that same cycle still is) and
no other timed read is still waiting for its first beat (a timed read waits
up to and including the cycle of that beat). The block counts up to seven
reads outstanding on one ID, and the DMA unit never has more. Its sample S
is the number of cycles from the cycle its address is taken to the cycle its
first beat is taken, limited to 992. The sample counts only if no read beat
(of any ID) was taken in the cycle before that first beat, because a read
that queued behind other reads would give a latency longer than the
host's. E starts at 0 after reset, the first sample that counts sets it
to S, and each later one moves it an eighth of the way. Exactly, the block
keeps 8E as an integer F, sets F to F - floor(F/8) + S for each later
sample, and uses E = floor(F/8). The new E is in use from the second cycle
after the sample's first beat.

The bound B is E + 32 beats, but never below 64, so it lies between 64 and
1,024 (``HostReadBeats`` in the configuration). B is 64 until the first
sample that counts and follows E one cycle later. A fall of B waits while a
DMA read address that fits is offered inside the block and not yet taken,
and every read address passes a register of two entries on its way to the
pins. The DMA unit offers a read only when its beats fit within B at the
time it is taken inside. Seen at the pins, this means that when a read
address on IDs 0 to 127 is taken, the beats outstanding on those IDs at the
start of that cycle, plus its own, are at most the largest B of any cycle
from the one in which the read address on those IDs three before it was
taken. At other times the count only falls.

With a host that answers every read 40 cycles after its address, E settles
at 40 and B at 72 beats. An SQE fetch is then answered at most about 72
cycles after the host's own latency, and about 32 cycles after it while data
reads stream steadily. At 400 cycles B is 432 beats, six 4 KiB reads and
some list reads. While read beats stream with no idle cycle between them,
every sample is dropped, so E keeps its value until the read channel idles.

The block never waits for AWREADY before it asserts WVALID, and the W beats
of a burst may reach the host ahead of its AW. A host may therefore hold
AWREADY until it sees write data, or WREADY until it sees AWVALID.

The block issues these host accesses:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Rule
   * - SQE fetch
     - One read of 1 to 8 SQEs (64 bytes each) from one SQ, never across the
       queue's wrap.
   * - PRP list read
     - Reads of 8-byte list entries, within one list page.
   * - Write data read
     - Reads of one chunk's host data, at most 4 KiB and within one host page.
   * - Read data write
     - Writes of one chunk's data to the host pages of its PRPs.
   * - CQE write
     - One single-beat write of 16 bytes at CQ base + tail x 16.

A CQE is written only after the write responses of all data writes of its
command have been received. The MSI-X request that signals a CQE is made only
after the CQE's own write response.

MSI-X requests
~~~~~~~~~~~~~~

``msix_valid`` holds ``msix_vector`` until ``msix_ready``. The MSI-X table,
masking and pending bits are in the PCIe controller. Requests that wait for
``msix_ready`` coalesce: a vector is requested once for all CQEs that were
written before the request is taken.

Card DRAM
~~~~~~~~~

The block reads and writes whole 64-byte lines as INCR bursts of two 32-byte
beats (``len`` 1, ``size`` 5) at 64-byte aligned addresses, with all strobes
set. Responses may return out of order across IDs, and every channel may be
back-pressured. Only the metadata cache uses this port. A write's address and
first data beat are offered in the same cycle and may be taken in either
order, so the DRAM controller may hold AWREADY until it sees WVALID, or WREADY
until it sees AWVALID.

Flash back end
~~~~~~~~~~~~~~

A flash block is 4 KiB and is addressed by a 40-bit block number. Commands and
completions are single transfers:

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Field
     - Width
     - Meaning
   * - ``flash_cmd_tag``
     - 8
     - The block's own tag, unique among outstanding commands.
   * - ``flash_cmd_op``
     - 2
     - 0 read, 1 write, 2 flush.
   * - ``flash_cmd_fua``
     - 1
     - Write must be durable before its completion.
   * - ``flash_cmd_domain``
     - 4
     - Dedup domain of the data, for the back end's accounting.
   * - ``flash_cmd_block``
     - 40
     - Block number (unused for flush).
   * - ``flash_cpl_tag``
     - 8
     - Tag of the completed command.
   * - ``flash_cpl_status``
     - 2
     - 0 success, 1 media error.

The 64 beats of a write leave on ``flash_wr`` with ``flash_wr_tid`` equal to
the command's tag and ``flash_wr_tlast`` on the 64th beat. Writes' data follows
the order of the write commands, and a write's first beat is offered only
after its command was taken, so the back end must accept write commands
without waiting for their data. The 64 beats of a read arrive on ``flash_rd``
with ``flash_rd_tid`` equal to the command's tag, contiguous, and before the
read's completion. A flush completes after every write that completed before
the flush was issued is durable. Beat ``i`` of a block holds bytes ``64i`` to
``64i + 63``, byte ``64i`` in bits [7:0].

Registers
---------

.. include:: registers.rst

Configuration tables
--------------------

Firmware writes the configuration through the management port. The tables
below give the meaning of each field. The register offsets are in
`Registers`_ and in the C header ``sw/cbg_regs.h``.

Namespaces
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - enabled
     - Commands to a disabled namespace fail with Invalid Namespace or Format.
   * - lba_fmt
     - 0 for 512-byte LBAs (8 per chunk), 1 for 4 KiB LBAs.
   * - domain
     - Dedup domain, 0 to 15. Content is shared only within a domain.
   * - dedup
     - 1 to look up and share content, 0 to store every nonzero chunk as a
       new block.
   * - verify
     - 1 to compare a hit's stored block with the new data before sharing.
   * - const_time
     - 1 to hold each chunk's completion so duplicates and unique chunks take
       the same mean time.
   * - size_lbas
     - Namespace size in LBAs.
   * - l2p_base
     - DRAM byte address of the namespace's L2P table.
   * - slot_floor, slot_cap
     - Command slots reserved for the namespace, and the most shared slots it
       may hold.
   * - tag_floor, buf_floor
     - Task tags and chunk buffers reserved for the namespace.
   * - dispatch_weight, sha_weight, backend_weight
     - Weights of the namespace in the dispatcher, the SHA dispatcher and the
       back-end arbiter. Zero counts as one.
   * - token buckets
     - Byte and command rates and bursts (see `Registers`_).

The domain and LBA format may be changed only while the namespace is disabled
and holds no command. The dedup, verify and constant-time bits may change at
any time and are sampled per command when it is dispatched.

Domains
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - midstate
     - SHA-256 state after compressing the domain's 64-byte salt, eight words.
   * - sha_weight, backend_weight
     - Weights of the domain in the SHA dispatcher and the back-end arbiter.
   * - backend_credits
     - Most flash commands of the domain outstanding at once, 0 for no limit.
   * - way_mask
     - Cache ways the domain may allocate in, 0 for all. Masks may overlap.
   * - mshr_cap
     - Most cache misses of the domain outstanding at once, 0 for no limit.
   * - ct_seed_unique, ct_seed_dup, ct_seed_waited
     - Starting values, in cycles, of the constant-time running means of
       unique chunks, duplicates and duplicates that waited. Writing a seed
       restarts its mean from it.

Queues
~~~~~~

Firmware creates every queue, the admin pair included, by writing four words
of the queue's table entry in order, without interleaving the words of two
entries. The entry takes effect when word 3 is written. Enabling a disabled
queue resets its pointers (CQ phase starts at 1), and word 3 of an enabled
queue keeps them. A write of word 3 alone applies the words 0 to 2 last
written for the same entry, so firmware can stop or restart an SQ by
rewriting word 3.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Word
     - SQ entry
     - CQ entry
   * - 0
     - base address [31:0]
     - base address [31:0]
   * - 1
     - base address [63:32]
     - base address [63:32]
   * - 2
     - [15:0] size (entries minus one), [23:16] CQ number
     - [15:0] size (entries minus one), [26:16] MSI-X vector
   * - 3
     - [0] enabled, [1] stopped, [3:2] priority (0 urgent, 1 high,
       2 medium, 3 low)
     - [0] enabled, [1] interrupts enabled, [15:8] coalescing count,
       [23:16] coalescing time

Interrupts are coalesced per MSI-X vector, over every CQ with interrupts
enabled that signals on it. A CQ with interrupts disabled posts its CQEs as
usual and they do not count toward its vector. The CQEs written on a vector
since its last request form one group, and the vector is requested when the
group holds ``count + 1`` CQEs or when the time limit runs out, whichever
comes first. Counted from the cycle in which a write response is taken at
the pins, ``msix_valid`` rises 5 cycles after the response of the CQE that
fills the count, or between ``(time - 1) x 256 + 6`` and ``time x 256 + 5``
cycles after the response of the group's first CQE when the time limit runs
out. A CQE that lowers the group's time to one that has already run out
counts like the CQE that fills the count. A time of 0 disables the time
limit. A request also waits until ``msix_ready`` has taken the requests
before it, and then rises 2 cycles after the last of them was taken. A write
response that is taken at the pins and then waits inside the block behind
another response is later by that wait.

When CQs with different settings share a vector, the group uses the smallest
count and the shortest nonzero time among the CQs of the CQEs in it. For
example, with CQ 1 at count 7 and no time limit and CQ 2 at count 1 and time
2, two CQEs of CQ 1 make no request, but one more of CQ 2 does, and a CQE of
CQ 2 starts a time limit of 2 for the whole group.

A CQE whose write response arrives in the cycle the request is taken, or the
cycle before, counts toward the next group. Writing word 3 of a CQ requests
at once any group that its CQEs started, so firmware changes a CQ's vector or
settings only while the CQ is disabled and then loses no interrupt.

Global settings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - enable
     - Commands are fetched only while set.
   * - stop_fetch
     - Stops every SQ fetch. Commands already fetched run to completion.
   * - arb_mode, arb_burst_log2, wrr_high, wrr_medium, wrr_low
     - Round robin or weighted round robin with urgent class, the burst
       (2^n SQEs, at most 8) and the class weights.
   * - mdts_log2
     - Largest transfer is 4 KiB x 2^n; 0 means no limit.
   * - index_base, index_log2_buckets
     - DRAM address and size (2^k buckets) of the fingerprint index.
   * - blk_table_base, blk_count
     - DRAM address of the block table and the number of flash blocks.
   * - ring_base, ring_entries
     - DRAM address and size of the free-block ring, at least blk_count + 1.
   * - admin_reserve, shared_slots, shared_tags, shared_bufs
     - Command slots kept for admin commands, and the sizes of the shared
       pools of slots, task tags and chunk buffers.

Metadata in card DRAM
---------------------

All entries are little-endian: byte 0 of a 64-byte line is bits [7:0]. Digests
are held as 256-bit values with the first SHA-256 output word H0 in bits
[255:224].

.. list-table::
   :header-rows: 1
   :widths: 18 27 55

   * - Region
     - Address
     - Entry
   * - Index bucket
     - index_base + bucket x 256
     - Four entries of one line each (at + 64 x slot): digest [255:0],
       block [295:256], domain [299:296], valid [300].
   * - Index overflow
     - index_base + 2^k x 256 + slot x 64
     - 64 entries in the bucket entry format, mirrored on chip.
   * - L2P
     - l2p_base + chunk x 8
     - block [39:0], state [41:40] (0 unmapped, 1 zero, 2 mapped).
   * - Block table
     - blk_table_base + block x 16
     - count [31:0], domain [35:32], index location kind [37:36]
       (0 none, 1 bucket, 2 overflow), bucket [67:38], slot [73:68].
   * - Free ring
     - ring_base + entry x 8
     - block [39:0].

A digest's two candidate buckets are ``digest[k-1:0]`` and
``digest[k+31:32]``. The free blocks are the ring entries from the head up to,
but not including, the tail. At rest the free blocks and the blocks with a
nonzero count partition the block space. Firmware fills the ring and the block
table before enabling the controller and loads the head and tail with the
ring-load register.

Each chunk of a namespace is either unmapped (reads return zeros), zero (reads
return zeros, no block) or mapped to a block. A block's count is the number of
L2P entries that name it, and every mapped chunk names a block of its own
namespace's domain.

I/O commands
------------

The block serves Read, Write (with FUA), Flush, Write Zeroes and Dataset
Management with the deallocate attribute, with PRP addressing and 4 KiB host
memory pages. Every command is split into tasks of one 4 KiB chunk (8 LBAs of
512 bytes, or one LBA of 4 KiB). Chunks are aligned in the namespace's LBA
space, so a 512-byte command that starts or ends inside a chunk touches only
some of its eight sectors.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Behaviour
   * - Write
     - Each chunk is hashed unless dedup is off. An all-zero chunk is recorded
       as zero and takes no block or index entry. A chunk whose (domain,
       digest) is in the index references the stored block (in verify mode
       only after the block compared equal). Any other chunk is written to a
       new block, which is entered in the index when dedup is on. A partial
       chunk (512-byte format) reads the old chunk, merges the new sectors in
       and is then handled as a whole chunk. FUA makes the data durable before
       the completion.
   * - Read
     - Returns the data of each chunk's sectors, zeros for an unmapped or zero
       chunk.
   * - Write Zeroes
     - A whole chunk becomes zero. A partial chunk is a partial write of zeros.
   * - Dataset Management
     - With the deallocate attribute, each whole chunk inside a range becomes
       unmapped. Partial chunks at the ends of a range are left unchanged.
       Without it the command completes with success and changes nothing.
       Every range is checked against the namespace size before any chunk is
       changed, and one range past the end fails the whole command with LBA
       Out of Range and no effect. Reading the range list never holds up task
       creation in other namespaces. A list given by an SGL is read whole
       before the check (see `Dataset Management over SGL`_).
   * - Flush
     - Completes after every write completed before the Flush was fetched is
       durable in flash.

A command completes once all of its chunks have finished. Its status is
Successful Completion when every chunk succeeded. When one chunk fails, the
command reports that chunk's status. When several fail, which of their
statuses the command reports is free.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Status
     - SCT/SC
     - When
   * - Successful Completion
     - 0/00h
     -
   * - Invalid Command Opcode
     - 0/01h
     - An opcode other than the five above.
   * - Invalid Field in Command
     - 0/02h
     - PSDT 11b, or PSDT other than 00b in a block built without SGLs, a
       fused command, or a Read or Write over MDTS.
   * - Data Transfer Error
     - 0/04h
     - A host AXI error response on the command's data or PRP list.
   * - Internal Error
     - 0/06h
     - A DRAM error response to a metadata access that the chunk needed.
   * - Invalid Namespace or Format
     - 0/0Bh
     - NSID 0, above 32 or of a disabled namespace.
   * - Invalid PRP Offset
     - 0/13h
     - PRP1 not dword aligned, or a PRP list entry with a nonzero offset.
   * - LBA Out of Range
     - 0/80h
     - SLBA + NLB past the namespace size, or a Dataset Management range
       (starting LBA plus length) past it.
   * - Capacity Exceeded
     - 0/81h
     - No free block for a chunk that needs one.
   * - Namespace Not Ready
     - 0/82h
     - The namespace's slot floor and shared cap are both 0, so it can never
       take a command slot. DNR is clear.
   * - Write Fault
     - 2/80h
     - A flash write failed three times. The block returns to the ring.
   * - Unrecovered Read Error
     - 2/81h
     - A flash read failed three times.

A command that fails its checks at fetch is completed at once and has no
effect. The checks are made in the order below, and the first one that fails
gives the status. The SGL1 checks apply only to a Read, Write or Dataset
Management with PSDT 01b or 10b in a block built with SGLs.

.. list-table::
   :header-rows: 1
   :widths: 8 57 35

   * - Order
     - Check
     - Status on failure
   * - 1
     - Opcode is one of the five above
     - Invalid Command Opcode
   * - 2
     - NSID names an enabled namespace (or is FFFFFFFFh in a Flush)
     - Invalid Namespace or Format
   * - 3
     - The namespace's slot floor or shared cap is not 0
     - Namespace Not Ready
   * - 4
     - FUSE is 00b and PSDT is accepted (see `SGL addressing`_)
     - Invalid Field in Command
   * - 5
     - The last LBA (SLBA + NLB) inside the namespace (Read, Write, Write
       Zeroes)
     - LBA Out of Range
   * - 6
     - Transfer within MDTS (Read, Write)
     - Invalid Field in Command
   * - 7
     - SGL1 subtype 0h and type 0h to 3h, and no Bit Bucket outside a Read
     - SGL Descriptor Type Invalid
   * - 8
     - SGL1 Data Block address and length, or Bit Bucket length, multiples of
       4
     - SGL Data Block Granularity Invalid
   * - 8
     - SGL1 Segment or Last Segment address a multiple of 8, length a nonzero
       multiple of 16
     - Invalid SGL Segment Descriptor
   * - 9
     - SGL1 Data Block or Bit Bucket at least as long as the transfer
     - Data SGL Length Invalid

For example, a Write whose SGL1 is a Bit Bucket and whose last LBA lies past
the end of the namespace fails with LBA Out of Range, and an 8 KiB Read whose
SGL1 is a Data Block of 4,094 bytes fails with SGL Data Block Granularity
Invalid, not Data SGL Length Invalid.

For errors found after fetch the chunks that did not fail take effect, and the
command's status reports the first failure.

SGL addressing
--------------

A Read, Write or Dataset Management command can describe its data with a
scatter-gather list instead of PRPs. The block builds this when the
configuration's ``Sgl`` field is 1, as both shipped configurations set it. A
block built with ``Sgl`` = 0 fails every command with PSDT other than 00b with
Invalid Field in Command, as release 1.0 does.

PSDT 01b and 10b select SGLs, and the block treats them alike. DPTR then holds
the first descriptor (SGL1): bytes 0 to 7 its address, bytes 8 to 11 its length
and byte 15 its identifier (type in bits 7:4, subtype in bits 3:0). MPTR is
never used, because the namespaces carry no metadata. Admin commands are not
affected, and firmware's admin data moves keep using PRPs.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Command
     - PSDT
   * - Read, Write, Dataset Management
     - 00b PRPs, 01b and 10b SGL. 11b fails with Invalid Field in Command.
   * - Flush, Write Zeroes
     - 00b, 01b and 10b are accepted and DPTR is ignored. 11b fails with
       Invalid Field in Command.

The command's transfer is laid along the Data Blocks and Bit Buckets of the list
in order. For Read and Write the transfer is (NLB + 1) times the LBA size, for
Dataset Management it is the range list, (NR + 1) times 16 bytes. Bytes that the
list describes beyond the transfer are ignored, and so are the descriptors
after the one that holds the transfer's last byte, which are never checked. A Bit Bucket, allowed in reads
only, takes its bytes of the transfer without writing them to the host. For
example, a 512-byte-format Write at SLBA 13 of 12 blocks (6,144 bytes) whose list
holds Data Blocks A of 1,020 bytes, B of 4 bytes and C of 5,120 bytes gives three
chunk tasks: chunk 1 (sectors 5 to 7) takes all of A and B and the first 512
bytes of C, chunk 2 takes the next 4,096 bytes of C and chunk 3 (sector 0)
takes the last 512 bytes of C.

Descriptors
~~~~~~~~~~~

Every descriptor must have subtype 0h (address). The accepted types are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Type
     - Use
   * - 0h Data Block
     - Address and length must be multiples of 4. Length 0 is skipped.
   * - 1h Bit Bucket
     - Reads only. The length must be a multiple of 4, and length 0 is
       skipped. The address is not used.
   * - 2h Segment
     - Points to the next segment of the list. Its address must be a multiple
       of 8 and its length a nonzero multiple of 16 (the segment holds length /
       16 descriptors).
   * - 3h Last Segment
     - As a Segment, and the segment it points to is the last one.

Inside a segment, a Segment or Last Segment descriptor must be the segment's
last descriptor. A segment whose last descriptor is a Data Block or a Bit
Bucket ends the list there. The last segment, and SGL1 when it is a Data Block
or a Bit Bucket, holds no Segment or Last Segment descriptor.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Rule broken
     - SCT/SC
     - Status
   * - Subtype other than 0h, or type above 3h
     - 0/11h
     - SGL Descriptor Type Invalid
   * - Bit Bucket in a Write or in a Dataset Management range list
     - 0/11h
     - SGL Descriptor Type Invalid
   * - Data Block address or length, or Bit Bucket length, not a multiple of 4
     - 0/1Eh
     - SGL Data Block Granularity Invalid
   * - Segment or Last Segment address not a multiple of 8, or length 0 or not
       a multiple of 16, or such a descriptor that is not the last of its
       segment, or inside the last segment
     - 0/0Dh
     - Invalid SGL Segment Descriptor
   * - Data Blocks and Bit Buckets describe fewer bytes than the transfer
     - 0/0Fh
     - Data SGL Length Invalid
   * - More descriptors read than the walk's bound (below)
     - 0/0Eh
     - Invalid Number of SGL Descriptors
   * - Host AXI error response on a list read
     - 0/04h
     - Data Transfer Error

When the next descriptor a walk needs breaks several rules, the status is
the first of: the list has ended before the transfer (Data SGL Length Invalid),
the bound is reached (Invalid Number of SGL Descriptors), the beat holding the
descriptor had an AXI error (Data Transfer Error), then the type, granularity
and segment rules in the order of the table. An AXI error on a beat that holds
no descriptor the walk needs is ignored.

Where an error is found
~~~~~~~~~~~~~~~~~~~~~~~

A command's list is read in up to three places, and the effect of an error
depends on where it is found.

- At fetch, PSDT and SGL1 itself are checked with the command's other checks
  (see the status table of `I/O commands`_). This includes an SGL1 Data Block
  or Bit Bucket shorter than the transfer. A command that fails here completes
  at once and has no effect.
- When the command is split into chunk tasks, the block walks the list to find
  where each task's data starts, and on to the descriptor that holds the
  transfer's last byte. A command of one chunk needs no walk. An error found
  by this walk ends the command: the tasks created before the error run to
  completion, no further task is created, and the command reports the error
  (or the status of one of its failed tasks, as for any command with several
  failures). An error in the last chunk's bytes is found after every task was
  created, so all of them run.
- When a task moves its data, the block reads the list again from the task's
  start to find its host pieces. An error found now fails that task with the
  error's status, as a host error on a PRP list does. The command's other
  tasks run to completion. For a command of several chunks this finds only
  errors that the first walk did not meet, such as a list read error or a
  list the host changed.

So an error past SGL1 can leave part of a write in place, just as a host error
on a PRP list can. A Dataset Management range list is the exception, because
it is read whole before any task exists (see `Dataset Management over SGL`_).

The walk at task creation reads at most floor(T / 2) + 16 descriptors for a
transfer of T bytes, and the walk of one task at data time at most 2,064.
Reading one descriptor more fails with Invalid Number of SGL Descriptors.
Every descriptor taken from a list counts, zero-length ones and Segment
descriptors included, and SGL1 does not. So a list that loops, or that never
consumes a byte, always ends with this status.

List reads
~~~~~~~~~~

List reads are whole, aligned 64-byte beats, so a read can cover up to 48
bytes before a segment's first descriptor or after its last one. The block
uses only the descriptors of the segment. The list of a Read or Write is read
at least twice, once at task creation (unless the command has one chunk) and
once per task at data time. A Dataset Management range list is read once.

A command's CQE is written only after every list read issued for the command
has returned, because the host may free the list once it sees the CQE. List
reads in flight hold the idle flag low.

When the host changes a list while its command is in flight, the data moved for
that command, in its own host pieces and its own chunks, is undefined, and the
command may fail with one of the statuses above. It never hangs, and no other
command's data or host memory outside the pieces named by either version of the
list is touched. A Dataset Management command over SGL deallocates the ranges
as it read them, and a range changed during that read can mix bytes of both
versions.

Firmware reports SGL support in the SGLS field of Identify Controller with the
value given in the register header (see the register document).

Dataset Management over SGL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A Dataset Management command with the deallocate attribute and PSDT 01b or
10b has its whole range list, (NR + 1) times 16 bytes, read from the host
before any of its ranges is checked or any chunk changes. The list may be
laid over Data Blocks, Segments and a Last Segment in any way the descriptor
rules allow, and a range may be split across Data Blocks at any dword. The
descriptors are read as for one task at data time, so the bound is 2,064
descriptors.

The command then behaves as over PRPs. Every range is checked against the
namespace size, one range past the end fails the command with LBA Out of
Range, and otherwise each whole chunk of every range becomes unmapped.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Found while the list is read or checked
     - Outcome
   * - A descriptor rule broken, the bound reached, or the list shorter
       than the ranges
     - The status of that rule (see `Descriptors`_), no effect
   * - Host AXI error response on a descriptor read or on the range bytes
     - Data Transfer Error, no effect
   * - A range past the end of the namespace (and no error above)
     - LBA Out of Range, no effect

Since the ranges are checked only after the list has been read whole, a list
error wins over a range past the end, and a descriptor error wins over an AXI
error on range bytes before it. None of these outcomes has any effect,
because no task exists yet when they are found. Every read of the
list, descriptors and range bytes alike, has returned before the command's
CQE is written.

While its list is held, the command takes one chunk buffer of its namespace,
counted against the namespace's buffer floor and the shared pool like a
write's. The buffer is taken when the command reaches the head of its
namespace's queue and returned when the command's last range has been used
or it ends with an error. A namespace that has no buffer to give waits, as it
does for a write. A slow list holds up only its own namespace's commands.
Commands of other namespaces, their Dataset Management commands over PRPs or
SGLs included, go on.

Without the deallocate attribute the command reads no list and completes
with success, as over PRPs.

Requests that meet
------------------

These rules give the outcome wherever two requests meet on one address or
resource. Where a rule says the order is free, either order is a correct
outcome.

Same chunk of a namespace
~~~~~~~~~~~~~~~~~~~~~~~~~

Chunks of one namespace are ordered by the order in which the block created
their tasks, which is the order of dispatch, and within a command the order of
its chunks. Commands from different SQs reach dispatch in the order in which
their SQEs arrive from the host.

- Writes, Write Zeroes and deallocates of one chunk take effect in task order.
  The last of them is the chunk's final content.
- A read returns the content left by the newest write, Write Zeroes or
  deallocate of that chunk whose task was created before the read's task. A
  read therefore sees every write that completed before the read was
  submitted, and may see a write that was still in flight then.
- Reads of one chunk do not wait for each other.
- A partial write merges its sectors into the content left by all older tasks
  of the chunk.

Same content
~~~~~~~~~~~~

- In one domain, at most one block is indexed for each digest. Two writes with
  the same content that are hashed at the same time never create two indexed
  blocks: the second waits for the first to finish its index update and then
  references the first's block.
- A hit increments the block's count before the old block of the target chunk
  is decremented, so rewriting a chunk with its own content when its block's
  count is 1 keeps the block (the count goes to 2 and back to 1).
- A hit on a block whose count is 0 (being freed) or at 2^32 - 1 (saturated)
  stores the chunk as a new block, which replaces the digest's index entry.
- A deallocate that drops a block's count to 0 frees it and deletes its index
  entry, unless the entry was replaced meanwhile. A write of the same content
  that races it either references the block before its count reaches 0, in
  which case the block stays, or finds it dying and stores a new block. Which
  of the two happens is free.
- In verify mode a mismatch or a failed read of the stored block stores the
  chunk as a new block that is not indexed.

Queues and resources
~~~~~~~~~~~~~~~~~~~~

- The admin SQ is served before every I/O SQ. Among I/O SQs the arbitration is
  round robin, or weighted round robin with the urgent class strictly first.
  An eligible SQ is granted within a bound of one round over the other
  eligible SQs.
- The namespace dispatcher, the SHA farm's dispatcher and the back end's
  command scheduler run deficit round robin. The quantum is the weight (a
  weight of 0 counts as 1), in 4 KiB units for the namespace dispatcher, in
  chunks for the SHA farm and in commands for the back end. The SHA farm and
  the back end pick a domain first and then a namespace of that domain. A
  namespace or domain that is eligible and has work waiting sees at most one
  quantum of every other eligible namespace or domain for each quantum it
  needs before it is served. In the back end a domain is eligible only while
  it has credit left. A namespace that loses eligibility during its turn
  gives up the rest of its deficit.
- An SQ is fetched only while its CQ has room for every command fetched for
  that CQ, over all SQs that use it, whose CQE the host has not consumed. A
  full CQ therefore holds only its own completions.
- The order of CQEs in one CQ is free among commands that are in flight
  together. A command's CQE reports the SQ head as of the time the CQE is
  written.
- A namespace whose floor of slots, tags or buffers is unused never waits
  behind another namespace for them.
- Host data moves of one namespace keep the order of their DMA requests, and
  the order between namespaces is free. The order in which the tasks of one
  namespace make their DMA requests is free. DMA requests are resolved in
  arrival order, and a request waits there only while PRP list entries of its
  own or of earlier requests are read. The resolved PRP tasks of each
  direction (host writes of a Read's data or of zeros, and host reads of a
  Write's data) are then started one at a time in round robin over the
  namespaces that have tasks of that direction waiting. A write task starts
  with its first W beat and a read task with its first read address. Once a
  task is resolved and the earlier tasks of its namespace in the same
  direction have started, it waits for at most one task of every other
  namespace with tasks of that direction waiting, plus at most three tasks
  already on their way. With SGL built, the write bursts of PRP and SGL tasks
  alternate whenever both are waiting, so a burst waits for at most one burst
  of the other kind.
- A command of a namespace whose slot floor and shared cap are both 0, or of
  an unknown namespace, takes a slot of the shared pool outside every
  namespace cap and completes at once with its error status. In the first
  case that is Namespace Not Ready, unless the opcode or namespace check has
  already failed, and it ranks ahead of the field, range and MDTS checks. The
  slot is freed when the CQE has been written.
  While the shared pool is full the SQ waits, as for any SQE that finds no
  slot, until a shared slot is freed. The admin reserve is not used for it.
- An error response on any beat of an SQE fetch drops every SQE of that
  burst, including those of beats before the error.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - Host AXI error on an SQE fetch
     - The SQEs of the burst are dropped and the SQ's head does not pass
       them. Controller Fatal Status is set and a firmware event is raised.
       While CSTS.CFS is set no SQ is fetched. Commands already fetched run
       to completion.
   * - Host AXI error on a CQE write
     - The CQE is lost and no MSI-X request is made for it. The CQ's tail
       still moves past the lost entry. The command's slot is freed.
       Controller Fatal Status and a firmware event.
   * - Host AXI error on data or a PRP list
     - Data Transfer Error for the command.
   * - DRAM error response to a metadata read or write that a task needs
     - The task completes with Internal Error (0/06h). It uses none of the
       data of the failed access: a failed lookup is neither a hit nor a
       miss, a failed L2P lookup returns no data to the host, and no count
       is changed on the basis of a failed read. A count that the task had
       already taken (pin or allocate) is left in place, so a block can leak
       but is never freed while referenced. A chunk whose L2P update failed
       keeps its old entry. A chunk whose L2P update succeeded and whose
       later decrement failed has its new content, and the old block's count
       stays one too high. The task still leaves its hazard chain and
       releases its digest in turn, so every other task continues.
       Controller Fatal Status and the dram_error event follow.
   * - DRAM error response to a line write-back
     - The line's update is lost in DRAM, so the counts, ring entries or L2P
       entries in that line may be older than the cache had them, and a count
       there may be too low. Controller Fatal Status and the dram_error event.
       A FUA write or a Flush whose write-back meets the error completes with
       Internal Error.
   * - Flash media error
     - Two retries, then Write Fault or Unrecovered Read Error.
   * - Index buckets and overflow store full
     - The chunk is stored unindexed and the table-full event is raised.
   * - Doorbell to a missing or disabled queue, or past its size
     - The write is ignored and a firmware event is raised.

After a DRAM error the block table counts, the free ring and the index are no
longer trusted. Firmware stops fetch, waits for idle and rebuilds them from the
L2P tables, which stay exact for every chunk whose command completed without
error and whose L2P line was not lost by a failed write-back. A read error
leaves counts too high, never too low. Only a failed write-back can leave a
count too low, so firmware must not let the block allocate again before the
rebuild after such an error (fetch stays stopped while CSTS.CFS is set).

Durability
----------

A write's completion means its data is in flash. With FUA, or for every write
completed before a Flush, the completion also means that the chunk's L2P entry
has been written back to card DRAM, so that firmware can rebuild counts and the
free ring from the L2P tables after a power loss. Without FUA or Flush, the
L2P entry may still be a dirty line in the metadata cache.

- A FUA write completes only after the flash back end has its data and the
  DRAM write response has returned for every L2P line that the command
  changed.
- A Flush completes only after every L2P line changed by a write that
  completed before the Flush was submitted has been written back and
  acknowledged by DRAM, and after the back-end flush. Lines dirtied later may
  be written back too.
- Other commands, in the flushing namespace and in every other one, keep
  flowing while a Flush is pending, and several Flushes may be in flight at
  once.
- A DRAM error response to one of these write-backs completes the FUA write or
  the Flush with Internal Error (0/06h).

Constant-time completion
------------------------

A write to a namespace with const_time set completes no sooner for being a
duplicate. Unique and duplicate chunks take the same steps up to their
digest, so the block measures each chunk's span from its digest to its commit
and holds the chunk's result by the difference between the slowest class and
its own. Per domain it keeps a running mean of that span for each of three
classes:

- unique chunks, which were written to a new block,
- duplicates that found their block at once,
- duplicates that waited for another task's index update on the same content.

Waiting duplicates have a mean of their own, so that a burst of identical
chunks does not pull the hold of plain duplicates toward zero.

Each mean is exponential with weight 1/64 and is kept to 1/64 of a cycle. A
chunk of span ``s`` moves its class's mean ``m`` (held as ``M = 64 m``) to
``M - floor(M / 64) + s``. The mean in cycles is ``floor(M / 64)``. Writing a
seed register sets ``M`` to 64 times the seed, and firmware writes the three
seeds of a domain before it enables the mode on a namespace of the domain.
After reset every mean is 0, so nothing is held until seeds or spans raise
one class above another.

A chunk is measured and may be held when its command was dispatched with
const_time set, the chunk has one of the three classes and it succeeded.
All-zero chunks, reads, deallocates, flushes, chunks of a namespace with dedup
off and failed chunks have no class. They are neither measured nor held.

The hold of a class is the slowest of the three means of its domain minus the
class's own mean, so the slowest class is never held. A chunk whose class has
a nonzero hold when its result arrives is held until the time since its
arrival reaches the hold of its class. The hold is read while the chunk
waits, so a change of the means during the wait changes it. For example, with
means of 320 cycles for unique chunks, 100 for duplicates and 500 for waiting
duplicates, a unique chunk is held about 180 cycles and a plain duplicate
about 400, and all three classes then complete about 500 cycles after their
digests on average.

A held result keeps its command slot, and the command completes when its last
chunk is released. Held results wait in one queue per domain and class, in
arrival order. All results of a queue share one hold at any moment, so a
result never waits for a result of another domain or class, and the results
of other commands, domains and CQs pass while it is held. The results that
come due in one cycle leave one per cycle, and a queue releases at most one
result every three cycles.

The held results of all queues share one store of as many entries as there
are task tags (256 in the full configuration, 64 in the layout
configuration). Each domain may keep at most its share of the store in held
results, which firmware sets in DOM_CT_SHARE. Every share resets to a
sixteenth of the store (16 and 4 entries), so the reset shares of the 16
domains add up to the store exactly. Firmware may raise a share as long as
the shares of all domains add up to at most the store size. Only then is
every domain sure of its share, because the store cannot fill.

When a result that has to be held arrives for a domain that already holds its
share, or while the store is full, the block releases the domain's own oldest
held result at once, before its hold has run out, and puts the new result in
the store in its place. The oldest result is the one that arrived first among
the domain's three class queues. The store can only be full when firmware
oversubscribed the shares. If the domain holds nothing, because its share is
0 or because the store is full of other domains' results, the new result
itself passes without a hold. The result released in either case is an early
release. Every release made this way counts as early, even for a result
whose hold ran out while it waited for its turn at the output. For example,
with the reset shares of the full configuration, a domain that holds 16
results and receives a 17th to hold releases its oldest and keeps 16, and
with share 0 every result of the domain that would be held passes at once.

A result that has to be held never waits at the input for room in the store,
so a domain that holds long or often delays only its own results. The results
behind it, whether of other domains, of other classes or needing no hold,
pass on the next cycles. Results are never dropped or duplicated, each queue
keeps its arrival order, and a command still completes when its last chunk
is released.

An early release leaves through the output like a result that needs no hold,
and it follows these rate limits:

- a release that is due and an early release or passing result take turns at
  the output when both wait, one each cycle,
- after a queue releases a result it takes one cycle to bring its next
  result forward, and an early release of the queue's domain waits for it,
- the block picks the oldest result a cycle before it releases it, so an
  early release leaves the output one cycle later than a passing result
  would, and a domain releases at most one held result early every two
  cycles,
- the result that caused the early release waits at the input until the
  output takes the released result, as a passing result does.

Every early release counts in chunk_held and adds the cycles it waited to
held_cycles like any released result, where a result that passed without a
hold adds 0. It also counts in the ct_early statistic and in the domain's
DOM_CT_EARLY register and raises the ct_early event.

The mode is sampled per command at dispatch. A namespace may switch it on or
off with writes in flight, and each command keeps the mode it was dispatched
with, so a command dispatched before the switch is measured and held as before
and one dispatched after it as after. A domain's means are shared by all its
namespaces and keep their values when the mode is turned off.

The statistics count every released chunk (chunk_held) and add up the cycles
each was held (held_cycles), so the mean hold over all domains is one divided
by the other.

Firmware procedures
-------------------

Start-up
~~~~~~~~

After reset firmware writes the global, namespace and domain tables, clears
the whole index region (buckets and the 64 overflow lines) on a first start,
fills the block table and free ring in DRAM, loads the ring head and tail, creates the
admin queue pair from AQA, ASQ and ACQ (which it reads through the management
port) and sets the global enable when the host sets CC.EN. It then sets
CSTS.RDY.

Stopping and idle
~~~~~~~~~~~~~~~~~

Firmware can stop fetch globally or per SQ. Commands already fetched run to
completion. The idle flag is set when no I/O command slot, task, host transfer
or cache miss is outstanding. Admin commands held by firmware, such as an
Asynchronous Event Request, do not count, and firmware can release such a
command without a CQE through the mailbox.

- Delete I/O SQ completes after the SQ's outstanding count reads zero.
- After CC.EN is cleared, firmware stops fetch, waits for idle, releases held
  admin commands, disables the queues and clears CSTS.RDY.
- Shutdown is reported complete after idle and a cache clean.

Planned reset
~~~~~~~~~~~~~

Firmware stops fetch, waits for idle, cleans the cache and reads the ring head
and tail. After the reset it loads the same head and tail with the ring-load
register before enabling the controller. The index overflow store is mirrored
in DRAM, and the block reloads it whenever the controller is enabled.

Compression and the extent store
--------------------------------

Compression is specified here ahead of its RTL and is not built in this
revision. A block of this revision reads 0 in the compress bit of the
build-options register, ignores the compress bit of a namespace and uses the
released DRAM layouts above. Everything in this section describes the block as
it will be once the compression farm (cbg_lz4), the decoders and the extent
store are built.

Extents
~~~~~~~

With compression, the unit of storage is an extent: 1 to 8 consecutive
512-byte sectors inside one 4 KiB flash block, named by (block, slot). A
block holds up to four extents in slots 0 to 3, and an extent never crosses a
block. A chunk that is stored raw is slot 0 of a block of its own and fills
it. A chunk that compresses to at most 3,584 bytes (7 sectors) is stored
compressed, and compressed extents are packed into their domain's open block.
Each domain has at most one open block. A block is open while extents are
still being packed into it and closed afterwards, and a closed block never
takes another extent.

Reference counts are now kept per extent. An extent's count is the number
of L2P entries that name its (block, slot), saturating at 2^32 - 1 as
before. Each slot also has a live bit. It is set when the slot is
allocated and cleared only after the extent has been freed, which is after its
index entry is deleted. A block goes back to the free ring when it is closed
and none of its slots is live. A slot is never used twice while its block is
allocated, so a (block, slot) names new data only after its block has passed
through the ring.

For example, domain 2 has block 100 open with a fill pointer of 6, holding a
2-sector extent in slot 0 and a 4-sector extent in slot 1. A chunk that
compresses to 1,500 bytes needs 3 sectors, which do not fit, so block 100 is
closed with 2 sectors left empty and the chunk goes to slot 0 of a new open
block taken from the ring. A chunk of 400 bytes would have gone to slot 2 of
block 100, at sector 6.

Compress mode
~~~~~~~~~~~~~

A namespace compresses when its ``compress`` bit is set. The bit may change at
any time and is sampled per command at dispatch, like the dedup, verify and
constant-time bits. Every chunk of a compressing command that is stored as
new data is compressed in the LZ4 block format (no frame, no checksum) before
its space is allocated. That covers an index miss, dedup off, a failed pin and
a verify mismatch. The input is always the whole 4,096-byte chunk, since a
partial chunk is merged first. A result of at most 3,584 bytes is stored
compressed, with its exact length in bytes, and anything larger is stored raw.
Compression never fails a command.

Hashing and the index see only the uncompressed chunk. A duplicate
references whatever is stored for its digest, compressed or raw, whatever
its own namespace's mode, so every read path handles both forms. All-zero
chunks are still recorded as zero and take no extent.

A compressed extent takes ``ceil(length / 512)`` sectors, where ``length`` is
its exact stored length (1 to 3,584). A raw extent takes 8 sectors.

Flash commands
~~~~~~~~~~~~~~

Two command fields give the sectors of the block that a read or write
covers. A command for a whole block carries 0 and 8, so a back end that only
serves whole blocks sees the released interface.

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Field
     - Width
     - Meaning
   * - ``flash_cmd_first``
     - 3
     - First sector of the extent in the block, 0 to 7.
   * - ``flash_cmd_count``
     - 4
     - Number of sectors, 1 to 8, with ``first + count`` at most 8.

A write carries 8 beats per sector, so ``8 x count`` beats, with
``flash_wr_tlast`` on the last one, and a read returns as many beats. Beat
``j`` of a command holds bytes ``512 x first + 64 j`` to ``512 x first + 64 j
+ 63`` of the block. A write of a compressed extent carries the LZ4 stream
from its first byte, and the bytes after the exact length up to the end of the
last sector are written as zeros. The back end must accept writes to
disjoint sectors of one block in any order, and flush and FUA keep their
meaning per command.

Metadata in card DRAM with extents
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block table grows to one 64-byte line per block, at ``blk_table_base +
block x 64``. The line holds the block's header and four slots of 112 bits.
Slot ``i`` starts at bit ``b = 64 + 112 i``, so at bits 64, 176, 288 and 400.

.. list-table:: Block line
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Bits
     - Meaning
   * - domain
     - [3:0]
     - Dedup domain of the block.
   * - open
     - [4]
     - 1 while the block is its domain's open block, 0 once it is closed.
   * - fill
     - [11:8]
     - Sectors handed out so far, 0 to 8. The next extent starts here.
   * - slots used
     - [14:12]
     - Slots handed out so far, 0 to 4. The next extent takes this slot.
   * - live mask
     - [19:16]
     - Bit ``i`` is the live bit of slot ``i``.
   * - count
     - [b+31:b]
     - Reference count of slot ``i``.
   * - location kind
     - [b+33:b+32]
     - Index location of the extent: 0 none, 1 bucket, 2 overflow.
   * - bucket
     - [b+63:b+34]
     - Bucket of the index entry.
   * - index slot
     - [b+69:b+64]
     - Entry within the bucket (0 to 3), or overflow slot (0 to 63).
   * - first sector
     - [b+74:b+72]
     - First sector of the extent.
   * - compressed
     - [b+75]
     - 1 for a compressed extent, 0 for a raw one.
   * - length
     - [b+87:b+76]
     - Exact stored length in bytes of a compressed extent, 0 for a raw one.

Bits 63:20 of the header and bits ``b+111:b+88`` of each slot are reserved
and written as 0. A raw block has slot 0 with first sector 0, compressed 0
and length 0, and its fill pointer and slots used are 8 and 1.

The L2P entry and the index entry carry the same location, so neither a read
nor a duplicate's commit needs the block line to find its data.

.. list-table:: L2P entry (8 bytes)
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Bits
     - Meaning
   * - block
     - [39:0]
     - Block number.
   * - state
     - [41:40]
     - 0 unmapped, 1 zero, 2 mapped.
   * - slot
     - [43:42]
     - Slot of the extent.
   * - first sector
     - [46:44]
     - First sector of the extent.
   * - compressed
     - [47]
     - 1 for a compressed extent.
   * - length
     - [59:48]
     - Exact stored length of a compressed extent, 0 for a raw one.

The entry uses 60 of its 64 bits (40 + 2 + 2 + 3 + 1 + 12), and bits 63:60
are reserved. A raw extent has bits 59:42 at 0, so its L2P entry is the
released one.

The index entry keeps its released fields (digest [255:0], block [295:256],
domain [299:296], valid [300]) and gains the rest of the location: slot
[302:301], first sector [305:303], compressed [306] and length [318:307].
Bits 511:319 are reserved.

Allocation and close
~~~~~~~~~~~~~~~~~~~~

A chunk is allocated space after it has been compressed, with its sector
count:

1. A raw chunk (8 sectors) takes the block at the ring head. Its line is
   written closed, with slot 0 live and a count of 1. The domain's open block
   is not touched.
2. A compressed chunk of ``n`` sectors goes into its domain's open block if
   that block has used fewer than four slots and its fill pointer plus ``n``
   is at most 8. It takes the next slot, starts at the fill pointer, gets a
   count of 1, and the fill pointer moves up by ``n``.
3. Otherwise the open block is closed and a new block is taken from the ring
   head and opened, and the chunk goes to its slot 0.

A close writes the block's line with ``open`` cleared and adds the sectors
after its fill pointer to the sectors_empty statistic. If none of the block's
slots is live, the close also pushes it to the free ring. An allocation that
needs a new block while the ring is empty fails the chunk with Capacity
Exceeded. In step 3 the close comes before the ring is read, so the open block
stays closed even when the chunk fails. If that close pushed the block, the
ring is no longer empty and the same block serves the allocation.

Firmware can ask the block to close every open block by writing the
BLK_CLOSE register. The block then closes the open block of each domain in
turn, and sets the close_done event once the last of these line writes has
been answered by the metadata cache. Allocations go on meanwhile, so a
domain whose block was closed may open a new one at its next compressed
chunk. Firmware therefore stops fetch and waits for idle before the close
whenever it needs every block closed, which it does before a planned reset
and before it checks the DRAM image.

Freeing
~~~~~~~

When a decrement takes an extent's count to zero, the chunk task frees the
extent in this order:

1. It reads the index entry at the extent's index location, if it has one.
2. If that entry names the extent's (block, slot), the task takes ownership
   of the digest, deletes the entry if it still names that (block, slot), and
   releases the digest.
3. For a compressed extent it then clears the slot's live bit, and if the
   block is closed and no slot is live any more, it pushes the block to the
   free ring. For a raw extent it pushes the block without writing its line.

Every change to a block line is a read-modify-write under that line's lock,
so a close and the clearing of a live bit take effect in one order or the
other, never interleaved.

A write that fails after its two retries gives back its extent. The slot's
count drops to 0 and its live bit is cleared, and the block goes to the ring
if it is closed and no slot is live any more. Its sectors stay unused until
the block has been freed. For a raw extent this pushes the block, as the
released design does.

Requests that meet on one block or extent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These outcomes add to `Requests that meet`_.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests
     - Outcome
   * - Two allocations into one open block
     - They take effect in the order the map unit accepts them. Each gets
       its own slot and its own sectors. The second closes the block and
       opens a new one if the first left no room for it.
   * - A close (by an allocation or by BLK_CLOSE) and the free of the
       block's last live extent
     - Either order. The block is pushed to the ring exactly once, by
       whichever comes second: a close that finds no live slot, or the
       clearing of the last live bit of a closed block. A block with a live
       slot is never pushed, so the index never names an extent of a block on
       the ring.
   * - A pin and the close of the pinned extent's block
     - The close changes no count, so the pin succeeds or fails as it would
       without the close.
   * - A pin on an extent whose count has fallen to 0
     - The pin fails. The chunk is compressed and stored as a new extent,
       which may land in the same open block, and its upsert replaces the
       digest's index entry. The free of the old extent then finds that the
       entry names another (block, slot) and deletes nothing.
   * - A write failure of a packed extent
     - The chunk fails with Write Fault. Only its own slot is given back.
       The other extents of the block keep their data and counts, and an
       open block stays open.
   * - A decoder error and other requests for the same extent
     - The error ends only the request that read the extent. The extent,
       its count and its index entry are unchanged.
   * - A reset with open blocks
     - The open blocks of the chip are forgotten and their lines still show
       ``open``. Firmware closes them when it rebuilds the metadata, as
       described under `Resets with compression`_.
   * - A change of compress mode with commands in flight
     - Each command keeps the mode it was dispatched with.

Decoder errors
~~~~~~~~~~~~~~

A compressed extent is decoded with its exact length. The stream is
malformed when a match offset is 0 or points before the first byte produced,
when the output would pass 4,096 bytes, when a sequence reads past the exact
length, when the input ends at the exact length with fewer than 4,096 bytes
produced, or when 4,096 bytes have been produced before the input reaches the
exact length. Each malformed stream counts in the decoder_error statistic.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Outcome of a malformed stream
   * - Read
     - The chunk fails with Unrecovered Read Error (2/81h). None of its data
       is written to the host.
   * - Merge read of a partial write
     - The write's chunk fails with Unrecovered Read Error and keeps its old
       content.
   * - Verify read
     - Counts as a mismatch (verify_mismatch and decoder_error). The chunk
       is stored as new data that is not indexed.

A media error on a compressed extent is retried as for any flash read.

Constant-time completion with compression
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

How long compression takes depends on the content, and so does a decode.
Without care, a tenant could write its own unique chunks with a compression
time far from that of a probe chunk, which drags its domain's unique mean
away from the probe, and then tell from one write of the probe whether it
was a duplicate. With compression the block therefore keeps these rules for
commands dispatched with const_time set:

- The compression of a chunk is answered a fixed number of cycles after an
  engine took it, whether it compressed or not. The number is the engine's
  worst case and is given in the document of the compression unit.
- A verify read of a compressed extent is answered 1,312 cycles after a
  decoder took the extent, whatever the decode took, and also when the
  stream was malformed.
- The running means and the hold queues are kept per domain and compress
  mode, so each domain has six means (three classes in each mode). The mode
  of a chunk is the compress bit its command was dispatched with. The means
  of compressing commands are seeded from the compression domain table.
- The hold store has twice as many entries as there are task tags (512 in the
  full configuration, 128 in the layout configuration), and every
  DOM_CT_SHARE resets to a sixteenth of it (32 and 8 entries).

The rules of `Constant-time completion`_ hold otherwise as they stand. Note
that the flash transfer of an extent still takes 8 cycles per sector, so a
chunk's span depends on its stored size by at most 56 cycles. We leave this
in, because unique and duplicate chunks of one content move the same number
of sectors, and the constant-time tests with compression measure it.

Statistics with compression
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five statistics are added (offsets in the register document):

- chunk_compressed counts chunks stored as compressed extents,
- chunk_raw counts chunks of compressing commands stored raw because their
  result was over 3,584 bytes,
- stored_bytes adds the stored length of every extent written without
  error, which is the exact length of a compressed extent and 4,096 for a
  raw one,
- sectors_empty adds the sectors left empty after the fill pointer when a
  block is closed,
- decoder_error counts malformed streams.

The compression ratio of a period is then 4,096 times the chunks stored over
stored_bytes, and the packing loss is sectors_empty.

Resets with compression
~~~~~~~~~~~~~~~~~~~~~~~

The open block of each domain is kept on chip and mirrored in its line, and
a reset forgets it. Before a planned reset firmware stops fetch, waits for
idle, writes BLK_CLOSE and waits for close_done, and then cleans the cache and
reads the ring head and tail as before. After the reset no domain has an open
block, and the first compressed chunk of each domain opens one.

After an unplanned reset, firmware rebuilds the metadata from the L2P tables.
It sets each slot's count to the number of L2P entries that name its (block,
slot), sets the live bit of exactly the slots whose count is not 0, deletes
the index entries whose extent has a count of 0, and writes every block line
closed, including those that show ``open``. It then puts every block with no
live slot on the free ring. The sectors after the fill pointer of a block
that was open stay unused until the block is freed.

Checks of the DRAM image
~~~~~~~~~~~~~~~~~~~~~~~~

After every open block has been closed, the DRAM image must meet these
checks, which replace the released count and partition checks:

- Every block is either on the free ring or closed with at least one live
  slot.
- No two live slots of a block overlap, and every live slot lies below the
  fill pointer.
- A slot is live exactly when its count is not 0, and its count equals the
  number of L2P entries that name its (block, slot).
- Every L2P entry and index entry that names an extent carries the first
  sector, compressed bit and length of that extent's slot.
- Every index entry names a live slot, so none names an extent of a block
  on the free ring.
- Every stored compressed extent decodes with LZ4_decompress_safe over its
  exact length to the chunk that was written.
