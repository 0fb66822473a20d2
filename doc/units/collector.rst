Operand collector
=================

The operand collector (``ksc_collector``) holds every issued instruction from its issue cycle until it
leaves for the INT pipe, the FMA pipe, the memory pipe or the divergence unit. It contains eight collector
units of three operand slots of 1,024 bits each, one bank read arbiter per register bank, and a two-entry
staging queue with half-warp dispatch for each of the INT and FMA pipes. The file list is
``rtl/cu/cu.f``, and the collector also needs ``ksc_age_matrix`` from the common blocks.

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
proof sets ``Units`` to 4 (see ``doc/formal.rst``).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Sizes
   * - ``Units``
     - ``NumCu`` (8)
     - collector units, ``cu_busy_o`` and ``cu_part_o``, the age matrix and the arbiters
   * - ``Parts``
     - ``NumParts`` (4)
     - ``part_cfg_i``, ``part_flush_i`` and ``part_busy_o``; every issue must name a partition below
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
       ``cu_busy_o`` falls in *t* + 5.
   * - *t* + 5
     - half 0 (lanes 0 to 15) on ``int_req_o`` or ``fma_req_o``, or the instruction on ``ctrl_in_o``
   * - *t* + 6
     - half 1 (lanes 16 to 31)

Register ``r`` of warp slot ``s`` is read from bank ``r[1:0] + s[1:0]`` (a 2-bit add) and row
``{block_table[s][r[5:3]], r[2]}``. Two operands that name the same bank and row share one read.

Allocation
----------

The scheduler issues only when a unit is free, and the collector asserts this. The register file takes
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
     - staging queue of the pipe, when it has a free entry or the entry that sends half 1 in this cycle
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
partition.

``lent`` is computed from the unit registers of the cycle before and registered, so it adds one OR gate
after a register to the arbitration. A unit allocated in a cycle lends from the next cycle on, and a unit
that has left lends for one cycle more. Both delays only affect the order between partitions for one
cycle. Staging entries are ranked by their own ``meta`` and lend nothing.

Staging and dispatch
--------------------

Each staging queue holds two instructions with their three operands, masks and ``meta_t``. An entry is sent
as half 0 and half 1 on consecutive cycles, and only while the pipe's pool credit is above zero. The credit
starts at ``PoolEntries`` (5), drops by one when half 0 is sent and rises by one for each pulse on
``int_pool_credit_i`` or ``fma_pool_credit_i``. A pipe therefore takes one instruction every two cycles.
Each half is registered before it leaves on ``int_req_o`` or ``fma_req_o``, one cycle after it is chosen,
so the choice between the entries and the first stage of the pipe do not share a cycle.

When both entries wait, the entry with the larger rank key is sent first, and the one that entered first
wins between equal keys. A low-ranked entry can therefore never hold a better-ranked one behind it for more
than the one instruction already being sent. This is the choice made for the isolation of a high-ranked
partition, in place of lending the waiting entry a higher rank.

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
*p* in a cycle in which its flush is already set is allocated and leaves killed.

``part_busy_o[p]`` is set while a unit, a staging entry or the control register holds an instruction of
*p*, and for the ``IntStages`` or ``FmaStages`` cycles that a sent half spends in the pipe before it
reaches the result pool.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Timing
   * - ``cu_busy_o``, ``cu_part_o``, ``region_fault_o``
     - registered
   * - ``ctrl_in_o``
     - registered, with the flush of its partition applied on the way out
   * - ``int_req_o``, ``fma_req_o``, ``rf_rd_req_o``, ``mem_in_o``, ``part_busy_o``
     - combinational from registered state only (``mem_in_o`` from the unit registers, the age matrix
       and the registered flush and keys)
   * - ``pred_rd_data_i``, ``pred_rd_err_i``
     - predicates and parity check of the slot issued in the cycle before, used in the cycle they arrive
   * - ``rf_rd_blocked_i``, ``rank_i``, ``part_flush_i``
     - registered where they enter
   * - ``issue_i``, ``block_table_i``, ``slot_info_i``, ``part_cfg_i``, ``rf_rd_rsp_i``, pool credits
     - used in the cycle they arrive, ending in the collector's registers

No input reaches an output through the collector in the same cycle, as ``doc/architecture.rst`` (Unit
boundaries) requires.

Verification
------------

The testbench ``dv/unit/cu/tb_ksc_collector.sv`` (``make test-cu``) drives random issue streams of 16 warps
in four partitions against a register-file model with two-cycle reads, predicates returned in the cycle after
issue, 25% random blocked cycles given a cycle ahead, poisoned rows, a memory side that takes every
``mem_in_o``, and a writeback model that writes each destination a few cycles after dispatch. It checks
every operand, mask, predicate and ``meta_t`` field (``win`` included) against values worked out from the
register model at issue, that each instruction leaves exactly once on its route, that no instruction
requests a read while an older one of its warp still has a read to request, that memory instructions of a
partition leave in issue order, pool credits, region fault events and a flush of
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

The collector's own assertions check the rules that the testbench sees only in part: a memory hand-off
never passes an older memory unit of its partition, a unit whose younger unit of the same warp was in
budget in the cycle before arbitrates in budget, and an inherited key is never below the unit's own.
Every grant of a bank read or a route goes only to requesting units, and to one unit at most whenever no
two units each beat the other.

``make formal`` proves four rules without a bound (``doc/formal.rst``, proofs ``collector`` and
``collector_flow``). No unit reads or hands off while an older unit of its warp still has a read
outstanding. The order that the bank read arbiters and the routes use is the inherited key, then age.
Every bank read and every register written lies in the partition's region. Every hand-off is of an
instruction that was issued and has not left, with its flush applied. The last rule is proved with
``Units`` = 4, and at full size to 8 cycles from reset only.

Limitations
-----------

- The rank proof covers the order that the arbiters and the routes use, but not the grant that each
  derives from it. The grant between units of different partitions is checked by the testbench only in
  the directed staging and inheritance cases.
- The testbench never lifts a flush while ``part_busy_o`` is high, so an instruction whose flush ends
  before it leaves is not checked. It does not check ``ctrl_in_o.active`` of a killed instruction.
- A memory instruction can leave in every cycle, so the rate into the memory pipe is set by the scheduler's
  credits and the memory pipe's own rate, not by the collector.
