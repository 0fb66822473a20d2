Interface
=========

Sub-cores
---------

``ksc_core`` has one parameter, ``SubCores`` (1 or 2, default 2). A sub-core is everything that issues
and executes: a slot manager with 32 warp slots, fetch and decode, scoreboard, scheduler, a 64 KB register
file, the operand collector, the INT32 and FMA pipes, the divergence unit and the writeback arbiter. The
memory pipe, the safety manager and the APB registers are shared. With two sub-cores a launch distributor
sits ahead of the two slot managers and a completion merge behind them. With ``SubCores`` = 1 there is no
distributor and no merge, and the core behaves as the single sub-core does, port for port except for the
widened fields of the table below (the new fields are then 0).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - With two sub-cores
   * - Warp slots, register file, barriers
     - per sub-core. Slot owners are set per sub-core (``SLOT_OWNER0`` to ``SLOT_OWNER3``). A partition's
       register region applies in both register files alike, and a warp's registers are in the register file
       of its own sub-core.
   * - Launch port
     - one port, through the launch distributor (Launch distribution)
   * - Completion port
     - one port. ``done_o.subcore`` gives the sub-core of the warp slot ``done_o.slot``
   * - I-cache port
     - one port per sub-core, each with its own 64 tags: ``icache_*[s]`` serves sub-core s
   * - Issue, budgets, windows, rank
     - per sub-core. The two schedulers start their window counters together at reset, so window numbers
       agree. A partition's level, budget and slack-reclaim setting apply to each sub-core alike: a budget
       of 256 allows 256 issues per window in each sub-core.
   * - Memory port, tags and quotas
     - shared (Memory). A partition's ``TAG_QUOTA`` bounds the tags it holds for both sub-cores together
   * - Partition state, faults, APB
     - shared. A fatal fault in either sub-core halts the partition in both, and a kill or halt flushes it
       in both sub-cores, the distributor and the memory pipe
   * - Retire trace
     - four lanes per sub-core: ``retire_o[s][lane]``

Clock and reset
---------------

The whole core runs on ``clk_i`` at 400 MHz, the APB4 port included. There is no other clock domain.

``rst_ni`` is an active-low asynchronous reset. It is applied at once and released inside the core through a
two-stage reset synchronizer and one release register per unit, so every unit leaves reset on the third
rising edge of ``clk_i`` after ``rst_ni`` rises. A reset returns every partition to DISABLED, every register
to its reset value and drops all work in flight: no completion is given for a warp that was resident. The
register file then runs its init sweep, which writes zero code words into all 128 rows of the four banks in
128 cycles. ``STATUS.init_done`` rises at its end.

While the unit behind a port is in reset, the port accepts no transfer and offers none. Every port then
opens in the cycle given below, counted from the third rising edge after ``rst_ni`` rises.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Port
     - First cycle in which it can take or offer a transfer
   * - APB (``pready_o``)
     - the first cycle after the edge. An access started during reset waits, and its access phase can
       complete in this cycle
   * - memory response (``mem_rsp_ready_o``)
     - the first cycle after the edge
   * - I-cache response (``icache_rsp_ready_o``)
     - the second cycle after the edge, because the fetch unit registers the ready
   * - launch (``launch_ready_o``)
     - the cycle after the init sweep has finished, when the partition is RUNNING and has room
   * - I-cache and memory requests
     - after ``icache_idle_i`` and ``mem_idle_i`` have been seen high
   * - completion (``done_valid_o``)
     - when a warp completes, and with two sub-cores up to one cycle later, because the merge's grant
       is registered

After a reset the core sends no I-cache request until it has seen ``icache_idle_i`` high, and no memory
request until it has seen ``mem_idle_i`` high. Until then it accepts and drops every response, so a
response to a request made before the reset is never taken as the answer to a new one. A model that resets
with the core may tie both idle inputs high.

Ports
-----

The struct and enum types named in the table are defined in ``rtl/pkg/ksc_pkg.sv``. S is ``SubCores``, and
an array of S ports is indexed by the sub-core.

.. list-table::
   :header-rows: 1
   :widths: 22 6 12 60

   * - Signal
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``launch_valid_i``
     - in
     - 1
     - a warp launch is offered
   * - ``launch_i``
     - in
     - ``launch_t``
     - partition, launch ID, start PC (its low three bits are ignored), thread mask, register count (1 to 64), CTA index (0 to 7), warps in
       the CTA, one 32-bit argument
   * - ``launch_ready_o``
     - out
     - 4
     - bit p: partition p takes a launch now. Registered
   * - ``done_valid_o``
     - out
     - 1
     - a warp completion is offered
   * - ``done_o``
     - out
     - ``done_t``
     - launch ID, partition, sub-core and warp slot, status, trap cause, PC of the trapping instruction
   * - ``done_ready_i``
     - in
     - 1
     - the receiver takes the completion
   * - ``icache_req_valid_o``
     - out
     - S
     - instruction fetch request
   * - ``icache_req_o``
     - out
     - S x ``icache_req_t``
     - 16-byte aligned address and 6-bit tag
   * - ``icache_req_ready_i``
     - in
     - S
     - the I-cache takes the request
   * - ``icache_rsp_valid_i``
     - in
     - S
     - fetch response
   * - ``icache_rsp_i``
     - in
     - S x ``icache_rsp_t``
     - tag, 128 data bits (the instruction at the lower address in bits 63:0), error
   * - ``icache_rsp_ready_o``
     - out
     - S
     - the core takes the response
   * - ``icache_idle_i``
     - in
     - S
     - the I-cache holds no request of this core
   * - ``mem_req_valid_o``
     - out
     - 1
     - memory line request
   * - ``mem_req_o``
     - out
     - ``mem_req_t``
     - line address (address bits 31:7), space (1 shared, 0 global), write, 128 byte enables, 1,024 data
       bits (byte i in bits 8i+7:8i), 6-bit tag, partition
   * - ``mem_req_ready_i``
     - in
     - 1
     - the memory takes the request
   * - ``mem_rsp_valid_i``
     - in
     - 1
     - memory response
   * - ``mem_rsp_i``
     - in
     - ``mem_rsp_t``
     - tag, 1,024 data bits, error
   * - ``mem_rsp_ready_o``
     - out
     - 1
     - the core takes the response
   * - ``mem_idle_i``
     - in
     - 1
     - the memory holds no request of this core
   * - ``psel_i`` ... ``pslverr_o``
     - 
     - APB4
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``, ``pwdata_i[31:0]``, ``pstrb_i[3:0]``,
       ``pprot_i[2:0]``, ``prdata_o[31:0]``, ``pready_o``, ``pslverr_o``
   * - ``fault_status_o``
     - out
     - 4 x ``part_status_t``
     - per partition: state, halted, class of the first fatal fault and the sub-core it came from
   * - ``irq_o``
     - out
     - 4
     - level interrupt per partition
   * - ``retire_o``
     - out
     - S x 4 x ``retire_t``
     - retire trace of each sub-core, one lane each for INT, FMA, memory, control and traps

Handshakes
----------

Every valid/ready pair transfers in a cycle in which both are high. A valid output of the core stays high
with a stable payload until it is accepted. A launch transfers when ``launch_valid_i`` and
``launch_ready_o[launch_i.part]`` are both high. The core samples ``launch_i`` only then.

Launch and completion
~~~~~~~~~~~~~~~~~~~~~

``launch_ready_o[p]`` is high when, in the cycle before, partition p was RUNNING, or DRAINING while it
still held a warp or a launch, its region clear after enable had finished, its two-entry launch queue had
room and the init sweep had finished. It leaves a register, so it rises and falls one cycle after the
partition state, the end of the region clear and the end of the init sweep, and a queue place is offered
one cycle after it is freed. A launch taken in the first cycle of a kill or halt is completed KILLED. A
draining partition that holds no warp and no launch closes the port, because each of its launches would be
REJECTED. A launch is checked when it leaves the queue. It is completed at once with
status REJECTED, without taking a slot, when its register count is 0 or above 64, its thread mask is empty,
its CTA warp count is 0, or it needs more register blocks (register count divided by 8, rounded up) than the
partition's region holds. While a partition drains, a launch is REJECTED unless its CTA already has a
launched warp in the partition.

Every accepted launch gets exactly one completion:

.. list-table::
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - OK
     - 0
     - every thread of the warp executed ``EXIT``
   * - TRAP
     - 1
     - an instruction trapped. ``done_o.cause`` and ``done_o.pc`` give the cause and the PC
   * - KILLED
     - 2
     - the partition was killed while the warp was resident, or was killed or halted while the launch was
       still queued
   * - FAULTED
     - 3
     - the partition halted on a fatal fault while the warp was resident
   * - REJECTED
     - 4
     - the launch failed its checks, or came while the partition drained

A warp slot and a launch-queue entry stay taken until their completion has been accepted, so completions
wait in the core for as long as ``done_ready_i`` is low and are never lost. Completions leave in the order
in which the warps finished. The order between partitions is free. A warp finishes in the first cycle in
which at least four cycles have passed since it stopped issuing (exit, trap, kill or halt), none of its
instructions is in flight and no fetch of it is outstanding. A warp's completion follows every retire of
the warp on ``retire_o``.

Launch distribution
~~~~~~~~~~~~~~~~~~~

With two sub-cores every launch enters the distributor, which holds a two-entry queue per partition and
places each CTA whole on one sub-core, because barriers are per sub-core. ``launch_ready_o[p]`` is then
high when, in the cycle before, partition p was RUNNING, or DRAINING while it still held a warp or a launch
anywhere in the core, the region clear of both sub-cores had finished, the distributor's queue of p had room
and both init sweeps had finished. It depends on no sub-core's launch queue.

The head of a partition's queue is placed as follows:

* A launch whose CTA index has a CTA in progress in the partition follows that CTA to its sub-core. A CTA is
  in progress from the placement of its first warp until as many of its warps as its first warp's
  ``cta_warps`` have left the distributor (a warp completed by the distributor counts as having left), or
  until the partition leaves RUNNING and DRAINING. A first warp with ``cta_warps`` of 0 starts no CTA.
* Otherwise the launch is the first warp of a new CTA. A first warp whose partition is DRAINING completes
  REJECTED from the distributor, with ``subcore`` 0, ``slot`` 0, cause TRAP_NONE and PC 0, as its sub-core
  would reject it. A sub-core can hold the CTA when the
  partition owns at least ``cta_warps`` of its slots. A first warp that no sub-core can hold completes
  REJECTED from the distributor, with ``subcore`` 0, ``slot`` 0, cause TRAP_NONE and PC 0.
* A sub-core has room for the CTA when it has at least ``cta_warps`` free slots of the partition. The free
  slots of a partition in a sub-core are its owned slots that hold no warp and no completion, less the
  launches of the partition in that sub-core's launch queue or on their way to it, and less the warps still
  to come of its CTAs in progress there. A sub-core's count before the warps to come are taken off is 0
  when the launches queued for the partition exceed its free owned slots. Of the sub-cores with room, the one with more free slots is chosen,
  sub-core 0 on a tie. While no sub-core that can hold the CTA has room, the first warp waits at the head of
  its queue. The free slots less the warps to come are compared as signed numbers.
* While the partition drains, a launch whose sub-core holds no warp or launch of the partition completes
  REJECTED from the distributor, because that sub-core's launch port is closed for the partition.

The placement counts slots only. As with one sub-core, the register blocks of a partition's region must
hold the registers of every warp that its launcher keeps resident at once, or a CTA can wait at its barrier
for a warp that waits for blocks. The warps of one CTA must be launched one after another, with no warp of
another CTA of the same partition between them, because a first warp that waits for room holds back the
later launches of its partition. Where either CTA executes ``BAR``, a CTA index must not be reused in a partition before every warp of
the previous CTA with that index has completed, as with one sub-core, because a launch whose index matches
a CTA still resident in a sub-core joins its barrier.

A placed launch moves to the launch queue of its sub-core once that queue has room, and each sub-core takes
one launch per cycle, from the partitions in rotation. So launches of one partition enter the sub-cores in
the order in which they were accepted, and a launch waiting for room blocks the later launches of its own
partition only. Every other check of a launch (register count, thread mask, ``cta_warps`` of 0, region
size, a drain of a CTA in progress) is made by the slot manager of its sub-core, as with one sub-core. A
kill or halt completes every launch in the partition's distributor queue KILLED, with ``subcore`` 0 and
``slot`` 0, except a launch whose REJECTED completion is already waiting, which keeps it. A launch can
still be handed to its sub-core in the first cycle of a kill or halt, and that sub-core completes it
KILLED. After a kill or halt the launcher must not send the remaining warps of a CTA that the kill cut,
because they would open a new CTA that never fills. A first warp placed before a drain began is handed
off under the drain rule for later warps.

A launch that a sub-core's slot manager completes REJECTED or KILLED without a slot carries that
sub-core in ``subcore`` and 0 in ``slot``. The completions of sub-core 0, sub-core 1 and the distributor
are merged in rotation onto ``done_o``. Those
of one sub-core leave in the order in which its warps finished. The order between the sub-cores and the
distributor is free. A distributor queue entry stays taken until its completion has been accepted.

Instruction fetch
~~~~~~~~~~~~~~~~~

The core fetches 16-byte lines. A tag is not reused until its response has arrived, so the 64 tags can be
outstanding at once and responses may return in any order. A response with ``err`` set makes the
instruction at the fetch PC, the first that the warp takes from the line, trap with cause fetch error when
it issues. The core raises ``icache_rsp_ready_o``
whenever it is out of reset.

Memory
~~~~~~

The memory pipe sends one request per 128-byte line that a warp instruction touches. A load request carries
``write`` = 0 and byte enables for the words that the warp reads. A store request carries ``write`` = 1, byte
enables for the words written and their data. Every request, load or store, must get exactly one response,
and responses may return in any order. A response with ``err`` set makes the instruction trap with cause
memory error, and the load data of that response is not written. A response whose tag is not outstanding is
accepted, dropped and reported in ``UNOWNED``.

The memory must perform requests to the same address in the order in which it accepted them. Requests of one
partition from one sub-core leave in the order of issue of their instructions, and the lines of one
instruction in ascending order of their lowest lane. There is no ordering between partitions, nor between
the two sub-cores. A partition holds at most its ``TAG_QUOTA`` of the 64 tags, for both sub-cores together.

With two sub-cores the memory pipe has an instruction queue and a credit for each pair of sub-core and
partition, and takes one warp instruction every two cycles from all eight queues together. Of the queues
whose partition's coalescing context is free, the one whose best instruction is in budget ranks above one
holding only reclaimed instructions, then the partition that ranks higher in its own sub-core's rank wins.
A tie between the two queues of one partition goes to the sub-core that did not win the partition's last
such tie, and a tie between queues of different partitions to the sub-core that did not win the last tie
of that kind, with ties of reclaimed queues recorded apart from those of in-budget queues. A queue
holding only reclaimed instructions is taken only in a cycle after which no queue with an in-budget
instruction could be taken in the next cycle. The coalescer ranks each partition's context by the rank of the sub-core whose instruction
it holds, and equal keys go to the older context. Each tag records its sub-core. Load data is written to the register banks of the tag's
sub-core. Each sub-core has a load-data buffer of its own, written from the response port, so the two
sub-cores' load writes leave in the same cycle and a bank conflict in one sub-core never holds the other's.
A kill or halt returns the partition's credits in both sub-cores.

The core accepts one response in every cycle. ``mem_rsp_ready_o`` is high in every cycle from the one in
which the memory pipe leaves reset, and depends on nothing else. Every response is taken into a load-data
buffer with one entry per tag, so neither a busy register bank nor another partition's traffic can hold the
port. Load data leaves the buffer for the register banks by the common rank rule of each bank. The tag of a
load is free again once its data has left the buffer, and the tag of a store or an error response once the
response is taken. A store or error response may complete its instruction before a load response accepted
earlier.

Retire trace
~~~~~~~~~~~~

Every issued instruction appears exactly once on one of the four ``retire_o`` lanes, whether it completed or
trapped. The trace has no handshake.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - an instruction retires this cycle on this lane
   * - ``part``, ``slot``, ``launch_id``
     - the warp
   * - ``seq``
     - the warp's issue sequence number, 0 for its first instruction
   * - ``pc``
     - the instruction's PC
   * - ``reclaimed``
     - the instruction issued by slack reclaim
   * - ``win``
     - the low eight bits of the number of the scheduler window in which the instruction issued and was
       counted against its partition's budget (the window counter starts at 0 when the core leaves reset)
   * - ``cause``
     - 0 when the instruction completed, or its trap cause (see the instruction set)
   * - ``sig``
     - XOR over the threads l of the execution mask of the value written rotated left by l bits. A
       predicate result counts as the value 0 or 1. The field is 0 for an instruction that writes nothing
       or traps

Lane 0 carries INT pipe results, lane 1 FMA pipe results, lane 2 loads and stores, and lane 3 control
instructions and the traps that decode raises (illegal instruction, register range, fetch error). Instructions
of one warp may retire out of order across lanes. Use ``seq`` to put them back in order.

With two sub-cores each retire lane set carries the instructions of its own sub-core, and ``slot`` is a
slot of that sub-core.

Fault reports
-------------

Every unit that checks for faults reports them to the safety manager on sources of its own, and the safety
manager takes all sources of both sub-cores in every cycle. A source that serves several partitions has a lane per partition
or grants them in a rotation with a fixed bound. The first fault of a partition therefore reaches its
``FAULT`` flags, ``fault_status_o`` and, with ``CTRL.irq_en`` set, ``irq_o`` within the cycles below,
whatever the other partitions report. The count starts in the cycle in which the unit's check finds the
error, and the limit is 16 cycles.

.. list-table::
   :header-rows: 1
   :widths: 18 36 28 18

   * - Source
     - Detection
     - Sharing between partitions
     - Cycles to status and ``irq_o``
   * - register file, collector reads
     - double-bit error in a bank's response to a collector read
     - a pending flag per partition, granted in rotation, one grant per cycle
     - 5 (2, plus up to 3 while the other partitions are granted)
   * - register file, scrub and verify reads
     - double-bit error in the one maintenance read decoded per cycle
     - none
     - 2
   * - register file, predicate read
     - parity error of the one predicate read per cycle
     - none
     - 2
   * - collector, region check
     - an operand register outside the partition's region, at issue (one issue per cycle)
     - none
     - 2
   * - divergence unit, execution
     - a failed subset check or a popped stack entry with bad parity (one instruction per cycle)
     - none
     - 2
   * - divergence unit, masks
     - a bad stack entry read back after an injection, or a new parity error of a warp's active, launch or
       exited mask
     - a lane per partition, further errors of one partition one per cycle
     - 2
   * - memory pipe
     - a response whose tag is not outstanding, found in the cycle after the response is taken
     - none. It sets ``UNOWNED[0]``, which belongs to no partition and raises no interrupt
     - 2, in ``UNOWNED``

``make test-div`` measures the first cycle of the divergence rows for every partition under bursts and
streams of faults in all four partitions, and ``make test-safety`` the second cycle for events of all
partitions and sources in one cycle. The other rows are bounds taken from the pipelines of their units and
are not measured by these targets. The cycles from the APB write of an injection are given in the section
Registers.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two threads of one store write one word
     - the higher-numbered thread's value is stored
   * - Two partitions access one global line
     - the order is free. Each request is answered on its own tag
   * - A load and a store of one warp to one word
     - program order: the store's request leaves before the later load's request
   * - A scrub write-back and an instruction write to one row
     - the instruction's write stands. A scrub write-back is dropped if any write reached the row after the
       scrub read
   * - An error injection and an instruction write to one bank
     - the injection holds off other accesses to the bank from its read to its write-back (and verify read),
       so no write is undone
   * - Two injections on the register file
     - an ``INJECT_RF`` write that arrives while the register file is busy with earlier injections is
       refused with ``pslverr_o``. Every accepted injection takes effect, in the order of the writes
   * - A read and a write of one row in one cycle
     - the read returns the old data. The scoreboard keeps instructions from depending on this
   * - A kill and an in-flight memory response
     - the response frees its tag and its data is dropped. The instruction retires with cause killed
   * - A kill while a request is presented and not accepted
     - the request stays presented until accepted, then its tag is orphaned and freed by its response
   * - A budget running out on the last cycle of a window
     - an issue in the last cycle of a window counts in that window, and one in the first cycle of the next
       counts in the new window
   * - A launch and a completion of one slot
     - a slot is relaunched only after its completion has been accepted and no fetch of its old warp is
       outstanding
   * - Completions of two partitions
     - leave in the order the warps finished. The order between partitions is free
   * - Completions of two sub-cores, or of a sub-core and the distributor
     - merged in rotation. The order between them is free
   * - Heads of two partitions' distributor queues placed on one sub-core
     - the sub-core takes one launch per cycle, the partitions in rotation
   * - Memory instructions of one partition from both sub-cores
     - the arbiter rule of Memory decides. Each sub-core's instructions keep their issue order, and the
       order between the sub-cores is free
   * - Load data for both sub-cores in one cycle
     - both are written in that cycle, each in its own sub-core's banks
   * - A kill while launches wait in the distributor
     - each completes KILLED from the distributor

Registers
---------

.. include:: registers.rst
