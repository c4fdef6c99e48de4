cbg_sq_fetch
============

``cbg_sq_fetch`` is where host commands enter the block. It keeps the table
and the tail doorbell of each of the 129 submission queues, picks a queue by
round robin or weighted round robin, reads a burst of SQEs from host memory,
checks every SQE, gives it a command slot and tells ``cbg_cq_post`` about it
with ``cmd_open``. Admin SQEs then go whole to firmware. Checked I/O commands
wait in one list per namespace until a deficit round-robin scheduler sends
them to ``cbg_prp_dma``.

Structure
---------

.. code-block:: text

    sq_db, tbl_wr                                   slot_free   cq_consumed
         |                                              |            |
         v                                              v            v
    queue table --> eligibility --> cbg_sq_arb --> issue stage --> AR (host)
    (per-queue       register       (4 class       (burst length,
     flops)                          RR arbiters)    fetch tag)
                                                                      |
    R (host) --> beat FIFO --> decode --> cbg_sq_check --> slot stage --+
                 (32 beats)                               (cbg_sq_slots)
                                                              |
                       admin_sqe <-- admin FIFO <-------------+
                       cmd_open  <-- open FIFO  <-------------+
                                          |
                                          v (on acceptance)
                       cmd, dispatch <-- cbg_sq_dispatch

======================  ==========================================================
Module                  Contents
======================  ==========================================================
``cbg_sq_fetch``        issue stage, fetch tags, beat FIFO, parse pipeline, credits
``cbg_sq_table``        queue table, doorbells, fetch pointers, heads, back-off
                        bits, eligibility register, base address RAM
``cbg_sq_arb``          admin priority, one round-robin arbiter per class,
                        weighted class credits, bounded-wait assertions
``cbg_sq_cq_room``      CQ sizes and reservations
``cbg_sq_check``        opcode, namespace, field, LBA range and MDTS checks,
                        command kind and dispatch cost
``cbg_sq_slots``        slot pools, free list, per-slot charge RAM
``cbg_sq_handoff``      open FIFO, admin FIFO, command fields
``cbg_sq_dispatch``     per-namespace lists, deficit round robin, slot RAM,
                        command output
======================  ==========================================================

The storage is summarized below. Everything per queue sits in flops because
the arbiter needs the whole eligibility vector every cycle.

===========================  ===============  ===================================
Store                        Size             Kind
===========================  ===============  ===================================
queue base addresses         129 x 64         RAM wrapper, one-cycle read
queue state                  129 x ~90 bits   flops
CQ size and reservation      129 x 35 bits    flops
slot RAM (command fields)    1,024 x 268      RAM wrapper, two-cycle read
list links                   1,024 x 27       RAM wrapper, one-cycle read
slot charge                  1,024 x 7        RAM wrapper, one-cycle read
free slot list               1,024 x 10       FIFO in a RAM
beat FIFO                    32 x 518         FIFO in a RAM
admin FIFO                   4 x 522          flops
===========================  ===============  ===================================

Queue table and doorbells
-------------------------

Firmware writes an SQ entry as four ``tbl_wr`` words. Words 0 to 2 are staged
together with their index, and word 3 applies the staged words of the same
entry along with prio, stopped and enabled. A word 3 written alone only
changes those three fields, so firmware can stop a queue without rewriting
its base. The base is taken only when both of its words were staged for the
entry. Enabling a queue that was disabled clears its tail, fetch pointer and
head. We also snoop ``TblCq`` words 2 and 3 for the size and enabled bit of
every CQ.

A tail doorbell is taken when the queue is enabled and the value is at most
the queue's size field (entries minus one). Any other doorbell, including one
for a queue number of 129 or more, is dropped and pulses
``events.bad_sq_doorbell``.

Arbitration
-----------

A queue is eligible when it is enabled and not stopped, ``glb_cfg.enable`` is
set and ``glb_cfg.stop_fetch`` is clear, its fetch pointer differs from its
tail, it has no burst in flight, and it is parked neither on a slot nor on a
full CQ (see below). For queue 0 the admin FIFO must also have room. A
burst is in flight from its grant until its last SQE has taken a command slot
or been dropped. The eligibility vector is registered, so the arbiter starts
from flops. The queue granted in the previous cycle is masked out of that
vector because its busy bit is not in it yet.

Queue 0 wins whenever it is eligible. In round-robin mode every I/O queue is
in one round-robin arbiter. In weighted mode there is one arbiter per class.
Urgent queues are served strictly first. High, medium and low each hold a
credit counted in SQEs and are served in that order while they have credit.
When every requesting class has run out, each credit gets its weight added
(weight 0 counts as 1). A credit is charged with the burst length two cycles
after the grant, so a class can overrun its credit by up to two bursts, and
the overrun is taken off its next round.

The arbiter grants at most one queue per cycle, and only while a fetch tag
and a beat credit are free and the AR queue has room.

Bounded wait. A queue that keeps requesting is granted before 127 grants
have gone to other queues of its class (all I/O queues form one class in
round-robin mode). The admin queue is granted in the first cycle in which the
arbiter grants at all. Both are concurrent assertions in ``cbg_sq_arb``, and
the first is written as a counter plus a one-expression ``assert property`` so
that a formal tool can take it as it is. There is no bound across classes in
weighted mode, because urgent queues can hold the arbiter indefinitely.

Bursts
------

Two cycles after the grant the issue stage sizes the burst. It takes the
smallest of

- the cap, ``min(2^glb_cfg.arb_burst_log2, 8)``,
- the entries up to the tail, or up to the end of the queue when the tail has
  wrapped,
- the entries left in the 4 KiB page of the current address,
- the room in the queue's CQ (below),
- the free beat credits, and for queue 0 the free admin FIFO entries.

A queue of 128 entries with the fetch pointer at 59 and the tail at 70 takes
a burst of 5 (page end at entry 64) and then one of 6. With the pointer at
118 and the tail at 5 it takes 8, then 2 (queue end), then 5.

One AXI read is issued per burst with ``len = n - 1`` at
``base + 64 * pointer``. The AXI ID is the fetch tag, 0 to 15. A queue has at
most one burst in flight, so SQE order per queue holds even though beats of
different bursts arrive interleaved. Every beat has a credit in the 32-entry
beat FIFO, so ``host_r_ready`` is always high and we never hold the shared
read channel.

A beat leaves the beat FIFO only once the last beat of its burst has
arrived. The error responses of the whole burst are then known before its
first SQE is parsed, which is what lets us drop a burst whole (see `Counts and
events`_). Beats of other bursts queue behind it meanwhile, which costs at
most the spread of one burst's beats, because the credits leave room for
every beat that has been asked for.

If the burst length comes out as zero, or no fetch tag is free, the grant is
cancelled and the queue becomes eligible again. A zero caused by CQ room parks the queue until that
CQ sees an event (see below).

Command checks
--------------

Each I/O SQE is checked in the order of the table. The first failing check
sets the status.

=====  ===================================================  ====================
Order  Check                                                Status on failure
=====  ===================================================  ====================
1      opcode is Flush, Write, Read, Write Zeroes or DSM    Invalid Opcode
2      nsid in 1 to 32 and the namespace enabled            Invalid Namespace
3      ``slot_floor`` or ``slot_cap`` of the namespace      Namespace Not Ready
       is not 0                                             (0/82h)
4      FUSE = 0, and PSDT = 0 (``Sgl`` = 0) or PSDT not     Invalid Field
       11b (``Sgl`` = 1)
5      Read, Write, Write Zeroes: slba + nlb + 1 <=         LBA Out of Range
       size_lbas
6      Read, Write: (nlb + 1) x LBA size <=                 Invalid Field
       4096 << mdts_log2 (no limit when mdts_log2 = 0)
7      SGL1: subtype 0h, type 0h to 3h, Bit Bucket only     SGL Descriptor Type
       in a Read                                            Invalid (0/11h)
8      SGL1 Data Block: address and length multiples of 4,  SGL Data Block
       Bit Bucket: length a multiple of 4                   Granularity Invalid
                                                            (0/1Eh)
8      SGL1 Segment or Last Segment: address a multiple     Invalid SGL Segment
       of 8, length a nonzero multiple of 16                Descriptor (0/0Dh)
9      SGL1 Data Block or Bit Bucket length >= transfer     Data SGL Length
       ((nlb + 1) x LBA size, or (NR + 1) x 16 for DSM)     Invalid (0/0Fh)
=====  ===================================================  ====================

Checks 7 to 9 apply only when the unit is built with ``Sgl`` = 1, to a Read,
Write or DSM with PSDT 01b or 10b. Such a command leaves with ``cmd.sgl`` set,
and DPTR goes on unchanged in ``prp1`` and ``prp2``. Flush and Write Zeroes
ignore DPTR. The length compare of check 9 is made for both LBA formats at
once, and the namespace's format picks one result at the end, so the
namespace table read stays off the compare path. With ``Sgl`` = 1 the check
stage alone met the 3.0 ns clock with 706 ps to spare in a trial synthesis
(778 ps with ``Sgl`` = 0).

A Flush with nsid ``FFFFFFFFh`` is served as a Flush of namespace index 0,
with that namespace's enabled bit. A failed SQE still takes a slot and goes
to ``cmd_open`` with ``immediate = 1`` and its status. It is never
dispatched. Admin SQEs are not checked.

Command slots
-------------

There are 1,024 slots. A slot number comes from a counter of never-used slots
after reset and from the free list after that. The number is only a name,
and what limits a namespace is the pool its slot is charged to.

==========================  ==================================================
SQE                         Slot charged to, in order of preference
==========================  ==================================================
I/O, usable namespace       its floor (``slot_floor``), else the shared pool
                            while the namespace holds fewer than ``slot_cap``
                            shared slots
I/O, no usable namespace    the shared pool, with no cap. This covers an
                            unknown namespace and one whose floor and cap are
                            both 0, and such SQEs only carry an error status.
admin                       the admin reserve (``admin_reserve``), else the
                            shared pool with no cap
==========================  ==================================================

The shared pool holds ``glb_cfg.shared_slots`` slots. A small RAM keeps each
slot's charge, so ``slot_free`` gives the slot back to the right pool one
cycle later.

When no pool has room, the SQE and the rest of its burst are dropped, the
fetch pointer is rewound to that SQE when the burst's last beat has passed,
and the queue is parked. ``sq_head`` never passes a dropped SQE. A parked
queue is released by a free that could help it: a free of any shared slot,
a floor free of its namespace, or for queue 0 an admin-reserve free. A free
in the same cycle as the drop wins, so no queue stays parked behind a free it
missed.

Example: namespace 0 has floor 2 and cap 3, the shared pool holds 4, and
nothing is freed. A queue of ten namespace-0 SQEs gets five of them opened (two
floor, three shared) and stays parked at entry 5. A second queue of
namespace 1 (floor 1, cap 4) then gets two (one floor, the last shared slot).

A namespace whose floor and cap are both 0 can never hold a command, so its
SQEs must not park their queue for good. Each one completes at once with
Namespace Not Ready on a shared slot outside any cap, and that slot comes
back as soon as ``cbg_cq_post`` has written the CQE (the CQ has room, because
it was reserved at fetch). When the shared pool is full, the SQE is dropped
and the queue parked like any other, and the first shared free releases it.
Firmware should therefore keep ``shared_slots`` above 0 while such a
namespace is in use. The admin reserve is never lent to these commands, so
the admin queue keeps its guarantee.

Example: the shared pool holds 4 and namespace 0 (floor 2, cap 2) holds its
two floor slots and two shared ones. An SQE of namespace 1 (floor 0, cap 0)
parks its queue. When one of namespace 0's shared slots is freed, the SQE
completes with 0/82h and the next SQE of that queue, for namespace 2 with a
floor of 1, is opened at once.

CQ reservation
--------------

Several SQs can share one CQ, and a CQ that fills while commands are
fetched for it would hold their slots forever. We therefore count, per CQ,
the commands fetched for it whose CQE the host has not consumed. A burst of
n adds n when it is issued. SQEs of the burst that are dropped are given
back when the burst ends, and ``cq_consumed`` takes off its count. A burst
is issued only within ``entries - 1 - reserved`` of its CQ, and a queue whose
CQ has no room is parked. It is released by ``cq_consumed`` for its CQ, by a
return of dropped reservations for that CQ, or by a write of the CQ's table
entry. Enabling a CQ clears its count.

Example: CQ 5 has 4 entries and two SQs with ten SQEs each. Three SQEs are
fetched in total. After ``cq_consumed`` of 2 two more are fetched.

Open, admin and dispatch
------------------------

Every SQE that takes a slot goes into a four-entry open FIFO toward
``cmd_open``, in fetch order, with ``admin = 1`` for queue 0. An admin SQE
also enters the admin FIFO, and ``admin_sqe_valid`` rises only once its
``cmd_open`` has been accepted. A checked I/O command is written into the slot
RAM at once, and its slot is linked into its namespace list when its
``cmd_open`` is accepted, so a command is never dispatched ahead of its
``cmd_open``.

The dispatcher runs deficit round robin over the namespaces whose list is not
empty and whose ``ns_eligible`` and ``cmd_ns_ready`` bits are set. A
namespace's quantum is its ``dispatch_weight`` (0 counts as 1) in 4 KiB
units. A Read or Write costs its data rounded up to 4 KiB units, and Flush,
Write Zeroes and DSM cost one unit. A namespace whose list runs empty loses
its deficit. The first two entries of every list sit in flops.

A turn ends when the holder can no longer pay for its head command, or when
it loses eligibility while another namespace is eligible. In the first case
the holder keeps the rest of its deficit, which is less than the head's cost,
for its next turn. In the second it gives the deficit up, because a namespace
whose bucket runs dry in every turn would otherwise save quanta and spend
them in one burst. The next turn goes to the first eligible namespace after
the holder in index order, wrapping around, and the holder gets a new quantum
at once only when no other namespace is eligible. A namespace with a command
waiting therefore sees at most one turn of every other namespace for each
turn it needs to pay for that command. For example, with weights 8, 4, 2 and
1 and 4 KiB commands, namespace 4 waits for at most 8 + 4 + 2 = 14 commands
of the others.

A namespace may have at most two picks whose ``dispatch`` pulse
``ns_eligible`` does not show yet, which the token buckets take three cycles
to do after the pulse. A per-namespace count of such picks enforces this, so
a bucket is overshot by at most two commands. A namespace that still has
deficit and waits only for that count keeps its turn, because passing the
turn on would cost it a round and even out the weights under back-pressure.
One namespace therefore gets two commands about every seven cycles, and no
other namespace is dispatched while it waits for its turn. A limit of one
pick halved that rate and let a flood's turns lengthen the tail latency of
other namespaces' reads past the isolation target.

A pick reads the slot RAM, and the command enters a four-entry output FIFO
two cycles later, with ``domain``, ``lba_fmt``, ``dedup``, ``verify`` and
``const_time`` taken from ``ns_cfg`` at that point. Fields a kind does not
use are zero (``slba`` and ``nlb`` for Flush and DSM, ``deallocate`` and
``dsm_ranges`` for all but DSM, ``fua`` for Flush and DSM). The ``dispatch``
pulse follows the ``cmd`` handshake by one cycle with
``bytes = (nlb + 1) x LBA size`` for Read and Write and 0 otherwise.

Note that ``ns_eligible`` and ``cmd_ns_ready`` are looked at when the
namespace is picked. At most four picked commands wait between the pick and
the handshake, from different namespaces or one at a time from the same
namespace, and a command waiting for ``cmd_ready`` holds the ones behind it.

Counts and events
-----------------

``sq_head[q]`` is the entry after the last SQE of queue q taken into a slot.
``sq_count`` is the number of slots held by ``sq_count_qid``, one cycle after
the request. ``slots_idle`` is high when no queue other than 0 holds a slot.
``events.fetch_error`` pulses once for a burst with an error response on any
of its beats, when its first SQE reaches the slot stage. Every SQE of that
burst is dropped, none takes a slot, and the fetch pointer is rewound to the
burst's first entry as for a slot drop, so ``sq_head`` does not pass them and
the queue fetches them again after recovery. The event also sets CSTS.CFS,
and fetch stops while CFS is set (that gate lies outside this unit).

Numbers for verification
------------------------

=========================================  =======
Figure                                     Value
=========================================  =======
fetch tags (AXI IDs)                       0 to 15
beat FIFO, beats in flight at most         32
admin SQEs fetched and not yet taken       4
open FIFO and dispatch output FIFO         4 each
doorbell to AR valid, idle unit            5 cycles
grant to AR valid                          3 cycles
bounded wait, grants to the same class     127
=========================================  =======

Timing
------

A trial synthesis of the unit alone at the slow ASAP7 corner, with a 3.0 ns
clock and the SRAM macros left as black boxes, met the clock with 21 ps to
spare by the synthesis tool's layout estimate (147,294 cells, 31,172 of them
registers). The latest path runs from ``cmd_ns_ready`` into a deficit counter
of the dispatcher, so that is where to look first if the unit misses timing
after layout. The arbiter alone met the clock with 35 ps to spare while
trading spare time for area. Neither has been placed and routed.

Testbench
---------

``dv/unit/sq_fetch`` drives the unit with a host memory that answers reads
after 4 to 40 cycles, interleaves beats of different bursts and inserts error
responses, sinks for ``cmd_open``, ``cmd`` and ``admin_sqe`` with random
back-pressure, and a slot and CQ model that frees slots and consumes CQ
entries after random delays. Its reference model computes the status and the
command of every SQE from the SQE and the namespace table, and checks that
each queue's SQEs are opened once each in ring order, that every burst stays
within the cap, the tail, the queue end and the page, and that slots are never
handed out twice.

============  ===============================================================
Test          What it shows
============  ===============================================================
rr_fair       admin first, then I/O queues in circular order, over 40 rounds
wrr           admin, then urgent queues in order; 4:2:1 shares within 5%
burst         exact burst sequences for tail, wrap, page and cap limits
checks        every check rule, the broadcast Flush, DSM and FUA fields
slots         floor, cap, admin reserve, drop, rewind and release by a free
cq_reserve    a 4-entry CQ shared by two queues, resumed by ``cq_consumed``
stop          global stop, global disable and per-queue stop
doorbell      bad queue, value past size, disabled queue, re-enable
fetch_error   one event per errored burst, no SQE of such a burst opened, every
              SQE opened once after its fetch is repeated
not_ready     Namespace Not Ready at once for a namespace with floor and cap
              0, ahead of field and range errors, the queue parked while the
              shared pool is full and released by one shared free, the admin
              reserve untouched
drr           weights 8:4:2:1 saturated, each share within 5%
random        mixed traffic, errors, slot limits, namespaces closing, some
              namespaces with neither floor nor cap
psdt          every PSDT with every opcode and a broadcast Flush, Flush and
              Write Zeroes with a DPTR that breaks every SGL1 rule, admin
              SQEs with every PSDT
sgl_errors    each SGL1 rule broken alone for Read, Write and DSM in both LBA
              formats, then two rules at once to pin the check order
sgl_shapes    SGL1 Data Block of exactly the transfer and longer, Segment,
              Last Segment, Bit Bucket in a Read, the largest transfers
sgl_random    random SGL1 near the rule edges on six queues, random MDTS
reset         reset in mid-traffic, then a doorbell and a table write in the
              first cycle after it
============  ===============================================================

The same testbench is built a second time with ``Sgl`` = 1 as
``dv/unit/sq_fetch_sgl``, whose top only sets the parameter. Its model applies
the SGL1 rules, and each SGL test case is also checked against the status it
was built for, so a case that misses its rule is reported. Without SGLs the
SGL tests expect Invalid Field for every PSDT other than 00b.

The testbench builds with the RAM macro models (``CBG_RAM_MACROS``), so the
RAMs are tiled as in synthesis. Every line of ``tests.txt`` (32 runs, and 12 in
``sq_fetch_sgl``) passes in Verilator and in the simulator. The runs from a random initial state
(``random`` and ``slots`` in the simulator) and the line coverage (every line
of the unit but one, the weighted-mode fallback taken when the high class
still has no credit after a refill) were measured on the 24 runs without
``not_ready``, before bursts were dropped whole, and have not been repeated
since. The measured shares are below (seed 1).

========================  ====================  ==========
Test                      Share                 Expected
========================  ====================  ==========
drr, weight 8             0.5333                0.5333
drr, weight 4             0.2666                0.2667
drr, weight 2             0.1334                0.1333
drr, weight 1             0.0667                0.0667
wrr, high / medium / low  799 / 401 / 200       800 / 400 / 200
========================  ====================  ==========
