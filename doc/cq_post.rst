Command completion (cbg_cq_post)
================================

The unit turns task results into CQEs and MSI-X requests. Every command slot
has a record that counts the command's task results. When the split and all
tasks (or the admin answer) are in, the command waits on its CQ's list, its
CQE is written to host memory and the slot is freed once the CQE's write
response is back. Results of constant-time commands may be held before they
reach the record.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Role
   * - ``cbg_cq_post_hold``
     - Constant-time holds, one linked list per domain and class, with
       per-domain shares of the store.
   * - ``cbg_cq_post_record``
     - Per-slot command records, one update a cycle.
   * - ``cbg_cq_post_queue``
     - Queue table, head doorbells, per-CQ lists and the CQE writes.
   * - ``cbg_cq_post_irq``
     - Interrupt coalescing per MSI-X vector.

Queue table
-----------

Firmware writes a CQ entry as four words, and the entry takes effect on word
3 (interface specification, Queues). We stage each of words 0 to 2 together
with the CQ it was written for. A word 3 applies the staged base (words 0 and
1) and the staged size and vector (word 2) only if they were staged for its
own CQ, and every word 3 then drops what is staged. A word 3 written alone
therefore changes only the enable, interrupt and coalescing fields, and the
CQ keeps its base, size and vector. For example, after CQs 0 to 4 are created
in order, the last words 0 to 2 written are CQ 4's, and yet a word 3 that
disables CQ 2 and one that enables it again leave CQ 2's CQEs in CQ 2's
memory. The SQ unit keeps its copy of each CQ's size by the same rule, so the
two units agree on it. The base RAM has no write mask, so a new base needs
both of its words staged for the CQ.

The statistics ``cmd_done`` and ``cmd_error`` pulse when the write response
of a CQE is back and count I/O completions only. The CQE of an admin command
(from SQ 0) is not counted, and the CQE of an I/O command is counted whatever
its write response.

Store shares of the constant-time hold
--------------------------------------

A held result has already given back its task tag, so the hold keeps it in a
store of its own with NumTags entries. With one store for everybody, a domain
whose class means are far apart could fill it, and the result at the input
would then stall every domain and CQ behind it. We give every domain a share
of the store instead (DOM_CT_SHARE) and count each domain's held results in
flops. A domain at its share releases its own oldest held result early and
puts the new one in its place, so the input never waits for store space and
only the flooding domain loses some of its hold.

The oldest held result of a domain is the oldest of the heads of its three
class lists, whose arrival times already sit in flops, so picking it costs
three compares and no search. The pick is registered a cycle ahead to keep
the compares off the release path. The early release takes the output slot
that a passing result would take, and the new result is appended with the
entry index that the released one frees. An early release waits while one of the
domain's lists loads its next head from the link RAM, which takes the cycle
after a release from a list of more than one result.

We also looked at holding per command, in a store indexed by command slot.
The slot floors and caps of the namespaces bound such a store per tenant
too, but it needs an entry per slot, many more than there are tags, and a
command's chunks would no longer wait in the per-domain and per-class lists
that let us check only the list heads. The shares keep the store at the tag
count, keep the lists as they are, and keep the weaker hold inside the
domain that floods it.

Holds with compression
----------------------

This section is specified ahead of its RTL and is not built in this revision.
Compression makes a unique chunk slower by the compression time, about 4,200
cycles, but not a duplicate. If the namespaces that compress and those that
do not shared their domain's means, a duplicate of a namespace without
compression would be held toward a unique mean that it never pays, by over
10%. So with compression the hold keeps the running means and the class
lists per domain and compress mode. A domain then has six means and six
lists, and a result joins the list of its domain, its command's compress
mode and its class. The oldest held result of a domain is the oldest of its
six list heads, picked a cycle ahead as now, with six compares instead of
three.

The holds also grow to about the compression time, so at the full write rate
about 26 results of one domain are held at once, against a share of 16 today.
Every further duplicate would then release one early, and a rewrite of data
that is already stored would complete about 1,700 cycles early. The store
therefore has twice as many entries as there are task tags, and each share
resets to a sixteenth of it.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure with compression
     - Full
     - Layout
   * - Means and class lists per domain
     - 6
     - 6
   * - Hold store entries
     - 512
     - 128
   * - Reset share per domain (DOM_CT_SHARE)
     - 32
     - 8

The tests for this section are to be written with the RTL: the top-level
constant-time test with a probe whose compression time lies far from its
domain's mean, the same with compressing and non-compressing namespaces in
one domain, and a domain that rewrites stored data with compression on,
which checks the 2% target and the early-release count.

Interrupt coalescing
--------------------

Each CQE whose write response came back without error counts toward the
vector of its CQ, if the CQ has interrupts enabled. The vector keeps a state
entry while it has unsignalled CQEs. We use the entry that already holds the
vector, else the entry of the CQ itself, so CQs that share a vector share one
count and one timer. The entry remembers the smallest count and the shortest
nonzero time of the CQs it has counted. It is due when it holds more CQEs
than that count, when its oldest CQE has waited that many ticks of 256
cycles, or when firmware has written word 3 of the CQ whose CQE started it.
A round-robin arbiter picks among due entries, and the request register holds
the vector until ``msix_ready``.

A write response reaches the entry two edges after the unit sees it (one
register in the queue, one for the CQ settings). The entry is cleared when
its request is taken, and a CQE that arrives at that same edge joins the
taken group. The host mux in the top level puts a further register on the B
channel, so a CQE whose response was at the pins two cycles before the take
arrives one edge after the take. We drop that arrival rather than start a new
group with it, because the host already sees the CQE and the request just
taken covers it. A CQE that arrives later starts the next group as usual.
The drop relies on the mux's B register (``HostRegs`` set, as in
``cbg_top``). Without it, a CQE whose response came one cycle before the take
would also count as covered, although the specification puts it in the next
group.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Write response before the take
     - Group
   * - Two or more cycles at the pins (one or more at the unit)
     - Taken group
   * - One cycle or none at the pins (none at the unit)
     - Next group

Numbers for verification
------------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Count trigger
     - count + 1 CQEs in the group
   * - Time tick
     - 256 cycles
   * - Write response taken at the unit to ``msix_valid`` of a new group
     - 4 cycles (5 from the pins)
   * - Cycles after a take without a request of the same vector
     - 3

Tests
-----

The unit testbench (``dv/unit/cq_post``) drives task results and the host
side, and checks every CQE, every freed slot and every MSI-X request. A
request must cover at least one CQE whose write response came one or more
cycles before the take, meet the count or time of the CQs behind it, and no
group may stay unsignalled past its limits. ``irq_edge`` raises
``msix_ready`` one cycle after write responses, so that the last response a
request covers is hit often. ``irq_late_b`` writes pairs of CQEs on one CQ
with count 0 and time 0, their responses three cycles apart and ready held
high, so the first request is taken one cycle after the second response. Each
pair must make exactly one request.

Every test also counts the ``cmd_done`` and ``cmd_error`` pulses against the
I/O CQEs written and those with an error status. ``admin_stats`` completes
22 admin commands, one of them failed, and requires both counts to stay at 0
until I/O commands complete. ``cq_reenable``, ``cq_irq_off`` and
``cq_staged_other`` rewrite word 3 of CQ 2 alone when other words were
staged last: to disable and enable it again, to turn its interrupts off, and
right after words 0 to 2 of CQ 3. Each checks the address of every later CQE
of CQ 2 from its expected entry on, past a wrap of the queue.
``cq_reenable`` then gives CQ 2 a new base and size while it is disabled.

The testbench's constant-time model keeps the held results it expects in the
store and predicts every early release from the shares. ``ct_share`` takes
domain 5 past its share, first with arrivals 40 cycles apart in two classes
so that each early release is matched by its wait, then with a burst of 300
results mixed with held results of domain 6 and results that need no hold.
``ct_share_zero`` gives domain 7 a share of 0, and ``ct_share_over``
oversubscribes the shares and fills the store. All three require the early
releases of every domain to match the model exactly and no result to wait
more than 8 cycles at the input.
