Registers
=========

The block has two register slaves, both AXI4-Lite with 16-bit byte
addresses and 32-bit data. The host sees the NVMe controller registers and
doorbells on BAR0. Firmware on the management processor sees the management
CSR, which holds every configuration table, the mailbox, the status and event
registers and the statistics. Offsets are also listed in ``sw/cbg_regs.h``
for firmware and in the package ``cbg_regs_pkg`` for the RTL, and a unit test
compares the two.

Both slaves answer every access with OKAY. A read of an address that is not
listed returns 0 and a write to it is ignored, as is a write to a read-only
register. Byte strobes are ignored, so every write stores the whole register.
Reads take two cycles. A write is taken once its address and data are both
valid and the write response slot is free, so with ``bready`` held high the
host can write a doorbell every cycle. Every register resets to 0 unless the
tables say otherwise, and in particular ``glb_cfg.enable`` is 0 after reset.

BAR0
----

The layout follows NVMe 2.0 with a doorbell stride of 4 bytes. We keep the
NVMe registers that matter to a PCIe function with MSI-X only, and firmware
runs the controller state machine through the management CSR.

=============  ==========  ======  ==============================================================
Offset         Register    Access  Contents
=============  ==========  ======  ==============================================================
0x0000         CAP low     RO      0x1401FFFF: MQES = 0xFFFF, CQR = 1, AMS = 0, TO = 0x14 (10 s)
0x0004         CAP high    RO      0x00000020: DSTRD = 0, NSSRS = 0, CSS.NVM = 1,
                                   MPSMIN = MPSMAX = 0 (4 KiB pages)
0x0008         VS          RO      0x00020000 (NVMe 2.0)
0x000C         INTMS       WO      accepted and ignored because interrupts are MSI-X, reads 0
0x0010         INTMC       WO      accepted and ignored, reads 0
0x0014         CC          RW      stored as written. Every write sets event CcWritten
0x001C         CSTS        RO      RDY (bit 0), CFS (bit 1) and SHST (bits 3:2) from the CSR
0x0024         AQA         RW      stored for firmware
0x0028/0x002C  ASQ         RW      stored for firmware, low and high dword
0x0030/0x0034  ACQ         RW      stored for firmware, low and high dword
0x1000 + 8y    SQyTDBL     WO      bits 15:0 go out as ``sq_db`` {y, value}, for y < NumQueues
0x1004 + 8y    CQyHDBL     WO      bits 15:0 go out as ``cq_db`` {y, value}, for y < NumQueues
=============  ==========  ======  ==============================================================

A doorbell write leaves as a one-cycle pulse on the cycle after the write is
taken. The controller registers do not check the value. The queue's owner
(``cbg_sq_fetch`` for SQ tails, ``cbg_cq_post`` for CQ heads) drops a
doorbell to a disabled queue or past the queue's size and raises the
matching bad-doorbell event. Doorbells of queues at or past NumQueues (129 in
both configurations) are ignored like any unmapped address.

Management CSR map
------------------

================  ===============================================================
Range             Contents
================  ===============================================================
0x0000 - 0x004F   identification and global configuration
0x0080 - 0x00E3   status, controls, events and the NVMe register shadows
0x0100 - 0x01FF   mailbox
0x0200 - 0x0277   statistics, 15 counters of 8 bytes
0x0400 - 0x05FF   domain table, 0x20 bytes per domain
0x0600 - 0x07FF   salted midstates, 0x20 bytes per domain, write-only
0x0800 - 0x0FFF   namespace table, 0x40 bytes per namespace
0x1000 - 0x180F   SQ table, 16 bytes per queue, write-only
0x2000 - 0x280F   CQ table, 16 bytes per queue, write-only
================  ===============================================================

Identification and global configuration
---------------------------------------

Fields without an access column are read-write and feed ``glb_cfg``. DRAM
addresses and block numbers are 40 bits wide, so their high registers hold
bits 39:32 in bits 7:0.

======  ================  ==============================================================
Offset  Register          Fields
======  ================  ==============================================================
0x000   ID                RO 0x00434247
0x004   VERSION           RO 0x00010000
0x008   SIZES0            RO NumQueues (15:0), NumSlots (31:16)
0x00C   SIZES1            RO NumNs (7:0), NumDomains (15:8), NumBufs (31:16)
0x010   GLB_CTRL          enable (0), stop_fetch (1), arb_mode (2, 1 = weighted),
                          arb_burst_log2 (6:4), mdts_log2 (11:8)
0x014   GLB_WRR           wrr_high (7:0), wrr_medium (15:8), wrr_low (23:16)
0x018   INDEX_BASE_LO     index_base 31:0
0x01C   INDEX_BASE_HI     index_base 39:32
0x020   INDEX_BUCKETS     index_log2_buckets (4:0)
0x024   BLK_TABLE_LO      blk_table_base 31:0
0x028   BLK_TABLE_HI      blk_table_base 39:32
0x02C   BLK_COUNT_LO      blk_count 31:0
0x030   BLK_COUNT_HI      blk_count 39:32
0x034   RING_BASE_LO      ring_base 31:0
0x038   RING_BASE_HI      ring_base 39:32
0x03C   RING_ENTRIES_LO   ring_entries 31:0
0x040   RING_ENTRIES_HI   ring_entries 39:32
0x044   SLOT_POOL         admin_reserve (9:0), shared_slots (25:16)
0x048   SHARED_POOL       shared_tags (8:0), shared_bufs (24:16)
0x04C   BUILD             RO sgl (0), compress (1), NumEngines (15:8), NumTags (31:16)
======  ================  ==============================================================

BUILD tells firmware what the block was built with, so that one firmware
image can serve every configuration. It is a constant of the configuration
and holds no state.

=====  ==========  ==============================================================
Bits   Field       Meaning
=====  ==========  ==============================================================
0      sgl         1 when SGL support is built (configuration field ``Sgl``)
1      compress    reserved for compression, which is not built, and reads 0
7:2                reserved, reads 0
15:8   engines     number of SHA-256 engines (``NumEngines``)
31:16  tags        number of digest table entries (``NumTags``), which is also
                   the size of the constant-time hold store
=====  ==========  ==============================================================

The two shipped configurations read as follows.

=============  ===  ========  =======  ====  ===========
Configuration  sgl  compress  engines  tags  BUILD
=============  ===  ========  =======  ====  ===========
full           1    0         24       256   0x01001801
layout         1    0         4        64    0x00400401
=============  ===  ========  =======  ====  ===========

Firmware should test the bits it needs and ignore the reserved ones, which
later options will take.

Status and controls
-------------------

======  ==================  ======  ==========================================================
Offset  Register            Access  Fields and side effects
======  ==================  ======  ==========================================================
0x080   STATUS              RO      idle (0), clean_busy (1), slots_idle (8), tasks_idle (9),
                                    dma_idle (10), cq_idle (11), sha_idle (12),
                                    backend_idle (13), cache_idle (14). idle is the AND of
                                    bits 14:8
0x084   SQ_COUNT_QID        RW      qid (7:0), driven on ``sq_count_qid``
0x088   SQ_COUNT            RO      slots held by the SQ in SQ_COUNT_QID (10:0)
0x08C   CLEAN               WO      writing bit 0 as 1 pulses ``clean_req``
0x090   RING_HEAD_LO/HI     RO      ``ring_head`` 31:0 and 39:32 (0x090, 0x094)
0x098   RING_TAIL_LO/HI     RO      ``ring_tail`` 31:0 and 39:32 (0x098, 0x09C)
0x0A0   RING_LOAD_HEAD      RW      ``ring_load_head`` 31:0 and 39:32 (0x0A0, 0x0A4)
0x0A8   RING_LOAD_TAIL      RW      ``ring_load_tail`` 31:0 and 39:32 (0x0A8, 0x0AC)
0x0B0   RING_LOAD           WO      writing bit 0 as 1 pulses ``ring_load_valid``
0x0C0   EVENTS              W1C     event flags, below
0x0C4   EVENT_ENABLE        RW      one enable per EVENTS bit (9:0)
0x0C8   CC                  RO      the last value the host wrote to CC
0x0CC   CSTS                RW      RDY (0), CFS (1), SHST (3:2), shown in BAR0 CSTS
0x0D0   AQA                 RO      BAR0 AQA
0x0D4   ASQ_LO/HI           RO      BAR0 ASQ (0x0D4, 0x0D8)
0x0DC   ACQ_LO/HI           RO      BAR0 ACQ (0x0DC, 0x0E0)
======  ==================  ======  ==========================================================

SQ_COUNT may be read in the next access after SQ_COUNT_QID is written. A
fetch error, a CQE write error or a DRAM error sets CSTS.CFS at once, because
the host must see a fatal controller state without waiting for firmware.
Firmware may clear CFS by writing CSTS, and an error event in the same cycle
wins over that write. While CFS is set no SQ is fetched, as if
GLB_CTRL.stop_fetch were set, and GLB_CTRL still reads back the value
firmware wrote. Fetch resumes when CFS is cleared and stop_fetch is 0.

Events
------

An event flag is set by a one-cycle pulse and stays set until firmware writes
a 1 to it. A pulse in the same cycle as the clear keeps the flag set.
``mgmt_irq`` is high, one cycle after the fact, whenever any flag is set whose
enable bit is set.

===  =================  ===========================================================
Bit  Name               Set by
===  =================  ===========================================================
0    bad_cq_doorbell    a CQ head doorbell that ``cbg_cq_post`` refused
1    bad_sq_doorbell    an SQ tail doorbell that ``cbg_sq_fetch`` refused
2    table_full         an index upsert that found no room
3    dram_error         a DRAM error response (also sets CSTS.CFS)
4    cqe_error          an error response to a CQE write (also sets CSTS.CFS)
5    fetch_error        an error response to an SQE fetch (also sets CSTS.CFS)
6    cc_written         a host write to CC
7    dma_done           the answer to an admin DMA request
8    sqe_pending        read-only level: an admin SQE waits in the mailbox
9    ct_early           an early release of a held constant-time result
===  =================  ===========================================================

Domain table
------------

Domain d sits at 0x400 + 0x20 d. All of its registers are read-write, and
every one except DOM_CT_EARLY feeds ``dom_cfg[d]``.

======  ==============  ============================================================
Offset  Register        Fields
======  ==============  ============================================================
0x00    DOM_WEIGHT      sha_weight (7:0), backend_weight (15:8), backend_credits
                        (23:16), way_mask (31:24)
0x04    DOM_MSHR        mshr_cap (5:0)
0x08    DOM_CT_UNIQUE   ct_seed_unique (19:0)
0x0C    DOM_CT_DUP      ct_seed_dup (19:0)
0x10    DOM_CT_WAITED   ct_seed_waited (19:0)
0x14    DOM_CT_SHARE    ct_share (8:0), reset NumTags / 16 (16 full, 4 layout)
0x18    DOM_CT_EARLY    early_count (15:0), reset 0
======  ==============  ============================================================

A write to DOM_CT_UNIQUE, DOM_CT_DUP or DOM_CT_WAITED also restarts that
class's constant-time running mean of the domain from the value written, as
described in the specification's section on constant-time completion.

DOM_CT_SHARE is the most held results the domain may keep in the
constant-time store. The reset shares of the 16 domains add up to the store
size (NumTags entries), and firmware that raises one share must lower others
so that the sum stays at or below it. DOM_CT_EARLY counts the domain's early
releases and stops at 0xFFFF. A write sets it to the value written, and a
write wins over a count in the same cycle.

Namespace table and token buckets
---------------------------------

Namespace n sits at 0x800 + 0x40 n. Offsets 0x00 to 0x1C feed ``ns_cfg[n]``
and the rest set the namespace's two token buckets.

======  ==============  ======  ========================================================
Offset  Register        Access  Fields
======  ==============  ======  ========================================================
0x00    NS_CTRL         RW      enabled (0), lba_fmt (1, 1 = 4 KiB), dedup (2),
                                verify (3), const_time (4), domain (11:8)
0x04    NS_SIZE_LO      RW      size_lbas 31:0
0x08    NS_SIZE_HI      RW      size_lbas 47:32 (15:0)
0x0C    NS_L2P_LO       RW      l2p_base 31:0
0x10    NS_L2P_HI       RW      l2p_base 39:32
0x14    NS_SLOTS        RW      slot_floor (9:0), slot_cap (25:16)
0x18    NS_FLOORS       RW      tag_floor (8:0), buf_floor (24:16)
0x1C    NS_WEIGHTS      RW      dispatch_weight (7:0), sha_weight (15:8),
                                backend_weight (23:16)
0x20    NS_BYTE_RATE    RW      bytes added every 256 cycles, 0 = unlimited
0x24    NS_BYTE_BURST   RW      largest byte level
0x28    NS_CMD_RATE     RW      commands added every 256 cycles, 0 = unlimited
0x2C    NS_CMD_BURST    RW      largest command level
0x30    NS_BYTE_TOKENS  RO      byte level, bits 31:0 of a two's complement value
0x34    NS_CMD_TOKENS   RO      command level, bits 31:0 of a two's complement value
======  ==============  ======  ========================================================

Each namespace has a byte bucket and a command bucket. Every 256 cycles each
bucket gets its rate added, capped at its burst. Every ``dispatch`` pulse
takes its bytes out of the byte bucket and one out of the command bucket. A
level may go below zero, which is how a command larger than the burst is
admitted, and it then has to earn its way back above zero. ``ns_eligible[n]``
is high while both levels are above zero, where a bucket with rate 0 counts
as always above zero and never moves. Writing any of the four rate and burst
registers sets both levels to their bursts.

For example, a rate of 8192 bytes with a burst of 65536 lets a namespace
send 64 KiB at once and then 32 bytes per cycle on average. Over a window of
T cycles that starts at a reload, the bytes dispatched equal the burst plus
the rate times the number of refills (T / 256 rounded down or up) minus the
level at the end, as long as the level never reached the burst in between.

The refills walk the namespaces, one per cycle, at the start of every
256-cycle period, so the refill of namespace n lands n cycles after the
period starts. The levels are 36 bits wide and are floored at -2^34. The
eligibility outputs follow a dispatch pulse by three cycles. The dispatcher
keeps at most two picks of a namespace that the outputs do not show yet, so a
bucket is overshot by at most two commands.

Queue and midstate tables
-------------------------

Writes to these ranges are forwarded one for one as ``tbl_wr`` pulses on the
cycle after the write is taken. Nothing is stored here and reads return 0.

===========================  =============  =======  ========  ================
Address                      Table          index    word      Condition
===========================  =============  =======  ========  ================
0x1000 + 16 q + 4 w          TblSq          q        w         q < NumQueues
0x2000 + 16 q + 4 w          TblCq          q        w         q < NumQueues
0x0600 + 0x20 d + 4 w        TblMidstate    d        w (0-7)   d < NumDomains
===========================  =============  =======  ========  ================

The word layouts are those of the table write interface. A queue entry takes
effect when its word 3 is written. Firmware writes words 0, 1 and 2 of an
entry and then word 3, and must finish one entry before it starts the next,
because the units stage only one set of words 0 to 2. Each unit keeps the
index of the entry its staged words 0 to 2 were written for, and a write of
word 3 applies them only to that entry. Word 3 of any other entry keeps that
entry's own words, and a new base takes effect only when both of its words
were staged for the entry. Stopping one SQ uses the stopped bit of its word 3,
and stopping all fetch uses GLB_CTRL.stop_fetch.

Statistics
----------

Counter i is 48 bits wide. Counters 0 to 12 count the pulses of bit i of
``stat_t``, counter 13 adds up ``held_cycles``, the cycles for which each
released chunk was held, and counter 14 counts early releases of held
constant-time results. The low word of counter i is at 0x200 + 8 i and its
high word (bits 47:32 in 15:0) at 0x204 + 8 i. Reading a low word latches the
high half of that counter, and a following read of any high word returns the
latched value, so firmware reads low then high and gets one consistent 48-bit
count. Counters reset to 0 and wrap. Writing a low or high word sets that half
of the counter, which lets firmware clear a counter or preload it, and a
write wins over a count in the same cycle.

==  =================  ==========================================================
i   Counter            Counts
==  =================  ==========================================================
0   chunk_held         chunks released by the constant-time hold after a wait
1   msix_sent          MSI-X requests taken by the PCIe controller
2   block_freed        blocks returned to the free ring after their count fell to 0
3   pin_failed         hits whose pin found the block dying or saturated
4   capacity_exceeded  chunks that found the free ring empty
5   media_error        flash commands that failed after their two retries
6   media_retry        flash command retries after a media error
7   verify_mismatch    verify-mode hits whose compare or verify read failed
8   chunk_zero         written chunks recorded as zero
9   chunk_duplicate    written chunks that referenced a stored block
10  chunk_unique       written chunks stored as a new block
11  cmd_error          I/O completions with a status other than success
12  cmd_done           I/O completions, including those whose CQE write got an error
                       response
13  held_cycles        the cycles for which released chunks were held, summed
14  ct_early           held results released early, all domains together
==  =================  ==========================================================

Counters 8 to 10 count the chunks of Write commands. The chunks of Write
Zeroes, whole or partial, count in none of them, while block_freed counts the
blocks they free.

The header and the register package name these indices too, from
``CBG_STAT_CHUNK_HELD`` (``StatChunkHeld``) to ``CBG_STAT_CT_EARLY``
(``StatCtEarly``).

Registers for compression
-------------------------

These registers are specified ahead of the compression RTL and are not built
in this revision. There the new addresses read 0 and ignore writes like any
unmapped address, and the new bits of existing registers (NS_CTRL bit 5,
STATUS bit 2, EVENTS bit 10) read 0 and have no effect. Firmware finds out whether
compression is built from the compress bit of the build-options register
(BUILD), which reads 1 only in a block built with it.

======  ==================  ======  ========================================================
Offset  Register            Access  Fields and side effects
======  ==================  ======  ========================================================
0x080   STATUS              RO      adds close_busy (2), set from a BLK_CLOSE write until
                                    the last close is answered
0x0B4   BLK_CLOSE           WO      writing bit 0 as 1 closes the open block of every
                                    domain, ignored while close_busy is set
0x0C0   EVENTS              W1C     adds close_done (10), set when a BLK_CLOSE has finished
0x0C4   EVENT_ENABLE        RW      grows to bits 10:0
======  ==================  ======  ========================================================

Namespace n gains ``compress`` in NS_CTRL bit 5 (0x800 + 0x40 n). Like the
dedup, verify and constant-time bits, it may change at any time and is
sampled per command at dispatch.

DOM_CT_SHARE grows to ct_share (9:0), and its reset becomes a sixteenth of a
hold store of twice the task tags (32 in the full configuration, 8 in the
layout configuration).

Compression domain table
~~~~~~~~~~~~~~~~~~~~~~~~

Domain d has four read-write registers at 0x300 + 0x10 d, which feed
``dom_cfg[d]`` and fill the range 0x300 to 0x3FF.

======  ===============  ===================================================================
Offset  Register         Fields
======  ===============  ===================================================================
0x0     DOM_CTC_UNIQUE   ct_seed_unique (19:0) of the compress mode
0x4     DOM_CTC_DUP      ct_seed_dup (19:0) of the compress mode
0x8     DOM_CTC_WAITED   ct_seed_waited (19:0) of the compress mode
0xC     DOM_DEC_POOL     dec_floor (5:0), reset to pool / 16, and dec_cap (13:8), reset to
                         pool / 2
======  ===============  ===================================================================

The three seeds work like DOM_CT_UNIQUE, DOM_CT_DUP and DOM_CT_WAITED for the
means of commands dispatched with compress set. A write restarts that mean
from the value written. The pool of DOM_DEC_POOL is the decoder input pool,
``4 x NumLz4Dec`` entries (32 in the full configuration, 8 in the layout
configuration), so the resets are a floor of 2 and a cap of 16 in the full
configuration and a floor of 0 and a cap of 4 in the layout configuration.
Firmware keeps the floors of all domains at or below the pool size in sum.

Statistics for compression
~~~~~~~~~~~~~~~~~~~~~~~~~~

The statistics range grows to 0x200 to 0x29F with five more 48-bit counters,
read and written like counters 0 to 14. Counters 15, 16 and 19 count pulses,
and counters 17 and 18 add a value each time.

==  =================  ===================================================================
i   Counter            Counts
==  =================  ===================================================================
15  chunk_compressed   chunks stored as compressed extents
16  chunk_raw          chunks of compressing commands stored raw, their result being over
                       3,584 bytes
17  stored_bytes       the stored length of every extent written (4,096 for a raw one),
                       summed
18  sectors_empty      the sectors after the fill pointer of every block closed, summed
19  decoder_error      compressed extents whose stream the decoder found malformed
==  =================  ===================================================================

Mailbox
-------

The mailbox carries the admin queue between the hardware and firmware. All of
its registers sit between 0x100 and 0x1FF.

======  ==============  ======  ===============================================================
Offset  Register        Access  Fields and side effects
======  ==============  ======  ===============================================================
0x100   MBOX_STATUS     RO      sqe_pending (0), sqe_count (8:4), cpl_count (14:12),
                                cpl_full (15), line_busy (16), dma_busy (17), dma_done (18)
0x104   SQE_SLOT        RO      slot of the oldest admin SQE (9:0)
0x108   SQE_POP         WO      any write drops the oldest admin SQE
0x110   CPL_SLOT        RW      slot (9:0) of the next completion
0x114   CPL_DW0         RW      CQE dword 0
0x118   CPL_STATUS      RW      status {SCT, SC} (10:0)
0x11C   CPL_DISCARD     RW      discard (0): free the slot without a CQE
0x120   CPL_PUSH        WO      any write queues {slot, discard, dw0, status} for cq_post
0x130   LINE_WRITE      WO      line (5:0): write the staging line into that line
0x134   LINE_READ       WO      line (5:0): load that line into the staging line
0x140   DMA_PRP1_LO/HI  RW      PRP1 (0x140, 0x144)
0x148   DMA_PRP2_LO/HI  RW      PRP2 (0x148, 0x14C)
0x150   DMA_CTRL        RW      length in bytes (12:0, up to 4096), to_host (16)
0x154   DMA_START       WO      any write sends the admin DMA request
0x158   DMA_STATUS      RO      busy (0), done (1), status {SCT, SC} of the last request
                                (26:16), 0 after a clean move and 0/04h (Data Transfer
                                Error) after an error response from the host
0x180   SQE_DW0-15      RO      dwords 0 to 15 of the oldest admin SQE (0x180 to 0x1BC)
0x1C0   LINE_DW0-15     RW      staging line, dword i holds bytes 4i to 4i+3 (0x1C0 to 0x1FC)
======  ==============  ======  ===============================================================

Admin SQEs wait in a 16-entry queue. When it is full, ``admin_sqe_ready``
drops and fetch of the admin queue stalls. A firmware loop for one admin
command looks like this:

1. Wait for EVENTS.sqe_pending (or enable it as an interrupt).
2. Read SQE_SLOT and the 16 SQE dwords, then write SQE_POP.
3. For data from the host (a Set Features buffer, say), write DMA_PRP1,
   DMA_PRP2 and DMA_CTRL with to_host = 0 and write DMA_START. Wait for
   EVENTS.dma_done or DMA_STATUS.done, check the status, then read each line
   needed with LINE_READ, wait for line_busy to clear and read LINE_DW0-15.
4. For data to the host (an Identify page, say), fill each line through
   LINE_DW0-15 and LINE_WRITE, waiting for line_busy to clear before the
   next line, then start a DMA with to_host = 1.
5. Write CPL_SLOT, CPL_DW0, CPL_STATUS and CPL_DISCARD, check that cpl_full
   is clear and write CPL_PUSH.

The staging line belongs to the reserved chunk buffer (buffer NumBufs - 1),
which the buffer pool never hands out. LINE_WRITE and LINE_READ are ignored
while line_busy is set, and a LINE_READ loads the staging line three cycles
after the chunk buffer takes the request. The completion queue holds four
entries, and a CPL_PUSH while cpl_full is set is dropped. DMA_START and
writes to the DMA registers are ignored while dma_busy is set. A completion
with discard set frees its slot without a CQE, which is how firmware drops
outstanding Asynchronous Event Requests on a controller reset.

Controller enable and shutdown
------------------------------

The host's CC writes reach firmware as the cc_written event, with the value in
the CSR CC register. Firmware answers through CSTS. On CC.EN = 0 or a
shutdown request, firmware sets GLB_CTRL.stop_fetch, waits for STATUS.idle,
cleans the cache for a shutdown (CLEAN, then wait for clean_busy to clear),
and only then clears CSTS.RDY or sets CSTS.SHST to complete. Deleting one I/O
SQ follows the same pattern with the SQ's stopped bit and SQ_COUNT.

SGL support in Identify Controller
----------------------------------

Firmware builds the Identify Controller page, so it also reports what the
block accepts in SGLs. It reads BUILD.sgl rather than relying on its own
build. A block built with SGL support (BUILD.sgl = 1) takes SGLs in Read,
Write and Dataset Management commands, and firmware then reports SGLS (bytes
536 to 539 of the page) as 0x00050002, which the header gives as
``CBG_ID_CTRL_SGLS_VALUE``. A block built without SGL support fails every
I/O command with PSDT other than 00b, and firmware reports SGLS as 0 so that
the host uses PRPs only.

=====  =====  ===============================================================
Bits   Value  Meaning
=====  =====  ===============================================================
1:0    10b    SGLs are supported, with dword alignment and granularity: the
              address of a Data Block and the length of a Data Block or Bit
              Bucket must be multiples of 4
16     1      The Bit Bucket descriptor is supported (in reads only)
18     1      A list may describe more bytes than the command transfers, and
              the bytes past the transfer are ignored
=====  =====  ===============================================================

Every other bit is 0. For example, keyed Data Blocks, SGLs in MPTR and
offsets in place of addresses are not supported.
