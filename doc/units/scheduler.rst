Partitioned scheduler
=====================

The scheduler (``ksc_scheduler``) issues at most one warp instruction per cycle. It has two stages. Stage 1
computes, from registered state of the other units, which warps may issue and registers the result. Stage 2
picks the oldest eligible warp of each partition and then one partition by the registered partition rank,
and registers the issue packet on ``issue_o``. The scheduler also keeps the 1,024-cycle window, the
per-partition budget, pace and issue counters, the partition rank that every shared arbiter uses, and the
starvation and progress watchdogs. The file list is ``rtl/sched/sched.f``.

Pipeline
--------

A warp whose state allows an issue in cycle *c* leaves the scheduler as follows.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *c*
     - stage 1: eligibility per warp and the collector and budget rules per partition, registered
   * - *c* + 1
     - stage 2: oldest eligible warp per partition (age matrix), one partition by ``rank_o``, the grant;
       ``seq``, ``active_mask_i`` and ``head_i`` of the granted warp are registered
   * - *c* + 2
     - ``issue_o.valid`` is high (the issue cycle *t*); fetch, scoreboard, collector, tracker and slot
       manager act on it
   * - *c* + 3
     - the effects of the issue are visible at the scheduler inputs (``head_i``, ``hazard_free_i``,
       ``trk_avail_i``, ``cu_busy_i``)

Because stage 1 works from state that lags the grants, two issues are not yet visible when stage 1 decides
in cycle *c*: the grant of cycle *c* and ``issue_o`` of cycle *c* (the grant of cycle *c* - 1). Stage 1
removes both warps from its result and counts both issues against free collector units and against the
budget of their partitions. The grant of cycle *c* - 2 issued in cycle *c* - 1 and is already visible in
the inputs of cycle *c*. As a result a warp issues at most once every three cycles, so a dependent
instruction can never pass the scoreboard on state that predates its producer.

Eligibility
-----------

Warp *w* of partition *p* is eligible in stage 1 when all of these hold:

- ``warp_ready_i[w]``, ``head_valid_i[w]`` and ``hazard_free_i[w]``;
- no control instruction of the warp is pending;
- the head is not a memory instruction, or ``trk_avail_i[w]`` is high and *p* has a free memory place
  (see Memory places);
- *w* is neither the grant of this cycle nor the warp of ``issue_o``;
- the state of *p* is RUNNING or DRAINING;
- *p* may take a collector unit;
- *p* is in budget, or it has ``slack_en``;
- the head's pipe has room, or *p* is in budget and no warp of *p* can issue to a pipe with room (see
  Pipe occupancy).

The control-pending bit of a warp is set in the cycle after ``issue_o`` carries a ``PIPE_CTRL`` instruction
of the warp (trapping instructions included) and is cleared in the cycle after ``ctrl_done_i`` for the warp.
Fetch flushes the buffer in the cycle of ``ctrl_done_i``, so stage 1 sees the new head when the bit has
cleared. ``warp_init_i`` clears the bit and the sequence number of its slot.

Stage 2 drops a candidate whose ``warp_ready_i`` has fallen since stage 1, and every candidate of a
partition that is no longer RUNNING or DRAINING, so no new grant follows a kill or a trap.

Stage 1 also registers two flags per partition for the collector rule and the reclaim rule. Both are
cleared for a partition that is not RUNNING or DRAINING.

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when the partition has a warp that
   * - demand
     - passes every test of the list above that is made per warp: ready, valid head, no hazard, no
       control instruction pending, a memory place and tracker entry for a memory head, and neither the
       grant of this cycle nor the warp of ``issue_o``
   * - resident
     - has ``warp_ready_i``

A partition with demand can use the issue slot now except for the collector and pipe rules, which depend on
the other partitions. A resident partition has work, which may be waiting for a result, a control
instruction or memory.

Collector units
---------------

An in-budget partition *p* may take a unit while it holds fewer than its ``cu_min``, or while more units are
free than the unmet minimums of the other in-budget partitions with demand. A partition past its budget
may take a unit for reclaimed work only while more units are free than the unmet minimums of the other
in-budget partitions that are resident. It has no exception below its own minimum. The counts are taken
from ``cu_busy_i`` and ``cu_part_i`` plus the two pending issues.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - held(*q*)
     - busy units with ``cu_part_i`` = *q*, plus pending issues of *q*
   * - free
     - 8 less busy units less pending issues
   * - short(*q*)
     - ``cu_min``\ (*q*) - held(*q*) when positive, else 0
   * - unmet(*q*)
     - short(*q*) when *q* is in budget and has demand, else 0
   * - kept(*q*)
     - short(*q*) when *q* is in budget and resident, else 0
   * - may take, in budget
     - free > 0 and held(*p*) < ``cu_min``\ (*p*), or free > sum of unmet(*q*) over *q* != *p*
   * - may take, reclaimed
     - free > sum of kept(*q*) over *q* != *p*

The in-budget flag, demand and resident used for *q* are those registered by the previous stage-1
decision, one cycle old. This keeps the grant of the current cycle off the path from the unit counts to
``elig_q``. A reservation that starts or ends one cycle late moves at most one unit by one cycle, and the
partition below its minimum can still take the next free unit itself. Units freed after the decision only
add room, so the rule still holds at the issue cycle.

A partition without demand reserves nothing against in-budget work, so under every legal set of minimums
idle partitions cannot keep a RUNNING partition with demand from the units. An example is a partition
with ``CU_MIN`` 0 beside three enabled partitions with minimums 3, 3 and 2 and no warps. A partition with demand still gets its minimum,
because it may take any free unit while it is below it and the others may not take the units it lacks.
Without demand a partition loses its reservation while all its warps wait, for instance on a dependent
result. Other in-budget partitions can then fill the units, and the partition gets its next unit when one
of them hands off. For a memory instruction that waits for its coalescing context this can take as long as
the memory latency of that partition.

Against reclaimed work the reservation is wider. An in-budget partition keeps its unmet minimum for as long
as it has a resident warp, so reclaimed work does not take the units that such a partition lacks for its
minimum while it waits for its next instruction. A unit that reclaimed work took before the partition's
first warp became resident stays with that work until its hand-off. The reclaiming partition's own minimum
reserves nothing for reclaimed work.

Units above an in-budget partition's minimum are not kept from reclaimed work. A partition that needs more
units than its minimum can therefore wait for one that reclaimed work holds. With units held 20 cycles and
a minimum of 2, a partition of two dependent chains issued 276 per window beside a reclaiming partition
against 292 alone, and 292 with a minimum of 8 (``make test-sched``, slack reclaim of idle slots).

Pipe occupancy
--------------

The scheduler counts the INT and FMA instructions between ``issue_o`` and their retire on
``retire_i[RetireInt]`` or ``retire_i[RetireFma]``. A pipe has room while its count, with ``issue_o`` of
the current cycle, is below ``FlightCap`` (8). At full rate a pipe holds about six instructions between
issue and retire, and the two more cover its staging queue. The grant of the current cycle is not counted,
so a pipe can reach nine.

A warp whose head goes to a pipe without room is eligible only when its partition is in budget and no
other warp of the partition is eligible with a head for a pipe with room (the other pipe, memory or
control). When one pipe is saturated, this keeps collector units from filling with instructions that wait
for it while the other pipe runs dry. A younger warp can therefore issue ahead of an older warp of its
partition whose pipe is full. For an in-budget partition the rule never removes the last candidate, so it
only reorders the partition's own warps. A partition past its budget issues only to a pipe with room.

On the throughput mix (``make test-top-throughput``, seed 1) the measured rate is 0.880 warp instructions
per cycle, and 0.906 once all 24 warps are running (README, Measured results). Without the two rules the
same test measured 0.30 on earlier RTL.

Memory places
-------------

``mem_credit_i[p]`` is the number of free places (0 to 3) in partition *p*'s memory instruction queue,
registered in the memory pipe. A place is taken in the issue cycle of a memory instruction, so the credit
shows an issue from the cycle after it. When stage 1 decides in cycle *c*, two memory issues of *p* may
not be shown yet: ``issue_o`` of cycle *c* and the grant of cycle *c*, which issues in cycle *c* + 1. Stage
1 lets a memory head of *p* through only when

  ``mem_credit_i[p]`` > (``issue_o`` in cycle *c* is a memory instruction of *p*) + (the grant of cycle *c*
  is a memory instruction of *p*)

so the issue in cycle *c* + 2 always finds a free place. Places returned after the decision only add room.
Warps of one partition can thus issue memory instructions back to back while places remain, and never
more than ``MemCredits`` (3) are held.

Window and budget
-----------------

The window counter runs free from reset. An issue counts in the window that holds its issue cycle, so an
issue in position 1,023 counts in the ending window and an issue in position 0 in the new one. Stage 1
decides for an issue two cycles later, so it counts budget use as follows.

.. list-table::
   :header-rows: 1

   * - Position of stage 1
     - Issue lands in
     - Use counted against the budget
   * - 0 to 1,021
     - the same window
     - issues so far + ``issue_o`` + the grant of this cycle
   * - 1,022
     - position 0 of the next window
     - none
   * - 1,023
     - position 1 of the next window
     - the grant of this cycle

A partition is in budget when this use is below its budget. ``budget``, ``level`` and ``slack_en`` are
sampled from ``part_cfg_i`` at position 1,021, because the stage-1 decision of position 1,022 is already
for the next window. The budget and level of the running window are copied from that sample at the start of
position 0. In the first cycle after reset all of them are loaded from ``part_cfg_i`` directly.

In-budget partitions are served first. A partition past its budget issues only when it has ``slack_en`` and
no in-budget partition has demand, taken from the registered flags of the same stage-1 decision (see Slack
reclaim). Such an issue has ``reclaimed`` = 1.

``issued_o`` and ``reclaimed_o`` hold the counts of the last complete window and change at the start of
position 0.

Slack reclaim
-------------

A reclaimed issue takes only a slot that the in-budget partitions left idle. A cycle in which an in-budget
partition has demand but no candidate, because the collector rule refused it a unit or its pipe is full,
is not idle, and stage 2 grants nothing in it rather than a reclaimed issue. The reclaimed instruction
must then not take from the in-budget partitions anything that they could use later. The scheduler bounds
this with three rules: the unit rule for reclaimed work above, a pipe with room for every reclaimed INT or
FMA head, and the reclaim rule of stage 2. The units downstream rank every request with ``rank_key``, in
which any in-budget instruction goes ahead of any reclaimed one, so a reclaimed instruction never wins an
arbitration against waiting in-budget work. What it can still hold is listed below.

.. list-table::
   :header-rows: 1

   * - Structure
     - What a reclaimed instruction can hold, and its bound
   * - collector unit
     - only a unit beyond the unmet minimums of the resident in-budget partitions
   * - bank read ports
     - one read a cycle per bank, granted only when no in-budget unit requests the bank. A unit of the
       same warp behind it lends it its in-budget class (Collector, Rank inheritance)
   * - staging queue and dispatch
     - one of the two places of its pipe, and the pipe for the two cycles of its halves once started.
       The pipe had fewer than ``FlightCap`` instructions in flight when it was granted
   * - result pool and bank write port
     - one of the five entries of its pipe, taken at dispatch, and the write port only when no better
       entry is eligible. The pool lends a full pool's rank to its entries (Writeback, Rank lending)
   * - memory queue, coalescer context and tags
     - its own partition's places, context and tag quota. The quotas sum to at most 64
   * - memory pipe's queue pick and request port
     - a queue that holds only reclaimed instructions ranks below every queue with in-budget work
   * - divergence unit
     - its own partition's queue, served after every in-budget head

Two costs remain that these rules bound but do not remove. A reclaimed entry that has started its two
dispatch cycles is not stopped, so an in-budget entry that reaches the staging queue in its second cycle
waits one cycle. Reclaimed entries also keep their staging places and pool entries until no better entry
is eligible. Their number is limited by the pipe count, because a reclaimed head is granted only while
fewer than ``FlightCap`` INT or FMA instructions, in-budget ones included, are in flight in its pipe. No
test has shown either cost to take an issue from an in-budget partition, and none has shown that it
cannot.

Window number
-------------

The scheduler numbers its windows with a counter of ``WinTagW`` (8) bits that is 0 in the first window
after reset and steps at the start of every position 0, wrapping from 255 to 0. All units leave reset on the
same edge, so window 0 holds the first 1,024 cycles after the core leaves reset.

``issue_o.win`` is the number of the window that holds the issue cycle, the cycle in which
``issue_o.valid`` is high. This is the window whose ``issued_o`` and ``reclaimed_o`` count the issue. An
issue in position 1,023 carries the number of the ending window and an issue in position 0 the number of
the new one. ``issue_o.win`` is registered with the rest of the issue packet, from the window number of
the grant cycle plus one when the grant cycle is position 1,023.

Partition rank
--------------

``rank_o`` is registered. It is computed in every cycle from the window's level, the issue count so far and
the pace accumulator, and ``rank_o.in_budget[p]`` is the issue count below the window's budget.

.. list-table::
   :header-rows: 1

   * - Order
     - Rule
   * - 1
     - higher ``level`` first
   * - 2
     - behind pace first: issues so far x 1,024 < budget x elapsed cycles, where the accumulator adds the
       budget once per cycle and is cleared at position 0
   * - 3
     - rotating pointer: the partition after the last granted one first, then in increasing order

``rank_o.pos[p]`` is the number of partitions ahead of *p*. Because the rank is computed one cycle ahead,
``rank_o`` in position 0 still reflects the previous window, and a new level is seen from position 1.

Watchdogs
---------

Both watchdogs count per partition and are off when their limit in ``part_cfg_i`` is zero. Each pulses its
output for one cycle when its count reaches the limit, and then holds until it is cleared.

.. list-table::
   :header-rows: 1

   * - Watchdog
     - Counts a cycle when
     - Cleared when
   * - starvation (``starve_wd_o``)
     - the partition is in budget, has a stage-2 candidate and is not granted
     - the partition is granted
   * - progress (``progress_wd_o``)
     - a warp of the partition has ``warp_ready_i`` and no ``retire_i`` lane retires for the partition
     - the partition retires, or it has no ready warp

A warp is taken as resident while ``warp_ready_i`` is high, so a warp that has exited or trapped does not
hold the progress watchdog.

Assertions
----------

The module asserts that at most one warp is granted per cycle, that the grant was eligible in stage 1, that
an issued warp was ready with a valid head and no hazard two cycles before its issue, that no warp issues
while its control instruction is pending or twice within three cycles, that no issue without ``reclaimed``
exceeds the window's budget, that a reclaimed grant happens only when no live in-budget partition has
demand, that a unit is free at every issue, that a memory issue of a partition always finds a place by
the credit of two cycles before less the memory issues of that partition in the two cycles before, that
``issue_o.win`` is the window number of the issue cycle, that the pending count never oversubscribes the
collector, that the rank positions are distinct, and that no INT or FMA retire arrives with nothing of its
pipe in flight and no pipe count overflows.

Testbench
---------

``make -f dv/unit/sched/sched.mk test-sched`` runs ``tb_ksc_scheduler``. Its environment models the
instruction buffers, the scoreboard with a chosen write-back latency, the collector units with a chosen
hold time, the INT and FMA retires a chosen time after the unit is released, and the control completions,
all from the contract. It checks every issue against that model
(the head of the warp, its sequence number, no pending source or destination, no pending control
instruction, a free unit and the collector rule, budget and reclaim rules), compares ``rank_o`` with a
model of the rank in every cycle and compares ``issued_o`` and ``reclaimed_o`` at every window end.
It models the memory queue places as the memory pipe keeps them, ``MemCredits`` (3) per partition taken
at issue and returned a chosen time later, and fails a memory issue that finds no free place. It compares
``issue_o.win`` of every issue with a window counter that starts at 0 after reset and steps at every
position 0.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - dependent chains
     - four warps of two partitions with dependent instructions and control instructions, latencies 1 and
       6, and one warp alone, issue each instruction once and in order
   * - budget boundary
     - with a budget of 16 and four ready warps, the start cycle is swept so that the budget runs out on
       every position from 1,019 to 1,023 and later; issues are back to back until the budget is spent, the
       next window issues from position 0, and a partition still in budget issues through position 1,023
   * - budget change
     - a budget written in mid-window applies from the next window only
   * - slack reclaim
     - partition 0 (budget 8, slack on) takes all 1,008 slots that partition 1 (budget 8) leaves
   * - collector limits
     - with units held 30 cycles, every partition reaches its minimum and no issue breaks the rule; with
       partitions 1 to 3 disabled, partition 0 takes all eight units
   * - pipe occupancy
     - six older INT warps beside four FMA warps keep at most nine INT instructions in flight while both
       pipes issue; with INT warps only, the partition keeps issuing past the limit
   * - pipe occupancy order
     - with eight FMA (or INT) instructions in flight and retires held, a younger warp for the other pipe
       and a younger memory warp issue ahead of an older warp for the full pipe; with seven, the warps
       issue in age order
   * - rank order
     - a level-3 partition takes the first 100 issues, and equal levels share half a window by budget
       within six issues
   * - memory places
     - four memory warps of partition 0 beside INT warps, with each place returned 1 to 13 cycles after
       its issue, never issue without a place and never take a fourth. From a return after 5 cycles on,
       the partition fills all three places and issues memory instructions back to back
   * - window number
     - over 258 windows, every issue carries the number of the window of its issue cycle, including
       issues in positions 1,022, 1,023, 0 and 1 and the wrap from 255 to 0
   * - watchdogs
     - a starved partition and a partition without retires (memory instructions, so nothing retires) each
       pulse once at their limit; regular retires keep the progress watchdog quiet

Limits
------

A single warp issues at most once every three cycles. The rank and the budget sample follow the window by
one and two cycles as described above. ``FlightCap`` is fixed for the pipe depths, staging depth and pool
size of this build.
