Divergence unit
===============

The divergence unit (``ksc_divergence``) executes the control instructions ``SSY``, ``BRA``, ``SYNC``,
``EXIT`` and ``BAR``, and retires every instruction that reaches it through ``ctrl_in_i``, trapping ones
included, on the control retire lane. It owns the active, launch and exited masks of every warp and the
reconvergence stacks, and checks both with parity and subset rules. The file list is ``rtl/div/div.f``.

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

Operation
---------

Every ``ctrl_in_i`` pulse is written into a queue of 32 entries. The scheduler lets a warp have one control
instruction in flight, so the queue never fills. The unit executes one instruction at a time from the head
of the queue. An instruction that needs no stack read is done in one cycle, so with ``ctrl_in_i`` in cycle
*t*, ``ctrl_done_o`` and ``retire_o`` are valid in cycle *t* + 2. A pop reads the top entry in the cycle the
instruction starts and checks it one cycle later. Each entry that is empty once the exited threads are
removed costs one more cycle, because the entry below is read while the current one is checked. A ``SYNC``
that pops one entry completes in cycle *t* + 3 and a chain of *n* entries in *t* + 2 + *n*. Instructions of
other warps wait in the queue meanwhile.

The active mask, exited mask and depth change in the same clock edge that raises ``ctrl_done_o``, so
``active_mask_o`` is current when the scheduler sees the completion. ``warp_exited_o[s]`` is registered and
is high from that edge on when the exited mask equals the launch mask of a launched warp.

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
cases above.

Traps
-----

A trap changes no mask and no stack entry, retires with its cause and gives ``ctrl_done_o`` with redirect =
0 in the same cycle.

.. list-table::
   :header-rows: 1

   * - Cause
     - Raised when
   * - the arriving ``meta.trap``
     - the instruction arrives with ``meta.trap`` other than ``TRAP_NONE``
   * - ``TRAP_KILLED``
     - ``part_flush_i`` of the instruction's partition is high when it starts or completes
   * - ``TRAP_STACK_OVF``
     - ``SSY`` or a divergent ``BRA`` at depth 16
   * - ``TRAP_STACK_UNF``
     - ``SYNC`` at depth 0, or a pop that runs out of entries with unexited threads left
   * - ``TRAP_FAULT``
     - a subset check fails or a popped entry has bad parity

A warp waiting at a barrier whose partition is flushed gets its ``ctrl_done_o`` (redirect = 0) without a
release, so one completion follows every control instruction.

Mask checks
-----------

Each mask is checked against its parent. A failure raises ``fault_o`` with ``FAULT_SUBSET`` for the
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

The arriving mask is A for ``SYNC`` and empty for a pop after ``EXIT``. The entries that a chain skips have
no arriving threads.

The parity of the active, launch and exited masks of every launched warp is checked in every cycle. A new
error raises ``fault_o`` with ``FAULT_MASK_PARITY`` for the warp's partition in the second cycle after the
bit was flipped, and once per warp until its next ``warp_init_i``. The parity of a stack entry is checked
when it is popped, and a bad entry makes the instruction retire with ``TRAP_FAULT`` and raises
``FAULT_MASK_PARITY``. When an execution fault and a parity error fall in one cycle, the execution fault is
reported first and the parity error in a following cycle.

Parity injection
----------------

``mask_inject_i`` with ``stack`` = 0 flips the parity bit of the warp's active mask. With ``stack`` = 1 it
flips the parity of stack entry ``entry`` of the warp. The stack flip is kept in a flop per entry (512 in
all) that is XORed into the check at the pop and cleared when a push rewrites the entry, which has the same
effect as flipping the stored bit without a read-modify-write of the RAM. An injection into a slot that has
never been launched since reset is ignored.

Testbench
---------

``make -f dv/unit/div/div.mk test-div`` runs ``tb_ksc_divergence``. It contains a warp-level model of the
instruction set's divergence rules and runs small programs on it and on the unit side by side. For every
control instruction it compares the retire cause and fields, ``ctrl_done_o`` and the active mask and
``warp_exited_o`` seen with the completion.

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
     - an active-mask parity flip is reported once within three cycles; a flipped stack entry traps at its
       pop; a flip on an entry that a push rewrites is gone; a branch mask outside the active mask traps
   * - planted corrupt masks
     - stack entries with good parity but an overlapping sibling mask, a narrow reconvergence mask or a
       mask outside the launch mask, written into the RAM by the testbench, are caught as subset faults
   * - traps, barrier, flush
     - an arriving trap changes nothing, a barrier arrives and completes at its release or at a flush, and
       a flushed instruction retires killed

Limits
------

The unit executes one control instruction at a time, so a pop chain of *n* entries holds the other warps'
control instructions for *n* + 1 cycles. Barrier completions go ahead of the queue, one per cycle, so a
barrier that releases many warps at once delays the queue by one cycle per warp. The queue is built from flops (32 entries of 130 bits). The active
mask in ``ctrl_in_i`` is not used, because the unit keeps its own.
