Architecture
============

Kapok-SC is a SIMT shader core of one or two sub-cores (see Two sub-cores), and this page first describes
one sub-core. Warps of 32 threads are launched into 32 warp slots, which belong to
four isolation partitions. At most one warp instruction issues per cycle. Its operands are read from a
four-bank register file by one of eight operand collector units, and it executes as two half-warps of 16
lanes in the INT32 pipe or the FMA pipe, or goes to the memory pipe or the divergence unit. Results
return through the writeback arbiter. Every structure that two partitions could contend for is either split
per partition or arbitrated by one rule that bounds what a partition can take from another.

The core runs on one clock at 400 MHz (2.5 ns) and has one asynchronous reset, synchronized inside the top
and released to each unit through a register of its own (see Reset).

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - Contents
   * - Slot manager
     - ``ksc_slot_manager``
     - launch queues, slot owner map, register block allocator and block table, launch clears, CTA
       barriers, in-flight counters, completion queue, drain and kill sequencing
   * - Fetch
     - ``ksc_fetch``, ``ksc_decode``
     - fetch arbiter, I-cache port with 64 tags, two-entry instruction buffer per warp, fetch epochs,
       decode at buffer fill
   * - Scoreboard
     - ``ksc_scoreboard``
     - pending bits for 64 registers and 4 predicates per warp
   * - Scheduler
     - ``ksc_scheduler``
     - 1,024-cycle window, budgets, pace, partition rank, oldest-first select, slack reclaim, watchdogs
   * - Register file
     - ``ksc_regfile``
     - four SECDED banks, init sweep, scrubber, error injection, predicate file with parity
   * - Operand collector
     - ``ksc_collector``
     - eight units of three operand slots and one reclaim unit, bank read arbitration, staging queues,
       half-warp dispatch
   * - Divergence unit
     - ``ksc_divergence``
     - active, launch and exited masks with parity, reconvergence stacks, control instructions
   * - INT32 pipe
     - ``ksc_int_pipe``
     - 16 lanes, four stages, with the four-byte dot product ``IDP4``
   * - FMA pipe
     - ``ksc_fma_pipe``
     - 16 lanes, five stages, IEEE 754 binary32 with five rounding modes and subnormals, packed binary16
       pairs and the two-element dot product ``FDOT2``
   * - Memory pipe
     - ``ksc_mem_pipe``
     - memory trackers, one coalescing context per partition, 64-entry outstanding table, response unpacking
   * - Writeback arbiter
     - ``ksc_writeback``
     - result pools, load places, per-bank write arbitration, scoreboard release, retire trace
   * - Safety manager
     - ``ksc_safety``
     - APB4 registers, partition state machines, fault aggregation, status and interrupts

Shared types live in ``ksc_pkg`` and the instruction encoding in ``ksc_isa_pkg``. The common blocks are a
FIFO, a round-robin arbiter, an age matrix, the SECDED encoder and decoder, the RAM wrappers
``ksc_ram_1r1w`` and ``ksc_ram_1rw``, the reset synchronizer and the reset release stage. Each unit is
described in a chapter of its own.

Main path
---------

A launch waits in its partition's two-entry queue until the partition has a free slot of its own and enough
free register blocks inside its region. The slot manager then writes the warp's block table, clears the
warp's register rows to zero through the bank write ports, and starts the warp in the divergence unit and in
fetch. The fetch arbiter picks one warp per cycle whose instruction buffer is empty, by partition rank and
then by age, and sends a 16-byte request with a free tag. The response is decoded into the buffer. A response
whose warp epoch has moved on, because of a redirect or a relaunch, is dropped.

The scheduler has two stages. Stage 1 computes from registered state which warps can issue and registers
the result. A warp whose INT or FMA pipe already has eight instructions in flight is eligible only when no
other warp of its partition is, so that the collector units are not all held by instructions queued for one
pipe while the other pipe idles. Stage 2 takes the oldest eligible warp of each partition and then one
partition by rank, and registers the issue packet. The issue cycle t is the cycle in which the packet is
visible to the other units.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - t-2
     - stage 1 computes eligibility (the grant of t-1 and the packet of t-2 are masked out)
   * - t-1
     - stage 2 grants one warp
   * - t
     - the packet reaches the collector, scoreboard, fetch, memory pipe, slot manager and the register
       file's predicate read. The collector allocates a unit, translates registers to bank and row and
       checks the region
   * - t+1
     - bank read arbitration, predicates returned and execution mask formed
   * - t+2
     - RAM read
   * - t+3
     - ECC decode and correction, operand slot fill
   * - t+4
     - hand-off to the staging queue of the pipe at the earliest, unit freed
   * - t+5, t+6
     - half-warps 0 and 1 chosen and registered in the staging queue
   * - t+6, t+7
     - dispatch of half-warps 0 and 1 to the pipe
   * - t+10 to t+12
     - INT results (four stages) or FMA results (five stages) enter the result pool
   * - after
     - the pool picks the complete entry (registered), the entry wins its bank write port, and in the next
       cycle the masked row write, scoreboard release and retire leave from registers

A warp register r of slot s is kept in bank ``(r + s) mod 4``, row ``2b + r[2]``, where b is entry
``r / 8`` of the warp's block table. Block b therefore owns rows 2b and 2b+1 of every bank, and a partition's
region of blocks ``[base, limit)`` owns rows ``[2 base, 2 limit)``.

Operand reads of one warp are made in issue order, and no unit hands off while an older unit of the same warp
still has reads outstanding. A later instruction, even one that reads no register, can therefore never
overwrite a register before an earlier instruction has read it.

Partition rank and isolation
----------------------------

The scheduler computes one partition rank per cycle and registers it. Partitions are ordered by priority
level, then a partition behind its pace (issues in this window below budget times elapsed cycles over 1,024)
ahead of one that is not, and remaining ties are broken by a rotating pointer. Every shared arbiter ranks its
requests by in-budget before reclaimed, then by this rank, then by age within a partition.

Slack reclaim uses only what in-budget work leaves unused, in every structure and not only at the issue
slot. A reclaimed instruction is collected in a reclaim unit, waits in a reclaim place of its pipe's staging
queue, fills a reclaim entry of the result pool and writes load data through a reclaim place of its bank.
In-budget work never uses these, and reclaimed work uses nothing else that is held for more than a cycle.
Where reclaimed work meets in-budget work in a choice made cycle by cycle (bank reads, hand-off routes,
pool picks, bank writes, the divergence pick, fetch and the coalescer), it ranks below. Where a start holds
a resource for a fixed number of cycles (the two dispatch cycles of a pipe and the two-cycle intake of the
memory pipe), reclaimed work starts only when no in-budget request can arrive during the hold. No reclaimed
grant moves a rotating pointer, a tie bit or a count that an in-budget decision reads. A killed reclaimed
instruction takes no pipe cycle: it leaves its staging queue past the pipe and retires from a drop entry of
the result pool. A partition with budget 0 and slack reclaim therefore leaves the retire trace of every
other partition exactly as it is with its slack reclaim off, cycle for cycle, also when it is killed. The requirements name eight collector units, and these serve
in-budget work as before. The reclaim unit is added beside them, because a reclaimed instruction in one of
the eight would hold a unit that in-budget work can want in any later cycle.

Three limits remain. A request of the core held until it is accepted (I-cache and memory requests) cannot
be withdrawn, so while the outside holds ready low, an in-budget request waits behind a reclaimed one that
was presented first. Completions leave a sub-core in the order in which its warps finished, so the
completion of a warp that finished by reclaimed issues can delay another partition's completion, and with
it the reuse of that partition's slot. A partition that reclaims and is in budget again in the next window lends its in-budget
class to its older reclaimed instructions (see the Operand collector), and these then compete as in-budget
work of that partition.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Shared resource
     - Rule
   * - Launch port
     - a launch queue and a ready bit per partition
   * - Warp slots
     - owner map. A partition launches only into its own slots
   * - Register space
     - blocks only inside the partition's region. Every collector read and write row is checked against it
   * - I-cache request port
     - in-budget partitions first, then partition rank, then oldest warp
   * - Issue slot
     - budget per 1,024-cycle window. A partition past its budget issues only with slack reclaim, only in
       a cycle in which no in-budget partition has a warp that could issue but for the collector and pipe
       rules, and only while the reclaim unit is free
   * - Collector units
     - an in-budget partition takes a free unit while it holds fewer than its minimum, or while more units
       are free than the unmet minimums of the other in-budget partitions with a warp that could issue. A
       partition with no such warp reserves nothing. Reclaimed work takes only the reclaim unit. An older
       unit takes the best class of the younger units of its warp behind it
   * - Bank read ports
     - the common rule. Scrub reads take the reserved slot. A pending injection takes its bank's next read
       ahead of ordinary traffic, which slips by a cycle
   * - Staging queues and dispatch
     - the common rule over two places per pipe. A reclaimed instruction waits in the pipe's reclaim place
       and starts its two dispatch cycles only when no in-budget instruction is in the queue or arriving.
       Once its partition is in budget again it competes as that partition's in-budget work, and once its
       partition is flushed it leaves through the drop port to the result pool's drop entry.
       Memory instructions of one partition hand off in issue order
   * - Memory instruction queues
     - one queue of three places per partition, each place a memory credit taken at issue. The pipe takes
       from the queues by the common rule, each queue ranked by the best class it holds, and takes a queue
       holding only reclaimed instructions only when no in-budget queue can be taken during its two cycles
   * - Memory coalescer
     - one context per partition, served by the common rule, skipping a partition with no free tag
   * - Outstanding table
     - a partition holds at most its quota of the 64 tags
   * - Memory response port and load data
     - always ready, one buffer entry per tag. In-budget load writes hold two places per bank in the
       writeback arbiter and take the rank of the best in-budget load waiting for their bank. Reclaimed
       load writes take the bank's reclaim place at their own rank
   * - Result pools and bank write ports
     - a dispatch needs a free pool entry of its kind, five ordinary and one reclaim per pipe. Per bank the
       common rule, with reserved slots for launch clears and scrub corrections
   * - Divergence unit
     - one queue per partition, served by the common rule. Barrier completions go first
   * - Completion port
     - slots and launch-queue entries are held until their completion is accepted

Register file and ECC
---------------------

Each bank is one ``ksc_ram_1r1w`` of 128 rows by 1,248 bits (32 words of 39 bits) with a per-lane write mask,
built from 20 ``fakeregfile_128x64`` macros. Words are encoded with a (39,32) SECDED code on the way in and
checked on every read. A single-bit error is corrected in the data passed on and counted for the partition
that owns the row. A double-bit error in a collector read makes the instruction retire with cause fault and
halts the partition that made the read.

One cycle in 16 of each port is reserved for the scrubber and launch clears, and goes to ordinary traffic
when they have nothing to do. The scrubber reads one row of every bank each ``SCRUB_INTERVAL`` cycles (256
after reset, so a full pass takes 32,768 cycles). A corrected single-bit error is written back unless a write
reached the row after the scrub read. Error injection starts at once, holds the bank from its read to its
write-back and, with verify, re-reads the row so that the error is reported within 16 cycles of the APB
write.

Divergence
----------

The divergence unit keeps each warp's active, launch and exited masks, each with a parity bit checked every
cycle, and a 16-entry reconvergence stack per warp in one 512-entry RAM. The rules of ``SSY``, ``BRA``,
``SYNC`` and ``EXIT`` are those of the instruction set. Each child mask is checked against its parent: at a
divergent branch both new masks lie within the active mask, at a reconvergence pop the arriving mask lies
within the restored one, at a divergence pop the two are disjoint, and every restored mask lies within the
launch mask. A failed check or a parity error is a fatal mask fault for the partition. A warp issues nothing
else while one of its control instructions is unresolved.

Control instructions wait in one queue per partition and are picked by the common rule, one per cycle, into
a pipeline of pick, decide and resolve stages, so a control instruction completes four cycles after it
arrives when nothing is queued. Pushes write the stack in the decide stage and pops read it there. Because a
warp has at most one control instruction in flight, no result is forwarded between instructions. A pop that
finds only exited threads in its entry sends the warp back into its partition queue with the next entry as
its pointer, so a walk through several entries takes one pipeline slot per entry and never holds other
warps. Barrier completions go ahead of the queues.

Memory pipe
-----------

A memory instruction hands its addresses and store data to its partition's instruction queue, which holds
three whole warp instructions. A place in the queue is the partition's memory credit: the scheduler issues a
memory instruction only while its partition has a free place, counting the grants and issues that the credit
does not show yet, and the place comes back when the instruction leaves the queue for the partition's
coalescing context. A collector unit can therefore always hand off a memory instruction, and the operand
read of a partition's next memory instruction overlaps the coalescing of the one before. A queue drains in
order, so it ranks by the best class of any instruction it holds.

The pipe takes one instruction every two cycles from the queues, by the common rule. Address generation adds
the immediate in 16 adders per cycle and checks word alignment. The coalescer takes the lowest remaining
active lane, gathers every active lane in the same 128-byte line, takes a tag from the partition's quota and
presents one line request per cycle, held until accepted. Lane offsets of a load stay with its tag in a
64-entry RAM. The instruction retires when coalescing has finished and all its lines have been written or
answered.

The response port is always ready. Every response is taken into a load-data buffer of one entry per tag, so
a partition's load data waits only for its own bank turns and never holds the port. Each cycle one buffered
load is sent to the writeback arbiter for a bank that has a free place there (two per bank), and its tag is
freed. The writeback arbiter writes a bank's held loads in order, each at the rank of the best load that
waits for that bank in the memory pipe, and returns the place when the row is written. The memory pipe
counts the line done only then, so a load never releases its destination before its data is in the bank.

Two sub-cores
-------------

``ksc_core`` holds one or two sub-cores (parameter ``SubCores``, default 2). A sub-core (``ksc_subcore``)
is the slot manager, fetch and decode, scoreboard, scheduler, register file, collector, INT32 and FMA
pipes, divergence unit and writeback arbiter, wired as in the single sub-core. The memory pipe, the safety
manager and, with two sub-cores, the launch distributor (``ksc_launch_dist``) and the completion merge
(``ksc_done_merge``) are shared.

.. code-block:: text

        launch                 completion              APB4, fault status, irq
          |                        ^                            |
   +------v-------------+   +------+--------+        +----------v-----------+
   | launch distributor |-->| completion    |        |    safety manager    |
   +---+------------+---+   | merge         |        +----------+-----------+
       |            |       +--^---------^--+                   | state, flush, configuration
   +---v--------+ +-v----------+         |                       | (to both sub-cores)
   | sub-core 0 | | sub-core 1 |---------+
   +-+-------+--+ +-+-------+--+
     |       |      |       |
   I-cache 0 |    I-cache 1 |  memory instructions, load writes, retire
           +-v--------------v-+
           | memory pipe      |<--> memory port
           +------------------+

Each sub-core has its own 32 slots, register file, barriers, issue port and scheduler, so a budget
applies to each sub-core on its own, and each sub-core has its own I-cache port because one port of two
instructions per cycle could not feed two issue ports. The two schedulers leave reset in the same cycle, so
their windows agree. Partition state is global: the safety manager drives one state per partition into both
sub-cores, and a kill or fatal fault flushes the partition everywhere. A partition is resident or busy
while anything of it remains in either sub-core, the distributor or the memory pipe.

The distributor places each CTA whole on one sub-core, because a barrier lives in one slot manager. It
holds two launches per partition, so a partition's launch ready bit does not depend on the sub-cores. The
first warp of a CTA picks the sub-core with more free slots of its partition among those that own enough
slots for the whole CTA, and the later warps follow. The completions of the two sub-cores and the
distributor's own (REJECTED and KILLED) are merged in rotation.

The memory pipe keeps a queue and a credit per pair of sub-core and partition and takes one instruction
every two cycles from all of them, ranked by class, then by the partition's position in its own sub-core's
rank, then alternating between sub-cores. Tags, quotas and coalescing contexts are shared, each tag records
its sub-core, and the two sub-cores' load writes leave the load-data buffer in the same cycle, so a busy
bank in one sub-core never holds load data of the other. The Memory pipe chapter gives the details.

Faults and partition states
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Action
   * - illegal instruction, register range, stack overflow or underflow, misaligned address, memory or
       fetch error response
     - the instruction traps and the warp completes with status TRAP. The partition runs on
   * - single-bit ECC error
     - corrected and counted for the partition owning the row
   * - double-bit ECC error, mask or predicate parity error, subset-check failure, region violation
     - fatal for the partition, which halts
   * - watchdog limit, unowned memory response, double-bit error in a row of no region
     - reported only

A partition is DISABLED, RUNNING, DRAINING, KILLING, HALTING or HALTED. Kill and a fatal fault both stop
issue at once, retire every in-flight instruction of the partition as a killed trap (one that raised a
fault keeps cause fault), clear its contexts, trackers, scoreboard bits, barriers and launch queue, and
complete its warps as KILLED or FAULTED. A fault is
visible in the status register and on ``irq_o`` within 16 cycles of the read or check that found it.

Unit boundaries
---------------

Every unit is placed as one region of the die, so a wire between two units can be as long as the core.
To keep such wires within one cycle, a combinational path must never cross more than one unit boundary.
A path may leave a register of one unit and end in a register of the unit it enters, but it must not pass
through a unit from an input to an output. You satisfy the rule in one of two ways at each port: the unit
registers what it receives before any logic drives an output from it, or the unit drives the port from a
register. The gates in ``ksc_core`` that hold the ports closed in reset and that combine the busy flags
count as wiring.

The signals that fan out to most units follow the rule as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - How the rule is met
   * - partition flush
     - registered in the safety manager from the next partition state, and taken one cycle late by the
       collector
   * - partition rank
     - registered in the scheduler, and taken one cycle late by the collector and the writeback arbiter
   * - partition configuration
     - driven from the safety manager's registers
   * - result pool pick
     - registered in each pool, and every output of the writeback arbiter leaves from a register
   * - dispatch to the INT and FMA pipes
     - driven from a register of each staging queue
   * - bank read and write blocked flags
     - formed one cycle ahead by the register file, and registered by the collector and met by the
       registered writes of the writeback arbiter
   * - predicate read and parity check
     - the issue slot registered in the register file, and the predicates and parity check of that slot
       returned from registers in the next cycle
   * - memory hand-off
     - driven from the collector's registered state, with no ready. The memory credit keeps a place free
   * - load writes
     - driven from a register of the memory pipe, with places returned by a registered pulse of the
       writeback arbiter, and the lent rank of each bank registered in the memory pipe
   * - hand-off to the divergence unit
     - driven from the collector's control register

You check the rule with ``make boundary``. It synthesizes each of the fourteen units alone and lists every
path from an input port to an output port that passes through combinational cells only. The target fails
on a path that the table below does not list, and on two listed paths where the output of the first
drives the input of the second in ``ksc_core``, because together they would cross a third boundary. The
clock and reset ports are not data paths and are left out. A listed path is kept on purpose.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 56

   * - Unit
     - Input
     - Output
     - Reason
   * - ``ksc_safety``
     - ``psel_i``, ``penable_i``
     - ``prdata_o``, ``pslverr_o``
     - The read data and the error leave registers and are gated by the access phase of the same cycle.
       Both ends are ports of the core, so the path enters no other unit.
   * - ``ksc_launch_dist``
     - ``sc_launch_ready_i``
     - ``sc_launch_o``, ``sc_launch_valid_o``
     - The ready bits leave registers of the slot managers and choose which placed head is offered to each
       sub-core, and the offer ends in the slot manager's launch queue. The path enters only the slot
       manager it came from. ``make pnr-unit PNR_DESIGN=ksc_launch_dist`` meets it with 102.4 ps under
       the unit port budgets.
   * - ``ksc_done_merge``
     - ``sc_done_valid_i``, ``dist_done_valid_i``
     - ``done_valid_o``
     - The valids leave the completion registers of the slot managers and the distributor and are selected
       by the merge's registered grant onto the core's completion port.
   * - ``ksc_done_merge``
     - ``sc_done_i``, ``dist_done_i``
     - ``done_o``
     - The records leave the same registers and are selected by the registered grant onto the core's
       completion port.
   * - ``ksc_done_merge``
     - ``done_ready_i``
     - ``sc_done_ready_o``, ``dist_done_ready_o``
     - The ready comes from the core's completion port, is gated by the registered grant and ends in the
       completion registers. No valid reaches a ready.

Reset
-----

``rst_ni`` is synchronized by ``ksc_reset_sync`` (two stages) and then released to every unit by its own
``ksc_reset_stage``, a single register. Assertion stays asynchronous through both. Each release stage drives
the reset pins of one unit only, so its net stays within that unit's region and recovery and removal are
timed against one clock edge after the clock tree is built. Only control state is reset. Operand slots,
pool and staging data, write data, the predicate file (cleared by each warp launch) and other datapath
registers have no reset.

Every unit leaves reset on the same edge, the third rising edge of ``clk_i`` after ``rst_ni`` rises, and
works from the cycle after it. The number of registers behind each release stage is given in
Implementation, Reset release. The register file then runs its init sweep of 128 cycles, and every port
opens in the cycle given in Interface, Clock and reset.
