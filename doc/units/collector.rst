Operand collector
=================

The operand collector (``ksc_collector``) holds every issued instruction from its issue cycle until it
leaves for the INT pipe, the FMA pipe, the memory pipe or the divergence unit. It contains eight ordinary
collector units and one reclaim unit, each with three operand slots of 1,024 bits, one bank read arbiter
per register bank, and a staging queue with half-warp dispatch for each of the INT and FMA pipes. Each
staging queue has two ordinary places and one reclaim place. In-budget instructions use only the ordinary
units and places, and reclaimed instructions (``reclaimed`` set at issue) only the reclaim unit and the
reclaim places (see Reclaimed work). The file list is ``rtl/cu/cu.f``, and the collector also needs
``ksc_age_matrix`` from the common blocks.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``ksc_cu_pkg.sv``
     - types and functions shared by the collector's modules
   * - ``ksc_collector.sv``
     - the top of the unit: input registers, unit state, operand slots and status outputs
   * - ``ksc_cu_issue.sv``
     - allocation, register translation, region check, operand fill and the execution mask
   * - ``ksc_cu_order.sv``
     - age order, read order within a warp, memory order within a partition and the inherited rank keys
   * - ``ksc_cu_choose.sv``
     - the grant to the best-ranked of a set of requesting units, used by every bank read arbiter and
       every route
   * - ``ksc_cu_bank_read.sv``
     - bank read arbitration and the tags that follow each read to its return
   * - ``ksc_cu_handoff.sv``
     - the choice of one unit per route, ``mem_in_o``, the control register and both staging queues
   * - ``ksc_cu_staging.sv``
     - one staging queue with half-warp dispatch, used once for each of the INT and FMA pipes

The collector's modules take their sizes as parameters, and the core uses the defaults. The hand-off
proof sets ``Units`` to 4 (see ``doc/formal.rst``). The reclaim unit (``ReclaimUnits`` = 1 in ``ksc_pkg``)
follows the ordinary units, so the age matrix and the arbiters cover ``Units`` + 1 units.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Sizes
   * - ``Units``
     - ``NumCu`` (8)
     - ordinary collector units, ``cu_busy_o`` and ``cu_part_o``
   * - ``Parts``
     - ``NumParts`` (4)
     - ``part_cfg_i``, ``part_flush_i`` and ``part_busy_o``. Every issue must name a partition below
       ``Parts``

Pipeline
--------

An instruction issued in cycle *t* moves through the collector as the table shows. The cycles are the
earliest possible and are reached when no bank is busy and the staging queue has room.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *t*
     - allocate the lowest free unit, translate ``ra``, ``rb``, ``rc`` and ``rd`` to bank and row, check the
       rows against the partition's region. The register file registers the warp's predicate read.
   * - *t* + 1
     - the predicates return on ``pred_rd_data_i`` and the execution mask is formed, the region check
       and the predicate parity check take effect, bank read request on ``rf_rd_req_o``
   * - *t* + 2
     - RAM read in the register file (a read-less instruction hands off here)
   * - *t* + 3
     - read data returns on ``rf_rd_rsp_i`` and is written into the operand slot
   * - *t* + 4
     - hand-off to the staging queue, to ``mem_in_o`` or to the control register. The unit is freed and
       ``cu_busy_o`` (or ``cu_reclaim_busy_o`` for the reclaim unit) falls in *t* + 5.
   * - *t* + 5
     - half 0 (lanes 0 to 15) on ``int_req_o`` or ``fma_req_o``, or the instruction on ``ctrl_in_o``
   * - *t* + 6
     - half 1 (lanes 16 to 31)

Register ``r`` of warp slot ``s`` is read from bank ``r[1:0] + s[1:0]`` (a 2-bit add) and row
``{block_table[s][r[5:3]], r[2]}``. Two operands that name the same bank and row share one read.

Allocation
----------

An in-budget issue takes the lowest free ordinary unit, and a reclaimed issue takes the reclaim unit. The
scheduler issues an in-budget instruction only while an ordinary unit is free (``cu_busy_o``) and a
reclaimed one only while the reclaim unit is free (``cu_reclaim_busy_o``), and the collector asserts both.
The register file takes
the issue slot straight from the scheduler and returns the four predicates of the slot in the next cycle,
so the collector keeps the guard and predicate fields of the issue for one cycle. The execution mask is
the active mask ANDed with the guard, which is ``P[guard_pred] ^ guard_neg`` when ``guard_en`` is set and
all ones otherwise. A unit never hands off in the cycle after its issue, because its mask is written at the
end of that cycle. Operand slots that the instruction does not read are filled at allocation as follows.

.. list-table::
   :header-rows: 1

   * - Operand
     - Fill when not read from a register
   * - a, c
     - zero
   * - b
     - the S2R special register for ``S2R``, otherwise ``imm`` in every lane
   * - predicates
     - ``P[inst.pa]`` and ``P[inst.pb]`` of every lane, carried to the pipe in ``pa`` and ``pb``

The S2R values are the lane number, the warp slot, and ``cta``, ``arg``, ``part`` and ``launch_id`` of
``slot_info_i`` for the slot, each zero-extended. Predicates are passed raw, so the INT pipe applies
``func[2]`` for ``SEL`` and ``neg_a`` and ``neg_c`` for ``PSETP``. The decoder must put ``func[1:0]`` in
``pa`` for ``SEL``.

Bank reads
----------

Every bank grants one read a cycle, and never in a cycle in which the bank is blocked. The register file
gives ``rf_rd_blocked_i`` one cycle ahead of the cycle it covers, and the collector registers it, so the
arbitration uses only its own registers. A unit
requests in a bank when it has an unrequested operand there, taking its lowest-numbered operand first.
Among the requesting units, the one with the larger inherited key (see Rank inheritance) wins, and
between equal keys the older unit wins (the age matrix records allocation order). A unit requests nothing while an
older unit of the same warp still has a read that is unrequested or in flight, so the reads of one warp
are made in issue order.

Each granted read is followed for two cycles by a tag that holds the unit, its allocation number and the
operands it fills. A return is written only when the unit is still held with the same allocation number.
Because a unit is never freed with a read in flight, the comparison is a second guard and does not fire
in normal operation.

Hand-off
--------

A unit hands off when all its operands are in and no older unit of its warp still has a read outstanding.
So a younger instruction that writes a source register of an older one, even one that reads nothing, can
never reach a pipe before the older one has read its operands. Each route takes one unit a cycle, chosen by
the inherited key and then age.

.. list-table::
   :header-rows: 1

   * - ``inst.pipe``
     - Route and condition
   * - ``PIPE_INT``, ``PIPE_FMA``
     - staging queue of the pipe, when a place of the unit's own class is free or sends half 1 in this
       cycle. A unit whose class has no place there does not request the route
   * - ``PIPE_MEM``
     - ``mem_in_o``, when no older memory instruction of the same partition is still in a unit, so memory
       instructions leave in issue order per partition
   * - ``PIPE_CTRL``
     - the control register, which drives ``ctrl_in_o`` in the next cycle and is always emptied.
       Trapping instructions from the decoder take this route.

``mem_in_o`` carries operand a as the address and operand b as the store data. ``ctrl_in_o`` carries the
execution and active masks. Every route carries ``meta.win``, the ``win`` field of the issue, unchanged.

``mem_in_o`` has no ready. The scheduler issues a memory instruction only against a free place in its
partition's memory queue, so the memory pipe can take one instruction in every cycle, and the collector
sends one in any cycle in which a memory unit is ready, at most one a cycle over all partitions. Two
memory instructions of one partition can leave in consecutive cycles.

Rank inheritance
----------------

A reclaimed instruction at the head of its warp must not hold an in-budget instruction of the same warp
behind it at a reclaimed rank. Each unit therefore lends its in-budget class to the older units that it
waits behind. The key of unit *u* in a cycle is ``rank_key(rank, part, reclaimed && !lent)``, where
``lent`` is set when, in the cycle before, *u* was busy and a younger busy unit that was not reclaimed
belonged to the same warp, or was a memory instruction of the same partition while *u* was one too. The
inherited key is used by the bank read arbiters and by the choice of every route. Only the reclaimed bit
can change, because all units of a warp, and all memory units that *u* holds back, belong to *u*'s
partition. The reclaim unit takes part in the age order, the read order within a warp, the memory order
within a partition and rank inheritance like every other unit.

``lent`` is computed from the unit registers of the cycle before and registered, so it adds one OR gate
after a register to the arbitration. A unit allocated in a cycle lends from the next cycle on, and a unit
that has left lends for one cycle more. Both delays only affect the order between partitions for one
cycle. Staging entries are ranked by their own ``meta`` and lend nothing.

Staging and dispatch
--------------------

Each staging queue holds up to three instructions with their three operands, masks and ``meta_t``: two in
the ordinary places and one in the reclaim place. An instruction with ``meta.reclaimed`` set is pushed only
into the reclaim place, and every other instruction only into an ordinary place. An entry is sent as half 0
and half 1 on consecutive cycles, so a pipe takes one instruction every two cycles. Each half is
registered before it leaves on ``int_req_o`` or ``fma_req_o``, one cycle after it is chosen, so the choice
between the entries and the first stage of the pipe do not share a cycle.

Every pipe has a pool credit for each kind of result-pool entry that a dispatch takes. The ordinary credit
starts at ``PoolEntries`` (5) and the reclaim credit at ``ReclaimPoolEntries`` (1). Each drops by one when
half 0 of an entry of its kind is sent and rises by one for each pulse on its bit of ``int_pool_credit_i``
or ``fma_pool_credit_i`` (``pool_credit_t``, with the bits ``ordinary``, ``reclaim`` and ``drop``). The
drop credit is described below.

An ordinary entry starts half 0 in any cycle in which no half 1 is sent and the ordinary credit is above
zero. When both ordinary entries wait, the entry with the larger rank key is sent first, and the one that
entered first wins between equal keys. A low-ranked entry can therefore never hold a better-ranked one
behind it for more than the one instruction already being sent. This is the choice made for the
isolation of a high-ranked partition, in place of lending the waiting entry a higher rank.

An entry in the reclaim place whose partition is out of budget and not flushed starts half 0 in cycle *k*
when all of the following hold in *k*:

- no ordinary place is valid,
- no in-budget instruction is pushed,
- no half 1 is sent,
- the reclaim credit is above zero.

An in-budget instruction can therefore be valid in an ordinary place no earlier than in the cycle after
the reclaim place's half 1, and the ordinary places never wait for the reclaim place.

An entry in the reclaim place whose partition is in budget again (``rank.in_budget``, after a new window)
and is not flushed competes as in-budget work of its own partition, as its collector unit did once it was
lent the in-budget class (see Rank inheritance). It starts half 0 in cycle *k* when no half 1 is sent in
*k*, the reclaim credit is above zero, and every valid ordinary place holds an entry of a partition that
ranks below its own. An ordinary entry of its own partition or of a better-ranked partition therefore
always goes first, whether or not the ordinary credit lets it start in *k*.

An entry in the reclaim place whose partition is flushed is never sent down the pipe. It leaves on the
staging queue's drop port (``int_drop_o`` or ``fma_drop_o``, of type ``pipe_drop_t``) and retires killed
from the drop entry of its pipe's result pool (Writeback arbiter, Pools), so a kill takes no dispatch cycle
from any other partition and needs no idle cycle of the pipe to finish. Each staging queue holds a drop
credit, which starts at ``DropPoolEntries`` (1), drops by one with each drop sent and rises by one for each
pulse on the ``drop`` bit of its pool credit. The reclaim place sends its entry to the drop port in the
first cycle in which its partition is flushed, the entry is not sending its half 1 and the drop credit is
above zero. The drop leaves from a register in the next cycle with ``meta.trap`` set to ``TRAP_KILLED``, or
``TRAP_FAULT`` if the entry holds a fault. An entry whose half 0 has been sent sends its half 1 as usual.

A reclaimed unit of a flushed partition (``killed`` in the unit) does not wait for the reclaim place
either. It asks for the route of its staging queue only while the drop port can take it (the drop credit
above zero and the reclaim place dropping nothing in that cycle), and a push of it goes to the drop
register directly. The route choice ranks it below every in-budget unit, but in-budget pushes can take the
route in at most three cycles in a row. Once both ordinary places are full, a place is freed only in the
cycle of its half 1, which is at most every other cycle, and the cycle in between has no in-budget request.
Ordinary places of a flushed partition are sent down the pipe as killed entries by the rule for the
ordinary places.

The kill bound follows from these rules. Let *f* be the first cycle in which the flush of partition *p* is
set (the cycle after ``part_flush_i[p]`` rises), with the drop credit of the pipe free.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - *f*
     - the reclaim place drops its entry of *p* (or sends its half 1, if its half 0 has been sent)
   * - *f* + 1
     - the drop on ``int_drop_o`` or ``fma_drop_o``
   * - *f* + 3 + *D*
     - the drop entry drains, and it retires killed in the next cycle
   * - *f* + 5 + *D*
     - the drop credit is free again
   * - *f* + 8 + *D*
     - latest push of the reclaim unit's instruction of *p* to the drop register, for a unit ready by
       *f* + 5 + *D*
   * - *f* + 12 + *D* + *D'*
     - at the latest, the writeback's ``part_busy_o[p]`` no longer set by either instruction

*D* and *D'* are the cycles in which the pool drains other entries ahead of each drop entry. Both are zero
when nothing else in the pool is complete, and a killed entry leaves beside the pick in the first cycle in
which its pool drains nothing, so each is at most 42 (Writeback arbiter, Pools). No step waits for an idle cycle of the pipe, so in-budget work that keeps the
pipe busy does not hold the kill back. A pipe whose reclaim place is empty in *f* takes the unit's drop
within three cycles of the unit being ready.

Reclaimed work
--------------

An instruction issued with ``reclaimed`` set never changes the cycle of any event of an in-budget
instruction of another partition in the collector. Every structure that the collector holds for more than a
cycle has a copy kept for reclaimed instructions (the reclaim unit and the reclaim place of each staging
queue with its own credit, and the drop register with the drop credit), and in-budget instructions never
use these copies. The bank reads and the
hand-off routes are granted cycle by cycle, in-budget keys first, and keep no state between cycles. The
two dispatch cycles of a pipe are the only hold of a fixed length, and the start rule above keeps them
from an in-budget entry. A killed reclaimed instruction takes no dispatch cycle at all, because it leaves
through the drop port. A reclaimed instruction also changes no state that a later in-budget choice reads:

- its allocation makes the reclaim unit younger than every other unit and leaves the order of the
  others as it was,
- it lends no in-budget class, because only units that are not reclaimed lend,
- it cannot take an ordinary place, so the order bit of the ordinary places and the ordinary credit
  move only with in-budget entries.

A reclaimed unit that is lent the in-budget class by a younger unit of its own warp or memory queue, and
a reclaim place whose partition is in budget again, compete as in-budget work of their own partition (see
Rank inheritance and Staging and dispatch). This arises only when that partition is in budget again, and
the rule above does not cover the partitions that it then competes with.

Traps
-----

``meta.trap`` is set as follows, the first matching row deciding.

.. list-table::
   :header-rows: 1

   * - Condition
     - ``meta.trap``
   * - a source or destination row outside ``[2*reg_base, 2*reg_limit)``, or ``pred_rd_err_i`` in the
       cycle after issue, and no decoded trap
     - ``TRAP_FAULT``, applied in the cycle after issue
   * - a read returned with ``err_double``
     - ``TRAP_FAULT``
   * - partition flushed (``part_flush_i``) while the instruction is in the collector
     - ``TRAP_KILLED``
   * - decoded trap (``inst.trap``)
     - ``inst.trap``

A fault is therefore kept over a kill, and a kill replaces every other cause. The fault names the
instruction whose read or check halted the partition, and the other instructions in flight of that
partition retire killed. A read that returns with ``err_double`` marks its instruction even when the unit is
already killed, because the row was read. A unit that is killed before its read is granted requests no
read and leaves killed. An instruction with a decoded trap makes no read and has no region check, and a
parity error does not replace its cause.

A region violation also pulses ``region_fault_o`` (class ``FAULT_REGION``) for the partition in the cycle
after issue. The check is registered, and in the cycle after issue it holds back the unit's first read and
clears its pending reads, so the instruction makes no bank read. The register file reports the predicate
parity check of the issue slot with the predicates in the cycle after issue, so an instruction with a
parity error reads its operands like any other and leaves with ``TRAP_FAULT``. A trapped instruction leaves with an empty
execution mask so that no lane or memory access acts on it.

Partition flush
---------------

The collector registers ``part_flush_i`` and ``rank_i`` where they enter and uses them one cycle late, so
that no path from the safety manager or the scheduler runs through it into a pipe. An instruction that waits
in the control register leaves killed when the flush of its partition is set in the cycle it leaves. Below, a flush is set
from the cycle after ``part_flush_i[p]`` rises until the cycle after it falls.

While the flush of partition *p* is set, units of *p* request no further reads. A unit is released only
once every read it was granted has returned, and the returned data is dropped. Every instruction of *p*
still leaves exactly once by its normal route, carrying ``TRAP_KILLED`` or ``TRAP_FAULT`` (see Traps), so
the pipes, the memory pipe and the divergence unit retire it as a killed or faulted trap. Staging entries of
*p* are sent the same way, and an entry or a sent half that holds ``TRAP_FAULT`` keeps it. An issue of
*p* in a cycle in which its flush is already set is allocated and leaves killed. A killed reclaimed
instruction leaves a staging queue through its drop port instead of the pipe (see Staging and dispatch).

``part_busy_o[p]`` is set while a unit, a staging entry, a drop register or the control register holds
an instruction of *p*, and for the ``IntStages`` or ``FmaStages`` cycles that a sent half spends in the pipe before it
reaches the result pool.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Timing
   * - ``cu_busy_o``, ``cu_part_o``, ``cu_reclaim_busy_o``, ``region_fault_o``
     - registered
   * - ``int_drop_o``, ``fma_drop_o``
     - registered, one killed reclaimed instruction per pulse, for the drop entry of the pipe's pool
   * - ``ctrl_in_o``
     - registered, with the flush of its partition applied on the way out
   * - ``int_req_o``, ``fma_req_o``, ``rf_rd_req_o``, ``mem_in_o``, ``part_busy_o``
     - combinational from registered state only (``mem_in_o`` from the unit registers, the age matrix
       and the registered flush and keys)
   * - ``pred_rd_data_i``, ``pred_rd_err_i``
     - predicates and parity check of the slot issued in the cycle before, used in the cycle they arrive
   * - ``rf_rd_blocked_i``, ``rank_i``, ``part_flush_i``
     - registered where they enter
   * - ``issue_i``, ``block_table_i``, ``slot_info_i``, ``part_cfg_i``, ``rf_rd_rsp_i``,
       ``int_pool_credit_i``, ``fma_pool_credit_i`` (with the ``drop`` bit)
     - used in the cycle they arrive, ending in the collector's registers

``cu_reclaim_busy_o`` has one bit per reclaim unit. No input reaches an output through the collector in
the same cycle, as ``doc/architecture.rst`` (Unit boundaries) requires.

Verification
------------

The testbench ``dv/unit/cu/tb_ksc_collector.sv`` (``make test-cu``) drives random issue streams of 16 warps
in four partitions against a register-file model with two-cycle reads, predicates returned in the cycle after
issue, 25% random blocked cycles given a cycle ahead, poisoned rows, a memory side that takes every
``mem_in_o``, and a writeback model that writes each destination a few cycles after dispatch and returns
each pool credit on the bit of its kind. One random issue in ten is reclaimed, and it is issued only while
the reclaim unit is free. It checks
every operand, mask, predicate and ``meta_t`` field (``win`` included) against values worked out from the
register model at issue, that each instruction leaves exactly once on its route, that no instruction
requests a read while an older one of its warp still has a read to request, that memory instructions of a
partition leave in issue order, that no pipe holds more entries of a kind than its pool has, region fault
events and a flush of
one partition in mid-traffic, lifted only once ``part_busy_o`` has fallen, and it fails if no two memory
instructions leave in consecutive cycles. Every 100 random issues a control instruction goes to a partition
that is flushed 1 to 5 cycles later, and an instruction that leaves the control register in the first cycle
of its partition's flush must carry ``TRAP_KILLED`` and an empty execution mask. The partition's bit of
``part_busy_o`` must be set while an instruction leaves on ``ctrl_in_o`` or ``mem_in_o``. Five directed
cases cover a control instruction flushed 1 to 8 cycles after its issue, alone and behind an older FFMA, a read-less younger writer behind a
blocked bank, a better-ranked staging entry passing a worse-ranked one, a flush of a partition that holds
staging entries, units waiting on a bank and pool credits held back, and rank inheritance at a bank read.
In the last case a reclaimed unit of partition 0 and an in-budget unit of partition 1 wait for one bank.
Partition 1 must read first, and partition 0 must read first once an in-budget unit of the same warp,
or an in-budget load of another warp of partition 0 behind a reclaimed load, waits behind it.

The same testbench's writeback model takes drops on ``int_drop_o`` and ``fma_drop_o`` and returns their
credit on the ``drop`` bit 1 to 8 cycles later. Every drop must be a reclaimed instruction of a partition
flushed in the collector's view, with ``TRAP_KILLED``, or ``TRAP_FAULT`` where a fault was met, never more
than ``DropPoolEntries`` outstanding per pipe, and every instruction must leave by exactly one of the pipe,
a drop, ``mem_in_o`` and ``ctrl_in_o``. On every reclaimed half 0 it checks the start rule of the reclaim
place from the ports: out of budget, no ordinary place valid and no in-budget push in that cycle, in budget
again, no valid ordinary entry of its own or a better-ranked partition, and never an entry of a flushed
partition. Two directed cases hold both reclaim places and the reclaim unit through a flush with the drop
credits held back (both places must drop in the cycle after the first flushed cycle, the unit's drop two
cycles after the credit returns), and let an in-budget-again entry pass a worse-ranked ordinary entry held
without credit but never a better-ranked one.

The testbench ``dv/unit/cu/tb_ksc_cu_reclaim.sv`` (``make test-cu-reclaim``, five runs, run by ``make
test-cu``) drives two collectors with the same in-budget stream, and the second also takes reclaimed issues
of one partition while its reclaim unit is free. In its first phase that partition is never flushed, and
every in-budget output (halves on ``int_req_o`` and ``fma_req_o``, bank reads, ``mem_in_o``, ``ctrl_in_o``,
``cu_busy_o``, ``cu_part_o``, the other partitions' ``part_busy_o`` and ``region_fault_o``) must be equal in
both collectors in every cycle. It then runs twelve flush rounds and ten budget rounds. In each round
in-budget INT and FMA traffic keeps both pipes busy and both reclaim places hold a reclaimed entry, with
the rank fixed and one writeback delay for the round. A flush round flushes the partition, with the reclaim
unit also busy in every other round. Every in-budget output must stay equal in both collectors in every
cycle, each place entry must have sent its half 0 before the flush reached it or drop two cycles after
``part_flush_i`` rises, the reclaim unit's instruction must leave through a drop port, and ``part_busy_o``
of the partition must fall within 8 cycles, or 9 cycles plus the writeback delay when the reclaim unit is
busy. A budget round sets the partition's ``rank.in_budget`` bit. In the eight rounds in which only
better-ranked partitions issue, every in-budget output must stay equal in every cycle, except for the
half 0 of an entry pushed in the cycle in which the reclaim place starts, which the rule lets the reclaim
place pass. In the two rounds in which every partition issues, the reclaim place competes as in-budget
work of its partition, so the outputs are compared until its first half 0 and only reported after it.

The collector's own assertions check the rules that the testbench sees only in part: a memory hand-off
never passes an older memory unit of its partition, a unit whose younger unit of the same warp was in
budget in the cycle before arbitrates in budget, and an inherited key is never below the unit's own.
Every grant of a bank read or a route goes only to requesting units, and to one unit at most whenever no
two units each beat the other. For reclaimed work they check that an issue takes a unit of its own class,
that every busy unit and every valid staging place holds an instruction of its own class, that a reclaim
place of a partition out of budget starts half 0 only with no ordinary place valid, no in-budget push and
no half 1 sent, that one in budget again starts only while every valid ordinary place holds a worse-ranked
partition, that no reclaim place starts while its partition is flushed, and that no ordinary place is
valid while the reclaim place sends a half 1 that it started out of budget. For drops they check that only
a flushed reclaim place or a killed reclaimed unit is dropped, that the place and a push never drop in the
same cycle, and that every drop carries ``TRAP_KILLED`` or ``TRAP_FAULT``. All three credits of each pipe
must stay between zero and their pool size.

``make formal`` proves five rules without a bound (``doc/formal.rst``, proofs ``collector`` and
``collector_flow``). No unit reads or hands off while an older unit of its warp still has a read
outstanding. The order that the bank read arbiters and the routes use is the inherited key, then age.
Every bank read and every register written lies in the partition's region. Every hand-off is of an
instruction that was issued and has not left, with its flush applied. Reclaimed instructions are held
only in the reclaim unit and the reclaim places, in-budget ones only in ordinary units and places, and a
reclaim place starts only with no ordinary place valid and no in-budget push. The hand-off rule is
proved with ``Units`` = 4 (five units with the reclaim unit), and at full size to 8 cycles from reset
only.

Limitations
-----------

- The rank proof covers the order that the arbiters and the routes use, but not the grant that each
  derives from it. The grant between units of different partitions is checked by the testbench only in
  the directed staging and inheritance cases.
- The testbench never lifts a flush while ``part_busy_o`` is high, so an instruction whose flush ends
  before it leaves is not checked. It does not check ``ctrl_in_o.active`` of a killed instruction.
- A memory instruction can leave in every cycle, so the rate into the memory pipe is set by the scheduler's
  credits and the memory pipe's own rate, not by the collector.
- ``tb_ksc_collector`` does not compare the cycles of in-budget hand-offs with a run without reclaimed
  issues. It checks the reclaim rule only through its means (the class of every unit and place and the
  start rule of the reclaim place), and ``tb_ksc_cu_reclaim``, which ``make test-cu`` also runs, makes
  that comparison.
- In the budget rounds of ``tb_ksc_cu_reclaim`` in which worse-ranked partitions also issue, the
  in-budget outputs are only reported once the reclaim place has started, because its start is then the
  start of an in-budget entry of its partition.
- A reclaim place of a partition that is out of budget and not flushed waits as long as in-budget entries
  keep its pipe busy, and the dependent instructions of its warp wait with it.
