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
       ``trk_avail_i``, ``cu_busy_i`` or ``cu_reclaim_busy_i``)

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
- *p* is in budget and may take an ordinary collector unit, or *p* is past its budget, has ``slack_en``
  and finds the reclaim unit free (see Collector units);
- *p* is past its budget, or the head's pipe has room, or no warp of *p* can issue to a pipe with room (see
  Pipe occupancy).

The control-pending bit of a warp is set in the cycle after ``issue_o`` carries a ``PIPE_CTRL`` instruction
of the warp (trapping instructions included) and is cleared in the cycle after ``ctrl_done_i`` for the warp.
Fetch flushes the buffer in the cycle of ``ctrl_done_i``, so stage 1 sees the new head when the bit has
cleared. ``warp_init_i`` clears the bit and the sequence number of its slot.

Stage 2 drops a candidate whose ``warp_ready_i`` has fallen since stage 1, and every candidate of a
partition that is no longer RUNNING or DRAINING, so no new grant follows a kill or a trap.

Stage 1 also registers a demand flag per partition for the collector rule and the reclaim rule. It is set
when the partition is RUNNING or DRAINING and has a warp that passes every test of the list above that is
made per warp: ready, valid head, no hazard, no control instruction pending, a memory place and tracker
entry for a memory head, and neither the grant of this cycle nor the warp of ``issue_o``. A partition with
demand can use the issue slot now except for the collector and pipe rules, which depend on the other
partitions.

Collector units
---------------

The collector has ``NumCu`` (8) ordinary units and one reclaim unit. An in-budget issue takes an ordinary
unit and a reclaimed issue takes the reclaim unit, so the two kinds of work never compete for a unit.

An in-budget partition *p* may take an ordinary unit while it holds fewer than its ``cu_min``, or while
more units are free than the unmet minimums of the other in-budget partitions with demand. The counts are
taken from ``cu_busy_i`` and ``cu_part_i`` plus the pending issues that are not reclaimed.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - held(*q*)
     - busy units with ``cu_part_i`` = *q*, plus pending in-budget issues of *q*
   * - free
     - 8 less busy units less pending in-budget issues
   * - short(*q*)
     - ``cu_min``\ (*q*) - held(*q*) when positive, else 0
   * - unmet(*q*)
     - short(*q*) when *q* is in budget and has demand, else 0
   * - may take
     - free > 0 and held(*p*) < ``cu_min``\ (*p*), or free > sum of unmet(*q*) over *q* != *p*

The in-budget flag and demand used for *q* are those registered by the previous stage-1 decision, one
cycle old. This keeps the grant of the current cycle off the path from the unit counts to ``elig_q``. A
reservation that starts or ends one cycle late moves at most one unit by one cycle, and the partition below
its minimum can still take the next free unit itself. Units freed after the decision only add room, so the
rule still holds at the issue cycle.

A partition without demand reserves nothing, so under every legal set of minimums idle partitions cannot
keep a RUNNING partition with demand from the units. An example is a partition with ``CU_MIN`` 0 beside
three enabled partitions with minimums 3, 3 and 2 and no warps. A partition with demand still gets its
minimum, because it may take any free unit while it is below it and the others may not take the units it
lacks. Without demand a partition loses its reservation while all its warps wait, for instance on a
dependent result. Other in-budget partitions can then fill the units, and the partition gets its next unit
when one of them hands off. For a memory instruction that waits for its coalescing context this can take as
long as the memory latency of that partition.

A partition past its budget with ``slack_en`` may issue only while the reclaim unit is free, which stage 1
takes as ``cu_reclaim_busy_i`` low, ``issue_o`` not reclaimed and the grant of this cycle not reclaimed. The
collector raises ``cu_reclaim_busy_i`` in the cycle after a reclaimed issue and lowers it in the cycle after
the hand-off, like ``cu_busy_i``. At most one reclaimed instruction is therefore between the grant and its
hand-off. A reclaimed issue in cycle *t* that keeps ``cu_reclaim_busy_i`` high for *h* cycles allows the
next reclaimed issue in cycle *t* + *h* + 3 at the earliest. An in-budget partition with ``slack_en`` takes ordinary units
by the rule above and never the reclaim unit.

Pipe occupancy
--------------

The scheduler counts the in-budget INT and FMA instructions between ``issue_o`` and their retire on
``retire_i[RetireInt]`` or ``retire_i[RetireFma]``. An issue with ``reclaimed`` set and a retire with
``retire_i[...].reclaimed`` set are not counted, because reclaimed work has its own staging place and pool
entry in each pipe. A pipe has room while its count, with ``issue_o`` of the current cycle, is below
``FlightCap`` (8). At full rate a pipe holds about six instructions between issue and retire, and the two
more cover its staging queue. The grant of the current cycle is not counted, so a pipe can reach nine.

A warp of an in-budget partition whose head goes to a pipe without room is eligible only when no other
warp of the partition is eligible with a head for a pipe with room (the other pipe, memory or control).
When one pipe is saturated, this keeps collector units from filling with instructions that wait for it
while the other pipe runs dry. A younger warp can therefore issue ahead of an older warp of its partition
whose pipe is full. The rule never removes the last candidate, so it only reorders the partition's own
warps. It does not apply to a partition past its budget.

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

In-budget partitions are served first. A partition past its budget issues only when it has ``slack_en``, the
reclaim unit is free and no in-budget partition has demand, taken from the registered flags of the same
stage-1 decision (see Slack reclaim). Such an issue has ``reclaimed`` = 1.

``issued_o`` and ``reclaimed_o`` hold the counts of the last complete window and change at the start of
position 0.

Slack reclaim
-------------

Reclaimed work never changes the cycle of any event of an in-budget instruction of another partition. A
partition with budget 0 and ``slack_en`` set therefore leaves every other partition's issues and retires
exactly where they are with its ``slack_en`` clear. The scheduler keeps its part of this rule as follows.

.. list-table::
   :header-rows: 1

   * - State
     - Rule
   * - issue slot
     - a reclaimed grant comes only in a cycle in which no in-budget partition has a candidate or demand. A
       cycle in which an in-budget partition has demand but no candidate, because the collector rule
       refused it a unit or its pipe is full, is not idle, and stage 2 grants nothing in it
   * - collector units
     - a reclaimed issue takes only the reclaim unit, and the ordinary counts leave out a pending reclaimed
       issue or grant
   * - pipe counts
     - reclaimed issues and retires are left out of the ``FlightCap`` counts
   * - rotating pointer
     - moves only on in-budget grants
   * - pace and issue counters
     - kept per partition. A partition past its budget is never behind pace, so its reclaimed issues leave
       its rank key, and with it the position of every other partition, unchanged
   * - watchdogs
     - per partition; the starvation count of a partition ignores grants of the others

The units downstream give reclaimed work its own copy of every structure it holds for more than a cycle,
and rank it below in-budget work in every per-cycle arbiter. Within one partition, a reclaimed instruction
can still delay an in-budget one of its own warp or partition, which only happens for a partition with a
nonzero budget at a window boundary. A request held at a port of the core until accepted cannot be
withdrawn, so the rule also depends on the I-cache and the memory keeping their ready high (Fetch, Timing
and limits).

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
     - rotating pointer: the partition after the last one granted in budget first, then in increasing order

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
demand and the reclaim unit is neither busy nor taken by ``issue_o``, that an ordinary unit is free at every
in-budget issue and the reclaim unit at every reclaimed one, that the rotating pointer moves only on
in-budget grants, that a memory issue of a partition always finds a place by
the credit of two cycles before less the memory issues of that partition in the two cycles before, that
``issue_o.win`` is the window number of the issue cycle, that the pending count never oversubscribes the
collector, that the rank positions are distinct, and that no INT or FMA retire arrives with nothing of its
pipe in flight and no pipe count overflows.

Testbench
---------

``make -f dv/unit/sched/sched.mk test-sched`` runs ``tb_ksc_scheduler``. Its environment models the
instruction buffers, the scoreboard with a chosen write-back latency, the collector units with a chosen
hold time, the reclaim unit with the same hold time and its ``cu_reclaim_busy_i``, the INT and FMA
retires with their ``reclaimed`` bit a chosen time after the unit is released, and the control completions,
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
     - partition 0 (budget 8, slack on) issues its 8 in budget and then reclaims, with units held 2
       cycles, every fifth cycle of the window (one issue per hold of the reclaim unit plus 3 cycles); no
       reclaimed issue finds the reclaim unit busy
   * - slack reclaim beside a partition at its minimum
     - partition 2, past its budget, reclaims nothing while partition 0 has ready warps in budget
   * - slack reclaim and pipe occupancy
     - beside reclaimed INT work of a partition with budget 0, two dependent INT chains with slow retires
       issue as often as alone with the same in-budget pipe count; with the INT pipe full and INT warps in
       budget waiting, no FMA work is reclaimed
   * - slack reclaim of idle slots
     - partition 2 (budget 0, slack on) reclaims beside partition 0's dependent chains, and partition 0
       issues in exactly the same cycles as alone over two windows. Four cases: units held 2 cycles with a
       minimum of 2, 20 cycles with minimums of 8 and 2, and four chains (two INT, two FMA) with a minimum
       of 0 and retires 12 cycles after the hand-off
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
