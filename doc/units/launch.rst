Launch distributor and completion merge
=======================================

With two sub-cores, every launch from the core's port enters the launch distributor
(``ksc_launch_dist``), which places each CTA whole on one sub-core and passes its warps to that
sub-core's slot manager. The completions of the two slot managers and of the distributor itself are
joined onto the core's completion port by the completion merge (``ksc_done_merge``). With one sub-core
neither module is built. The file list is ``rtl/launch/launch.f``. Both modules use ``ksc_fifo`` and
``ksc_rr_arb`` from ``rtl/common``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ksc_launch_dist``
     - per partition: two-entry launch queue, head sequencer, table of CTAs in progress, warps still to
       come per sub-core. Owned-slot counts, hand-off arbitration per sub-core, completion register
   * - ``ksc_done_merge``
     - registered grant over three completion inputs, passed on in rotation

Ports of the distributor
------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 6 66

   * - Signal
     - Dir
     - Description
   * - ``launch_valid_i``, ``launch_i``, ``launch_ready_o[4]``
     - 
     - the core's launch port. ``launch_ready_o`` is a register
   * - ``part_cfg_i[4]``
     - in
     - partition state from the safety manager
   * - ``core_cfg_i[2]``
     - in
     - slot owners of each sub-core
   * - ``rf_init_done_i[2]``, ``region_zeroed_i[2][4]``
     - in
     - end of each register file's init sweep and of each region clear
   * - ``sc_resident_i[2][4]``
     - in
     - ``part_resident_o`` of each sub-core
   * - ``free_slots_i[2][4]``
     - in
     - ``free_slots_o`` of each sub-core
   * - ``sc_launch_valid_o[2]``, ``sc_launch_o[2]``, ``sc_launch_ready_i[2][4]``
     - 
     - one launch toward each sub-core's slot manager
   * - ``dist_done_valid_o``, ``dist_done_o``, ``dist_done_ready_i``
     - 
     - REJECTED and KILLED completions of the distributor, to the merge
   * - ``part_resident_o[4]``
     - out
     - a queued launch, a completion not yet accepted, or the ready bit. ORed by the top into the
       safety manager's ``part_resident_i``

Launch queue
------------

Each partition has a two-entry queue. ``launch_ready_o[p]`` is set for the next cycle when partition p
is RUNNING, or DRAINING while either sub-core reports it resident or its distributor queue holds a
launch, both region clears and both init sweeps have finished, and the queue still has room after this
cycle's push. A pop of this cycle is left out, so a freed place is offered one cycle later, as in the
slot manager. The sub-cores' ready bits, free-slot counts and the completion handshake never reach
``launch_ready_o``.

``part_resident_o[p]`` includes the ready bit. A launch taken in the last cycle before a drain or kill
ends therefore keeps the partition from being disabled at the same edge.

A queue entry leaves the queue when its launch is handed to a sub-core, or when the distributor's
completion for it is accepted.

Placement
---------

A head sequencer per partition looks at the head of its queue and registers one decision. The rows are
taken in order:

.. list-table::
   :header-rows: 1

   * - Head
     - Decision
   * - partition not RUNNING or DRAINING
     - complete KILLED
   * - its CTA index has a CTA in progress in the partition
     - the sub-core of that CTA
   * - partition DRAINING (a first warp)
     - complete REJECTED, no table entry
   * - neither sub-core owns ``cta_warps`` slots of the partition
     - complete REJECTED
   * - a sub-core that owns enough slots has room
     - of those with room, the one with more room, sub-core 0 on a tie
   * - otherwise
     - no decision. The head is looked at again in the next cycle

The room of a sub-core is ``free_slots_i[s][p]`` less the warps still to come of the partition's CTAs
in progress on that sub-core. It is a signed number and can fall below zero. A sub-core has room for a
new CTA when its room is at least ``cta_warps``. A first warp without room anywhere therefore waits at
the head of its queue, and the later launches of its partition wait behind it, until slots free up or
the partition leaves RUNNING. Because the launcher sends a CTA's warps one after another, the warps
that free those slots never wait behind it. A new CTA with ``cta_warps`` above 0 opens its table entry
with the sub-core and ``cta_warps`` warps to come, and adds them to that sub-core's count. Each warp of the CTA that leaves the distributor (handed off, or rejected
in a drain) takes one away from the entry at once, and the entry closes at zero. The warp leaves the
sub-core's count one cycle later, because ``free_slots_i`` counts a sub-core's launch queue as it was in
the cycle before. The room is therefore exact in every cycle. A first warp with ``cta_warps`` of 0 opens no
entry. It is placed on a sub-core whose room is not negative, and its slot manager rejects it. Every other launch check (register count,
mask, region, a drain) is left to the slot manager.

Owned-slot counts are registered from ``core_cfg_i``, one cycle late, which is harmless because owners
change only while their partitions are disabled. The warps-to-come counts are kept as counters beside
the table, so the compare chain is a 10-bit subtraction per sub-core, the room test against
``cta_warps`` and the comparison of the two rooms, all side by side. The decision
itself is registered, and the hand-off follows one cycle later at the earliest. A partition therefore
hands off at most one launch every two cycles, well above what a slot manager takes.

Hand-off
--------

A placed head waits for ``sc_launch_ready_i[s][p]`` of its sub-core. Each sub-core gets at most one
launch per cycle, chosen from the waiting partitions in rotation, so a launch waiting for room blocks
only later launches of its own partition. ``sc_launch_valid_o[s]`` depends on
``sc_launch_ready_i[s]``, which is a register in the slot manager, and on nothing else from outside.

The hand-off reads no partition state, to keep the safety manager's registers off the path to the
sub-core. In the first cycle of a kill or halt, the slot manager's ready bit can still be high and the
launch is handed off. The slot manager then completes it KILLED, as it does any launch taken in that
cycle.

Kill, halt and drain
--------------------

While a partition is KILLING or HALTING (or otherwise neither RUNNING nor DRAINING), its queued
launches are completed KILLED, head first, and its table of CTAs in progress and its warps-to-come counts
are cleared. A CTA index therefore starts a new CTA after a kill, a halt or the end of a drain. A head
whose REJECTED completion has already been decided keeps it, whether the completion register already
offers it or it still waits for its turn there, so that a launch never gets a second completion and the
offered record never changes.

While a partition drains, a first warp is completed REJECTED by the distributor and opens no table
entry, so no record of it outlives the drain. A later warp of a CTA in progress, and a first warp placed
before the drain began, is handed off as usual to a sub-core that still holds
something of the partition. A sub-core that holds nothing of a draining partition keeps its launch
port closed for good, so a head placed there is completed REJECTED by the distributor. Such a launch is
the later warp of a CTA whose earlier warps have all completed on that sub-core.

Completions of the distributor
------------------------------

A head sequencer with a completion waits for the distributor's completion register, which is loaded
from the waiting partitions in rotation whenever it is empty or accepted. The record carries the
launch ID and partition, ``subcore`` 0, ``slot`` 0, cause TRAP_NONE and PC 0, and stays unchanged until
``dist_done_ready_i``. The queue entry is freed in the cycle of acceptance.

Completion merge
----------------

``ksc_done_merge`` takes sub-core 0, sub-core 1 and the distributor as inputs 0 to 2. Each input holds
its valid and record until it is accepted. A grant register names one input. The merge offers that
input's record on ``done_o``, raises ``done_valid_o`` while that input is valid, and passes
``done_ready_i`` to that input's ready alone. ``done_o.subcore`` is set to the input's sub-core, 0 for the
distributor. The readies therefore depend on ``done_ready_i`` and the grant register only, and no input's
valid reaches any ready. The ready of the granted input can be high while it offers nothing, and the slot
managers and the distributor take a completion only when valid and ready are both high.

The grant for the next cycle is chosen at every edge:

.. list-table::
   :header-rows: 1

   * - In this cycle
     - Grant in the next cycle
   * - the granted input is valid and ``done_ready_i`` is low
     - unchanged
   * - otherwise, another input is valid
     - the first valid input after the granted one, in the order 0, 1, 2, 0
   * - otherwise
     - unchanged

An input that is the only one with completions keeps the grant and delivers one completion per cycle.
With several inputs valid, the grant passes on at every acceptance, so an input that stays valid is taken
within three acceptances. While the granted input offers nothing, a record that arrives on another input
is offered one cycle later, after the grant has moved to it, so the port stays idle for that cycle. An
offered record stays on ``done_o`` until it is accepted, because the grant does not move while it waits.
Completions of one input leave in the order of that input, and the merge adds no cycle to an input that
holds the grant.

Timing
------

``make synth-unit UNIT=ksc_launch_dist`` gave 7,511 cells (1,497 registers), 1,075.2 um2 and a
synthesis slack of 164.6 ps at 2,500 ps. The internal register-to-register slack was 705.9 ps, on the
path from a queue pointer through the room compare to a warps-to-come counter. The worst path runs from
``sc_launch_ready_i`` through the hand-off arbitration and the four-way launch multiplexer to
``sc_launch_o``. Under the unit's generic port budgets (40% of the period at each end), the layout
estimate of that path misses by 25.5 ps. Inside the core the path starts at the slot manager's ready
register and ends at its launch queue. ``make synth-unit UNIT=ksc_done_merge`` gave 88 cells (4
registers) and a synthesis slack of 392.9 ps, from ``dist_done_i`` to ``done_o``. Its only paths from port
to port are the selection of the granted valid and record and the gating of ``done_ready_i``.

Checks
------

The distributor asserts, per partition, no push into a full queue and no pop of an empty one, a queue
head held while it waits or completes, the warps-to-come counters equal to the sum of the table and the warp that left in the cycle before, the
table cleared outside the running states, and on every hand-off that the sub-core is ready and resident,
owns at least the CTA's warps (the first warp's ``cta_warps``) of the partition, and is the CTA's
sub-core. A shadow of the sub-core of each open CTA's first hand-off checks that every later warp of
that CTA goes to the same sub-core. The room of a first warp's sub-core is registered at its placement,
recounted from the table rather than the counters, and checked to be at least ``cta_warps`` at the
hand-off. No first warp is placed while its partition drains. On the completion port it asserts a stable record until acceptance, status KILLED or REJECTED,
the fixed fields, and a record that matches its queue head. It also asserts that no launch is taken for
a DISABLED or HALTED partition or before both init sweeps. The merge asserts a one-hot grant, a stable
``done_o`` and grant until acceptance, at most one ready and none without ``done_ready_i``, a waiting input
offered in the next cycle, a grant that passes to a waiting input at each acceptance and stays with a lone
input, and the hold rule on each of its inputs.

Testing
-------

``make test-launch`` runs ``dv/unit/launch/tb_ksc_launch.sv`` once per seed of ``LAUNCH_SEEDS`` (1, 2
and 3 by default), with ``LAUNCH_COUNT`` random launches (6,000 by default), in ``build/launch``. The
testbench connects the distributor to the merge and models two sub-cores, each with a two-entry launch
queue per partition, a registered ready bit with random backpressure that closes for a draining
partition it holds nothing of, warps that run for random times, and completions with random ``subcore``
and ``slot`` fields that the merge must replace. In the slot-model cases, the free-slot inputs are
counted from the modelled sub-cores with the slot manager's delay (a hand-off shows two cycles later), a
warp starts only on a free owned slot, and a warp finishes only once every warp of its CTA has started
in the same sub-core, as at a barrier. A CTA split over the sub-cores then never finishes. It also models the safety manager's state changes
from the residency outputs, the region clears and two init sweeps that end at different times.

A reference model in the testbench, written from the interface specification and the timing in this
chapter, keeps each queue, the CTA table and the warps to come, and checks in every cycle the launch
ready bits, ``part_resident_o``, every hand-off (eligible head, sub-core, payload, owned slots), that a
sub-core with an eligible head gets a launch in that cycle, that no eligible head waits more than three
cycles, every distributor completion and the hold rules of both completion ports, against a model of the merge's grant. At the end it checks
exactly one completion per accepted launch.

Directed cases run first:

* a CTA placed while one sub-core's slots of the partition are full, a CTA that fits neither sub-core, a
  tie, later warps that follow their CTA against the free slots, a CTA index reused after its CTA ended,
  and warps still to come that turn a placement
* a kill and a halt with both queue entries full and the completion port stalled
* a drain whose followers go to a busy sub-core and to one that holds nothing
* with the slot model, three CTAs of 5 warps and then three of 6 warps sent back to back to partition 0,
  which owns 8 slots in each sub-core. Each CTA must run whole on one sub-core, the first on sub-core 0
  and the second on sub-core 1, and the third must be handed off only after a slot has freed
* with the slot model, a first warp and a later warp of one CTA during a drain, both completed REJECTED
  by the distributor. After the re-enable the same CTA index is launched as a CTA of 6 warps, once with
  the reset owners and once after partition 2 has taken partition 3's slots in sub-core 1 and given its
  own in sub-core 0 to partition 3. A CTA of 12 warps must then wait for the 6-warp CTA on sub-core 1
* a REJECTED completion held under a completion stall of 60 cycles, followed by a kill and, separately,
  a halt, with a second launch queued behind it. Each is run with the REJECTED record on the port and
  with it waiting behind another partition's record. The REJECTED record must survive, the queued
  launch must be KILLED, and each launch must get exactly one completion

The random part then mixes launches on all partitions, with the warps of each partition's CTAs sent one
after another, random free-slot counts, slot owners moved between disabled partitions, launches withdrawn
while their ready bit is low, and kills, halts, drains and enables. A kill can cut a CTA, whose later
warps then open a table entry that never closes, and a first warp can then wait for room until the next
kill. At the end of the random part, the testbench therefore kills a running partition whose head has
waited more than 300 cycles and reports how often it did.

``make test-launch BUILD=build/launch2 LAUNCH_SEEDS="1 2 3 4 5 6 7 8 9 10"`` passes with 6,000 random
launches per seed. Across the ten seeds, first warps waited for room for 8,344 to 19,709 cycles per
seed, and the end-of-test kill was needed twice (seeds 1 and 8).

Six deliberate test bugs were applied to copies of the distributor and run with seed 1 and 3,000 random
launches. Five were reported: the placement without a room check (the previous rules), a room compare
made unsigned, the tie given to sub-core 1, a first warp placed during a drain, and a kill that turns a
waiting REJECTED into KILLED. The sixth chose among the sub-cores that can hold the CTA rather than
among those with room. It is equivalent to the design, because a sub-core with more room than one with
room also has room. A further copy that sent followers of odd CTA indices by free slots instead of to
their CTA was reported by the ``CtaOneSubCore`` and ``FirstWarpHasRoom`` assertions as well as the
testbench. These bugs are not rows of ``make mutants``. The fifteen deliberate test bugs that were run
against the earlier placement rule, which had no room check, were not run again.
