Slot manager
============

The slot manager (``ksc_slot_manager``) takes warp launches, places each warp into a warp slot of its
partition with register blocks from the partition's region, clears those registers, starts the warp, counts
its instructions in flight and reports its completion. It also keeps the CTA barrier table and tells the
safety manager which partitions still hold anything. The file list is ``rtl/slot/slot.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ksc_slot_manager``
     - slot states, in-flight counters, free-block bitmap, block table, clear-port and warp-start
       arbitration, completion port
   * - ``ksc_slot_launch``
     - one per partition: two-entry launch queue (``ksc_fifo``), launch checks, block allocation, register
       clear sequencing, region clear at enable
   * - ``ksc_slot_barrier``
     - CTA barrier table, eight entries per partition
   * - ``ksc_slot_order``
     - oldest-first selection of completion records

Launch
------

``launch_ready_o[p]`` is a register. It is set for the next cycle when partition p is RUNNING, or DRAINING
while it still holds anything (see ``part_resident_o`` below), its region clear after enable has finished,
its launch queue still has room after this cycle's push, and ``rf_init_done_i`` is high. The partition
state, the end of the region clear and ``rf_init_done_i`` therefore reach the port one cycle late, and no
input passes through the slot manager to the port or to the safety manager in the same cycle. A pop of the
queue opens it one cycle late too, because the launch checks that decide the pop are left off this path.
The launch source may withdraw or change a launch whose ready bit is low.

Because of the extra cycle, a launch can be taken in the first cycle of KILLING or HALTING. It is then
completed KILLED like any queued launch. A draining partition that holds nothing closes its port, because
each of its launches would be REJECTED and the safety manager disables it at the next edge. The port
never takes a launch for a DISABLED or HALTED partition, which the unit asserts.

Each partition has its own launch sequencer, so a partition that waits for a slot, for blocks or for the
clear port never holds back another partition's launches. The sequencer looks at the head of its queue and
does one of the following:

.. list-table::
   :header-rows: 1

   * - Head
     - Action
   * - partition KILLING or HALTING
     - complete the launch KILLED
   * - register count 0 or above 64, empty mask, CTA warp count 0, or more blocks than the region holds
     - complete the launch REJECTED
   * - DRAINING and no launched or completed warp of its CTA in the partition
     - complete the launch REJECTED
   * - a free slot of the partition without a busy fetch tag, and enough free blocks in the region
     - claim the lowest such slot and start the launch
   * - otherwise
     - wait

A REJECTED or KILLED launch keeps its queue entry until its completion has been accepted at the port.

With one block needed per eight registers (n blocks) and no contention, a launch runs as follows, counting
from the cycle of the launch handshake:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - launch handshake, the launch enters the queue
   * - 1
     - checks and slot claim, ``slot_info_o`` written at the end of the cycle, queue entry freed
   * - 2 to 1 + n
     - one block per cycle from a priority encoder over the free blocks of the region, written into
       ``block_table_o``
   * - 2 + n to 1 + 3n
     - both rows of every block offered to every bank, one row per bank and cycle
   * - 3 + n to 2 + 3n
     - ``clr_req_o`` valid, each row held until ``clr_ready_i``
   * - 4 + 3n
     - the last clear has been written, the warp asks to start
   * - 5 + 3n
     - ``warp_init_o`` pulses
   * - 6 + 3n
     - ``warp_ready_o`` rises

A warp of 8 registers therefore starts in cycle 8 and one of 64 registers in cycle 29 (checked by
``make test-slot`` with ``clr_ready_i`` high in every cycle). In the core, the writeback arbiter
acknowledges a clear in the cycle after its grant, so a bank takes a row at most every other cycle and
the clear steps take at least twice as long. Each bank has its own clear request register, which the
four sequencers share by round robin. ``warp_init_o`` carries one start per cycle, also by round robin.

Enable
------

When partition p enters RUNNING from DISABLED, its sequencer clears every row of the region, blocks
``reg_base`` to ``reg_limit`` - 1 with rows 2b and 2b + 1 in all four banks, through the same clear
requests. ``launch_ready_o[p]`` stays low until the cycle after the last of these writes has been made,
which is 2 x (``reg_limit`` - ``reg_base``) + 4 cycles after the enable without contention (checked by
``make test-slot``). The clear waits for ``rf_init_done_i``.
This removes any latent double-bit error that an earlier fault left in an unused row, so it cannot halt the
partition again after recovery.

``region_zeroed_o[p]`` is a register that rises in the cycle after the last write of the clear reaches the
register file, or two cycles after the enable at the earliest when the region is empty. It stays high while
the partition is RUNNING or DRAINING and falls in the cycle after the partition leaves both states. The
safety manager stops dropping the partition's scrub reports when it sees the flag (Safety manager, Region
clear after enable).

Running warps
-------------

A slot is FREE, LAUNCH (claimed), RUN or DONE (completion record made). In RUN the slot keeps an in-flight
count, which rises by one for ``issue_i`` with its slot and falls by one for every ``retire_i`` lane with
its slot, so up to four in one cycle.

The warp stops on its first retire with a cause other than TRAP_NONE, on ``warp_exited_i``, or when its
partition is KILLING or HALTING. ``warp_ready_o`` is registered and falls in the cycle after the stop.
The cause and PC of the first trap are kept. When several lanes trap the slot in one cycle, the lowest lane
wins. ``warp_exited_i`` is ignored in the cycle of ``warp_init_o`` for the slot, because it still shows the
previous warp there.

The trapping retire lanes are held in a register for one cycle before they are ordered and recorded,
because the writeback retires in the cycle of its pick. The stop still follows the retire in the same
cycle. The completion status looks at the held lanes too, so it does not show the extra cycle, and the
record is read only after the held lanes are in it. The finished count of the barrier takes the trap from
the record instead (see CTA barriers).

A stopped warp completes in the first cycle in which all of these hold: four cycles have passed since
``warp_ready_o`` fell, its in-flight count is 0, no issue for it arrives, and ``fetch_busy_i`` for its slot
is low. The four cycles cover a latency of up to five cycles from ``warp_ready_o`` to ``issue_i`` or to
``fetch_busy_i``, so nothing decided from the last ready cycle can follow the completion.

.. list-table::
   :header-rows: 1

   * - Condition at completion
     - Status
     - ``cause``, ``pc``
   * - partition KILLING
     - KILLED
     - 0, 0
   * - partition HALTING
     - FAULTED
     - 0, 0
   * - a trap was retired
     - TRAP
     - first trap
   * - otherwise (exited)
     - OK
     - 0, 0

A warp whose completion was made before its partition entered HALTING keeps that status, so a warp that
retired a TRAP_FAULT instruction can complete TRAP with cause TRAP_FAULT.

Completions
-----------

Each slot and each launch-queue head holds at most one completion record, so at most 36 records can
wait, within the 40 entries of one per slot and one per launch-queue entry. ``done_o`` is a register that
holds its record until ``done_ready_i``. It is loaded with the oldest waiting record, so records leave in
the order in which they were made, and records made in one cycle leave lowest slot first, then queue heads
by partition. A record is made in the cycle its warp completes or its queue head is found REJECTED or
KILLED. A rejected or killed launch is reported with ``slot`` 0, ``cause`` TRAP_NONE and ``pc`` 0.

The slot and its blocks return to the free pool, and a queue head leaves the queue, in the cycle its
completion is accepted. So no record is ever made for a holder that still has one, and a long
``done_ready_i`` stall fills slots and queues, which drops ``launch_ready_o``, instead of losing
completions.

Drain, kill and halt
--------------------

While DRAINING, launches are still taken. A launch of a CTA that already has a launched or completed warp in
the partition is launched as usual, and every other launch is completed REJECTED. Running warps finish as
usual.

In KILLING or HALTING no launch is taken, queued launches are completed KILLED from the head, and resident
warps stop and complete KILLED (KILLING) or FAULTED (HALTING) once their in-flight count is 0 and no fetch
is busy. A launch that was claimed before the kill finishes its block allocation and register clear, is
never announced on ``warp_init_o``, and completes with the partition's status.

``part_resident_o[p]`` is high while partition p has a slot that is not FREE, a queued launch, a sequencer
at work (launch, region clear or a queue-head record), or ``launch_ready_o[p]`` high. The last term keeps a
draining partition from being disabled in the cycle a launch enters its queue, without a path from
``launch_valid_i``. A drain therefore ends one cycle after the last warp or launch has left, where it
ended in the same cycle when the handshake itself was counted.

``free_slots_o[p]`` is a register read by the launch distributor of a core with two sub-cores. It holds the
number of FREE slots that partition p owns, less the launches of p in its launch queue, both as they were in
the cycle before. When the queue holds more launches than there are such slots, it is 0. A FREE slot whose
fetch is still busy is counted, although it cannot be claimed until the fetch ends.

The slot manager does not know its sub-core and leaves ``done_o.subcore`` at 0. The completion merge sets it
(Sub-core wrapper).

CTA barriers
------------

The barrier table has one entry per partition and CTA index (32 entries). An entry opens when the first
warp of its CTA is claimed, takes the CTA warp count from that launch, counts warps of the CTA whose
completion has been accepted, and closes when that count reaches the CTA warp count, or when the partition
leaves RUNNING and DRAINING. A warp of a CTA whose entry is open joins that CTA.

``bar_arrive_i`` marks the warp as waiting. It counts as arrived while it waits and ``store_pending_i`` for
it was low in this cycle and the one before. A warp counts as finished once its trap is recorded, or from
the cycle after ``warp_exited_i`` rises, until its completion is accepted, and as a completed warp of the
entry after that. When arrived plus finished plus completed warps reach the CTA warp count, ``bar_release_o``
pulses for every arrived warp of the CTA in the next cycle. The release is registered.

The exits, the traps and ``store_pending_i`` reach the counts through a register, so that no input of the
unit and no trap lane drives the adders. The counts use ``store_pending_i`` of the cycle before, and a
waiting warp that is not finished and has ``store_pending_i`` high in this cycle holds its whole entry
closed. No warp is released in a cycle in which a waiting, unfinished warp of its CTA has a store pending,
and a release that waits only for a store comes two cycles after the store's flag falls.

Checks
------

The unit carries concurrent assertions on the done, clear and launch handshakes, the launch queues, the
in-flight counters (no underflow, no overflow), block allocation and release, issue and retire only for
running warps, one completion record per holder, the completion queue bound of 40, and no claim of a slot
with a busy fetch tag. The bound of 40 holds by construction. The assertion that no record is made for a
holder that still has one is the check that completions are not lost.

``make test-slot`` runs ``dv/unit/slot/tb_ksc_slot_manager.sv``. It models the scheduler (issue two cycles
after ``warp_ready_o``), the pipes (retire after 1 to 13 cycles on up to four lanes), fetch, the clear
port and the completion port with random backpressure, and checks every completion against the launch,
slots and blocks against the owner map and regions, clears before every start, and the completion order.
Directed parts cover launch latency, the region clear at enable and the rise of ``region_zeroed_o``, a CTA
barrier with a trapped warp and a pending store, a barrier whose last warp raises a store in its first
waiting cycle, a 3,000-cycle completion stall under rejected and short launches on all partitions, drain
with a partly launched CTA, kill and halt with warps and launches queued while another partition completes
under a stalled port, and a relaunch held by ``fetch_busy_i``.

Limits
------

``fetch_busy_i`` must also cover a fetch request that is presented to the instruction cache and not yet
accepted, or a slot could be reused while that request is pending. ``warp_exited_i`` must drop no later
than the cycle after ``warp_init_o``. A launch whose CTA index matches an open entry joins that CTA even if
the distributor meant a new CTA, so a CTA index must not be reused in a partition before every warp of the
previous CTA with that index has completed.
