Divergence unit
===============

The divergence unit (``ksc_divergence``) executes the control instructions ``SSY``, ``BRA``, ``SYNC``,
``EXIT`` and ``BAR``, and retires every instruction that reaches it through ``ctrl_in_i``, trapping ones
included, on the control retire lane. It owns the active, launch and exited masks of every warp and the
reconvergence stacks, and checks both with parity and subset rules. Control instructions wait in one queue
per partition, are picked by partition rank and run through a pipeline that takes one instruction per
cycle. The file list is ``rtl/div/div.f``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``ksc_divergence.sv``
     - the decide and resolve stages, the stack RAM and the outputs
   * - ``ksc_div_intake.sv``
     - the command store, the partition queues and the rank pick
   * - ``ksc_div_queue.sv``
     - one partition queue of warp numbers, with two writes per cycle
   * - ``ksc_div_warps.sv``
     - the per-warp masks, depths, parity flips, barrier state and the fault report lanes

Warp state
----------

.. list-table::
   :header-rows: 1

   * - State
     - Width per warp
     - Set by
   * - active mask and parity bit
     - 32 + 1
     - ``warp_init_i`` (the launch mask), ``BRA``, ``EXIT``, pops
   * - launch mask and parity bit
     - 32 + 1
     - ``warp_init_i``
   * - exited mask and parity bit
     - 32 + 1
     - ``warp_init_i`` (zero), ``EXIT``
   * - stack depth
     - 5
     - pushes and pops, 0 to 16
   * - partition
     - 2
     - ``warp_init_i``
   * - walk flag and next pointer
     - 1 + 4
     - a pop that found its entry empty

Every parity bit is even parity over its mask and is rewritten with every write of the mask. The warp's PC
is not stored, because every control instruction carries its own PC in ``meta.pc``.

The stacks of all 32 warps are one ``ksc_ram_1r1w`` of 512 entries of 64 bits. Entry *i* of warp *s* is at
address 16\ *s* + *i*.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63
     - kind: 0 reconvergence (``SSY``), 1 divergence (``BRA``)
   * - 62
     - parity over the mask
   * - 61:32
     - PC bits 31:2
   * - 31:0
     - thread mask

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - intake
     - ``ctrl_in_i`` is written into the command store at the warp's own address, and the warp number with
       its reclaimed bit is written into the queue of ``meta.part``
   * - pick
     - one queue head is picked by rank and popped, and the command store is read at its warp number
   * - decide
     - the warp's masks and depth are read. An instruction that needs no stack read gets its outcome here,
       and a push writes the stack RAM. A pop reads the stack RAM at the top entry, or at the walk's next
       pointer
   * - resolve
     - a popped entry is checked and either ends the pop or sends the warp round again. The masks and depth
       are written, and ``ctrl_done_o``, ``retire_o``, ``bar_arrive_o`` and ``exec_fault_o`` are
       registered

With ``ctrl_in_i`` in cycle *t* and its queue empty, ``ctrl_done_o`` and ``retire_o`` are valid in cycle
*t* + 4, whether the instruction pops or not. The active mask, exited mask and depth change in the clock
edge that raises ``ctrl_done_o``, so ``active_mask_o`` is current when the scheduler sees the completion.
``warp_exited_o[s]`` is registered and is high from that edge on when the exited mask equals the launch mask
of a launched warp.

The command store is a flop ``ksc_ram_1r1w`` of 32 entries of 127 bits, which keeps it within the limit of
4,096 bits for a flop array. It holds every field of ``div_cmd_t`` except the partition, which the pick takes
from the queue that the instruction leaves. It holds one instruction per warp, so it and the four queues of
32 entries each can never overflow.

Rank intake
-----------

The pick follows the rule of every shared arbiter. The head of each partition queue is ranked by
``rank_key``: an instruction without ``meta.reclaimed`` goes ahead of a reclaimed one, and among those the
partition with the lower ``rank_i.pos`` goes first. The scheduler keeps the positions distinct, so two heads
never tie. Within a partition, instructions leave in arrival order.

A barrier completion carries the class of the warp's ``BAR`` instruction, which the unit keeps per warp
when the ``BAR`` arrives at the barrier. A walk round carries the class of the instruction that started
the walk. Each cycle the pick takes the first of these that has work:

.. list-table::
   :header-rows: 1

   * - Order
     - Work
   * - 1
     - in-budget barrier completion, lowest warp first
   * - 2
     - winning queue head, when it is in budget
   * - 3
     - reclaimed barrier completion, lowest warp first
   * - 4
     - winning queue head, reclaimed

Completions are due from ``bar_release_i`` or from a flush of a waiting warp's partition. They go one per
cycle through the pick, decide and resolve stages, where they take no stack access and raise
``ctrl_done_o`` only. The pick keeps no state between cycles: the queues, the tie by partition number and
every stage hold work of one warp only, so a reclaimed pick in one cycle never delays an in-budget pick in
a later one. A reclaimed head delays in-budget instructions behind it in its own partition's queue, which
only happens for a partition with a nonzero budget at a window boundary. The assertion
``ReclaimedAfterInBudget`` checks that no reclaimed pick is made while in-budget work waits, and
``PickWhenWorkWaits`` that a pick is made whenever work waits and the pick is not held.

Read after write
----------------

No value is forwarded between instructions. The unit relies on the rule that a warp has at most one control
instruction in flight: the scheduler issues nothing for a warp between its control instruction and the
``ctrl_done_o`` that resolves it. A warp therefore sits in exactly one place in the unit (its queue, a
stage, or the barrier wait), and the state, stack entries and walk pointer that an instruction writes are
read again only by that instruction's own walk rounds or by a later instruction that arrives after its
completion. The assertions ``OneControlPerWarp``, ``PickedWarpBusy`` and ``StagesDifferentWarps`` check the
rule.

Multi-entry pops
----------------

A pop removes the exited threads from the popped entry. If nothing remains and an entry lies below, the
resolve stage does not wait for a second read. It writes the entry below as the warp's next pointer, sets
its walk flag and writes the warp number back into its partition queue, behind the instructions queued
there. When the warp is picked again, the decide stage reads the next pointer instead of the top of the
stack and evaluates the instruction again from the unchanged masks. Each round takes one pipeline slot, and
instructions of other warps take the slots in between, so a walk holds only its own warp. A walk has at most
16 rounds, one per entry, and each takes at least 3 cycles. A walk back into a queue and a new arrival of
the same partition are written in the same cycle, the walk first.

Instructions
------------

In the table, A is the active mask, T the execution mask from ``ctrl_in_i.exec``, X the exited mask and
*pc* the instruction's PC. ``ctrl_done_o.redirect`` = 0 means fetch continues sequentially.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Condition
     - Effect
     - ``ctrl_done_o``
   * - ``SSY``
     - depth < 16
     - push reconvergence entry (``imm``, A)
     - redirect to *pc* + 8
   * - ``BRA``
     - T = A
     - none
     - redirect to ``imm``
   * - ``BRA``
     - T empty
     - none
     - redirect to *pc* + 8
   * - ``BRA``
     - otherwise, depth < 16
     - push divergence entry (*pc* + 8, A & ~T), A = T
     - redirect to ``imm``
   * - ``SYNC``
     - depth > 0
     - pop until an entry has threads outside X; A = entry mask & ~X
     - redirect to the entry PC
   * - ``EXIT``
     - T empty
     - none
     - redirect to *pc* + 8
   * - ``EXIT``
     - A & ~T not empty
     - X = X | T, A = A & ~T
     - redirect to *pc* + 8
   * - ``EXIT``
     - X | T equals the launch mask
     - X = launch mask, A = 0; the warp has finished
     - redirect = 0
   * - ``EXIT``
     - otherwise
     - pop as ``SYNC`` with X | T, nothing arriving
     - redirect to the entry PC
   * - ``BAR``
     -
     - ``bar_arrive_o`` and ``retire_o`` at once; waits for ``bar_release_i[s]``
     - redirect = 0, at the release
   * - other opcodes
     -
     - none
     - redirect = 0

The guard of ``SSY``, ``SYNC`` and ``BAR`` has no effect, because only ``BRA`` and ``EXIT`` use T.
``retire_o`` carries ``launch_id`` from ``slot_info_i``, ``sig`` = 0 and ``cause`` = ``TRAP_NONE`` for the
cases above. Every control retire, killed and trapped ones included, carries in ``retire_o.win`` the issue
window of its instruction, which arrives in ``ctrl_in_i.meta.win`` and is kept in the command store.

Traps
-----

A trap changes no mask and no stack depth, retires with its cause and gives ``ctrl_done_o`` with redirect =
0 in the same cycle.

.. list-table::
   :header-rows: 1

   * - Cause
     - Raised when
   * - the arriving ``meta.trap``
     - the instruction arrives with ``meta.trap`` other than ``TRAP_NONE``
   * - ``TRAP_KILLED``
     - ``part_flush_i`` of the instruction's partition, registered once in the unit, is high in its decide
       or resolve stage, and the instruction did not arrive with ``TRAP_FAULT``
   * - ``TRAP_STACK_OVF``
     - ``SSY`` or a divergent ``BRA`` at depth 16
   * - ``TRAP_STACK_UNF``
     - ``SYNC`` at depth 0, or a pop that runs out of entries with unexited threads left
   * - ``TRAP_FAULT``
     - a subset check fails or a popped entry has bad parity

An instruction that arrives with ``TRAP_FAULT`` keeps it when its partition is flushed, so that the
instruction whose read halted the partition retires with cause fault. Every other cause gives way to
``TRAP_KILLED``. The unit's own checks give way too: a subset fault found in the decide stage is neither
reported nor kept when the flush is high in the resolve stage, and a pop is not checked while the flush is
high, so such an instruction retires killed.

``part_flush_i`` is registered because it arrives late in the cycle and would otherwise reach every
per-warp mask in the resolve stage. A flush holds until the partition has drained, so instructions still
queued when it rises retire killed as they pass. A push killed in the resolve stage has already written its
entry, one above the top, where the next push overwrites it. A warp waiting at a barrier whose partition is
flushed gets its ``ctrl_done_o`` (redirect = 0) without a release, so one completion follows every control
instruction.

Mask checks
-----------

Each mask is checked against its parent. A failure raises ``exec_fault_o`` with ``FAULT_SUBSET`` for the
instruction's partition. None of the checks needs a second stack read.

.. list-table::
   :header-rows: 1

   * - Where
     - Check
   * - ``BRA`` and ``EXIT``
     - T within A (A & ~T is within A by construction)
   * - first popped entry, reconvergence
     - the arriving active mask within the entry mask
   * - first popped entry, divergence
     - the arriving active mask and the entry mask disjoint
   * - every popped entry
     - the entry mask within the launch mask

The arriving mask is A for ``SYNC`` and empty for a pop after ``EXIT``. The entries that a walk passes have
no arriving threads.

The parity of the active, launch and exited masks of every launched warp is checked in every cycle. A new
error raises ``fault_o[p]`` with ``FAULT_MASK_PARITY`` for the warp's partition p in the second cycle after
the bit was flipped, and once per warp until its next ``warp_init_i``. The parity of a stack entry is
checked in every walk round that reads it, and a bad entry makes the instruction retire with ``TRAP_FAULT``
and raises ``exec_fault_o`` with ``FAULT_MASK_PARITY``.

Fault reports
-------------

The unit reports faults on registered lanes of type ``fault_evt_t``: ``exec_fault_o`` and one lane per
partition, ``fault_o[p]``. The safety manager takes each lane as a source of its own.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Lane
     - Carries
     - Events per cycle
   * - ``exec_fault_o``
     - a failed subset check (``FAULT_SUBSET``) or a popped entry with bad parity
       (``FAULT_MASK_PARITY``) of the instruction in the resolve stage
     - at most one, because one instruction resolves per cycle
   * - ``fault_o[p]``
     - a bad stack entry read back for an injection into a warp of partition p, else the lowest warp of
       partition p with a new mask parity error. Always ``FAULT_MASK_PARITY`` with ``part`` = p
     - one

An execution fault needs no lane per partition, because the resolve stage finishes one instruction per
cycle. The masks of many warps can fail in one cycle, as under a multi-bit upset of the mask registers, so
their reports are split by partition. An execution fault and the first mask error of every partition are
therefore sent in the cycle after they are detected, whatever the other partitions report in the same
cycles. Further errors of one partition follow one per cycle, lowest warp first, so each warp's error is
reported exactly once. A read-back goes ahead of a parity error of its own partition and never meets an
execution fault, because it uses the empty decide stage (assertion ``StackCheckAfterRead``). The assertions
``LaneOwnPartition`` and ``LaneReportsAtOnce`` check that each lane carries only its own partition and
reports in the cycle after a new error.

Parity injection
----------------

``mask_inject_i`` with ``stack`` = 0 flips the parity bit of the warp's active mask, which the check of
every cycle finds. With ``stack`` = 1 it flips the parity of stack entry ``entry`` of the warp. The stack
flip is kept in a flop per entry (512 in all) that is XORed into the check at the pop and cleared when a
push rewrites the entry, which has the same effect as flipping the stored bit without a read-modify-write
of the RAM. An injection into a slot that has never been launched since reset is ignored.

A stack injection is read back at once through the stack's read port, ahead of the pops.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *k*
     - ``mask_inject_i`` pulses with ``stack`` = 1, the flip is stored, and the pick of this cycle is held
   * - *k* + 1
     - the decide stage is empty, and the entry is read with its flip bit
   * - *k* + 2
     - the parity of the entry is checked, and an error is reported when the entry is below the warp's stack
       depth in this cycle
   * - *k* + 3
     - ``fault_o[p]`` with ``FAULT_MASK_PARITY`` for the warp's partition p

The held pick delays the queued instructions and barrier completions by one cycle and changes no result. An
entry at or above the stack depth is not reported, because no pop can read it before a push rewrites it
and clears the flip. A pop of the entry that is decided in cycle *k* or later also traps with
``TRAP_FAULT``, so the error can be reported twice. The read-back report waits for no other report.

Testbench
---------

``make test-div`` runs ``tb_ksc_divergence``. It contains a warp-level model of the instruction set's
divergence rules, written from the instruction set and not from the RTL, and runs programs on it and on the
unit side by side. For every control instruction it compares the retire cause and fields, ``ctrl_done_o``
and the active mask and ``warp_exited_o`` seen with the completion. Barrier waiters are released a random 1
to 6 cycles after they arrive, and the partition rank rotates every 32 cycles as the scheduler's does.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - nested if/else
     - four warps at once run if/else nested eight levels on both sides; two reach depth 16 and one has
       single-thread masks in both the active mask and the top entry there; no fault is raised
   * - random programs
     - eight warps at once run if/else nested four to eight levels with random guards, random launch masks
       and exits with random masks at the leaves, and every warp finishes with no fault
   * - overflow
     - the 17th ``SSY`` and a divergent ``BRA`` at depth 16 trap and leave the stack intact
   * - underflow
     - ``SYNC`` on an empty stack, and an ``EXIT`` of the last active threads with others parked nowhere
   * - exits on 32 paths
     - a five-level binary tree where every thread exits alone on its own path, on two warps at once
   * - planted faults
     - an active-mask parity flip is reported once within three cycles; a flipped stack entry below the
       stack depth is reported three cycles after the injection and traps at its pop; a flip on an entry
       that a push rewrites is gone; a branch mask outside the active mask traps
   * - planted corrupt masks
     - stack entries with good parity but an overlapping sibling mask, a narrow reconvergence mask or a
       mask outside the launch mask, written into the RAM by the testbench, are caught as subset faults
   * - traps, barrier, flush
     - an arriving trap changes nothing, an ``SSY`` and a one-entry ``SYNC`` on an idle unit complete in
       cycle *t* + 4, a barrier arrives and completes at its release or at a flush, and a flushed
       instruction retires killed
   * - rank order
     - 16 barrier completions go out first, then eight instructions queued behind them leave on consecutive
       cycles in rank order (in-budget partitions by position, then the reclaimed partition)
   * - reclaimed order
     - four in-budget and eight reclaimed barrier waiters are released in the cycle that four in-budget and
       four reclaimed ``SSY`` instructions are queued; no reclaimed completion or ``SSY`` is picked in a
       cycle in which an in-budget one was waiting, and reclaimed ones do wait behind in-budget ones
   * - single-pop streams
     - all 32 warps run random nested if/else with barriers and no exits, back to back; no pop passes an
       empty entry, and the rate must be at least 0.9 control instructions per cycle
   * - walk mix
     - 16 warps run exit trees, whose pops pass empty entries, beside 16 warps of random nesting with exits
   * - random streams
     - four rounds of all 32 warps with exits and barriers, a flush of a different partition in each round
       and parity injections at random into idle warps; a killed instruction must have met the flush and
       changes nothing, a warp ends only by finishing, by a kill of its partition or at a flipped entry,
       and each partition reports exactly the parity errors the model expects; every read-back is
       reported three cycles after its injection
   * - faults in one cycle
     - in one cycle, an execution fault of partition 2 (or, in a second run, a bad read-back of partition 1)
       and an upset of the parity bits of all 32 warps' active masks and of some launch and exited masks;
       every partition's first report comes in the cycle after detection, and every warp is reported once
   * - fault streams
     - for each partition as the victim and each kind of its fault (active-mask parity injection, stack
       read-back, execution fault, and a stack read-back while the victim's other seven warps send subset
       faults), the other three partitions send a subset fault from each of their 24 warps and have the
       active parity of all 24 upset at once. The victim uses its highest warp and its fault arises while
       the other lanes report. Every partition's first report must come in the cycle after its detection,
       another partition must report in the victim's cycle, a read-back must be reported three cycles
       after its injection, and the report counts must match

The monitor checks that every event on ``fault_o[p]`` names partition p. In the last two tests the
testbench takes the detection cycle from the unit's own checks (the resolve stage's execution fault, the
read-back check and the per-warp parity check), and forces the parity registers for the upset.
``make test-div`` measured a first-report latency of one cycle for every partition in all 18 runs of
these two tests.

The rate is the number of retired control instructions over the cycles from the first instruction sent
until the first warp finishes its program, while all 32 warps still have work. ``make test-div`` measured
0.989 on single-pop streams (0.941 over the whole stream, with its ramp-down), and 0.876 on the walk mix,
where walk rounds take slots without retiring.

The property that a reconvergence pop restores the mask pushed by its ``SSY`` less the exited threads is
also checked formally (``formal/divergence``, see the formal proofs document) and, bound into this
testbench, in the simulator by ``make formal-sim-div``.

Limits
------

A walk round goes to the back of its partition's queue, so a walk of *n* rounds in a partition with a long
queue waits behind that queue *n* times. Barrier completions go ahead of every queue head of their class,
one per cycle, so a barrier that releases many warps at once delays the queued instructions of that class,
and all reclaimed ones, by one cycle per warp. The pick
ranks partitions strictly, so under an offered load above one instruction per cycle, which only walk rounds
and barrier completions can add, a low-ranked partition waits until the rank turns. The active mask in
``ctrl_in_i`` is not used, because the unit keeps its own.
