Verification
============

The top-level testbench runs ``ksc_core`` with models of everything around it and checks each retired
instruction against a warp-level reference model. The model is written from the instruction set, the
interface chapter and the register map, never from the RTL. Every test is self-checking and runs from a
fixed seed, so a failure repeats exactly.

Testbench
---------

The testbench is plain SystemVerilog classes joined by mailboxes, with one test object chosen by
``+TEST=<name>``. It runs on a 10 ns clock, samples the core's outputs at each rising edge and drives its
inputs with nonblocking assignments just after the edge.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Component
     - File
     - Role
   * - Launch driver
     - ``dv/tb/ksc_agents.svh``
     - work distributor: holds ``launch_valid_i`` and the launch until ``launch_ready_o`` of its partition
       is high, with random gaps. In the deep random test it keeps a queue per partition and offers each
       cycle a launch of a partition whose ready bit is high
   * - I-cache model
     - ``dv/tb/ksc_agents.svh``
     - tagged, out of order, latency and backpressure knobs, response gaps, error lines, drives
       ``icache_idle_i``; checks alignment, that no busy tag is reused and that ``icache_rsp_ready_o`` is
       high whenever a response is offered from the second cycle out of reset on
   * - Memory model
     - ``dv/tb/ksc_agents.svh``
     - global and per-partition shared space, tagged, out of order, latency 1 to 400 cycles, request
       backpressure with bursts, response gaps, error lines, drives ``mem_idle_i``; checks that no
       outstanding tag is reused, and counts the tags held in all and per partition
   * - APB driver
     - ``dv/tb/ksc_agents.svh``
     - APB4 reads and writes with strobes and ``pprot``; checks ``pslverr_o`` on every access
   * - Core monitor
     - ``dv/tb/ksc_agents.svh``
     - passes retires and accepted completions to the scoreboard, retires first within a cycle, and drives
       ``done_ready_i`` with random stalls
   * - Scoreboard
     - ``dv/tb/ksc_scoreboard.svh``
     - orders each warp's retires by ``seq``, steps the model once per retire and compares; checks every
       completion and the final memory
   * - Kernel generator and assembler
     - ``dv/tb/ksc_kernel.svh``, ``dv/tb/ksc_asm.svh``
     - random kernels from the seed, and one encoder function per instruction form
   * - Interface checks
     - ``dv/tb/ksc_core_if.sv``
     - concurrent assertions on the handshakes, on reset behaviour and on ``mem_rsp_ready_o``, which must
       be high in every cycle after the units leave reset
   * - Window checker
     - ``dv/tb/ksc_window_checker.svh``
     - counts each partition's issues per scheduler window exactly from the retire records' ``win`` and
       checks budgets, slack reclaim and the ``ISSUED``, ``RECLAIMED`` and ``WINDOW`` registers (see below)
   * - Tests
     - ``dv/tests/ksc_top_tests.svh``, ``dv/tests/ksc_random_tests.svh``
     - one class per test

The memory model performs an access when it accepts the request and answers later, in random order. Two
requests to one address are therefore performed in acceptance order, as the interface requires. A store's
response carries random data. The memory holds a seeded value in every word that has not been written, so
loads of untouched memory are checked too.

Reference model
---------------

``dv/model/ksc_model_pkg.sv`` holds one class per warp with its registers, predicates, PC, active,
launch and exited masks and its reconvergence stack. ``step()`` executes one instruction and returns its
``seq``, PC, trap cause, retire lane and signature. The model covers the whole instruction set, the
divergence rules, CTA barriers (as seen by one warp), global and shared memory and every trap cause that
an instruction can raise on its own (1 to 7). FP32 arithmetic comes from the package
``dv/model/ksc_fp_model_pkg.sv``, written in SystemVerilog from the Instruction set. It works on exact integer
significands and rounds once in each of the five modes, so RMM needs no special case. The testbench imports
no C code, so the simulator keeps one build of it for every test.

The scoreboard creates a warp's model at its first retire, because the model needs the warp slot that the
core chose. It then steps the model only when the retire with the next ``seq`` has arrived. On a trap the
model goes on as if the trapping instruction did nothing, so that the younger instructions that the core
still retires are checked. Any prefix of them is accepted, and a retired instruction that reads the
trapping instruction's destination is an error. Because memory writes are applied as retires are stepped,
the expected memory holds exactly the stores that the core completed.

At a completion the scoreboard checks status, cause, PC (for TRAP), partition and slot against the model,
and that no retire of the warp is missing or comes later. Launches that break a launch rule are predicted
REJECTED. After the last completion the testbench waits until both idle inputs are high and then compares
every word that either memory holds.

Random kernels
--------------

Each kernel starts with a prologue that reads the launch ID, lane and argument and builds two per-thread
pointers into a 64 KB slice of memory owned by the launch (argument plus launch ID times 64 KB): a linear
one (lane times 4) and a strided one (lane times 260, one line per thread). The body mixes integer, FP32,
packed FP16, dot-product, predicate and memory instructions, FP constants that reach the corners (zeros,
infinities, NaNs, subnormals, halves and exact ties, and pairs of binary16 specials), and guards on a share
of instructions. A share of the INT-pipe picks is ``IDP4`` (with each signedness) and the same share of the
FMA-pipe picks is one of ``HADD2``, ``HMUL2``, ``HFMA2``, ``HMIN2``, ``HMAX2``, ``F2H2``, ``H2F`` and
``FDOT2`` (``FDOT2`` twice as often as each of the others). The kernel ends by storing every register to
a dump area of its slice, so the final register state is checked through memory, and then exits.
Because every warp works in its own slice, the expected memory does not depend on how warps interleave.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Plusarg
     - Default
     - Effect
   * - ``WARPS``
     - 12
     - random warps launched
   * - ``BODY``
     - 40
     - body instructions per kernel
   * - ``W_INT``, ``W_FP``, ``W_MEM``, ``W_CONST``
     - 40, 30, 20, 10
     - weights of integer, FP, memory and FP-constant instructions
   * - ``PACKED``
     - 20
     - percent of integer picks that are ``IDP4`` and of FP picks that are packed FP16 or ``FDOT2``
   * - ``DIVERGE``
     - 0
     - depth of if/else nests (``SSY``, guarded ``BRA``, ``SYNC``) split by lane number
   * - ``PARTS``
     - 1
     - partitions enabled, with warps spread over them
   * - ``LAT_MIN``, ``LAT_MAX``
     - 1, 40
     - memory latency in cycles
   * - ``MEM_STALL``, ``IC_STALL``, ``DONE_STALL``
     - 10, 10, 10
     - percent of cycles with ``mem_req_ready_i``, ``icache_req_ready_i`` or ``done_ready_i`` low
   * - ``IC_LAT_MAX``
     - 12
     - longest I-cache latency
   * - ``REJECTS``
     - 0
     - extra launches that break a launch rule
   * - ``REGION_BLOCKS``
     - 16
     - register region size of each partition in use
   * - ``WATCHDOG``
     - 200000
     - cycles after which the test fails as hung

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Test
     - Seed
     - What it does
   * - ``test-fp-model``
     - \-
     - the model's arithmetic against Berkeley SoftFloat (``softfloatpy``) and against the FMA
       testbench's packed FP16 reference and operands (``dv/fma/fp16_ref.py``,
       ``dv/fma/fp16_vectors.py``): 461,064 vectors from ``dv/model/gen_fp_vectors.py`` in the last run
       of ``make test-fp-model``. The FP32 part has 328,000, 8,000 for each of ``FADD``, ``FMUL``,
       ``FFMA``, ``F2I``, ``F2IU``, ``I2F`` and ``I2FU`` in each of the five rounding modes (every
       negation pair of ``FADD`` and ``FFMA``), 8,000 for each of ``FMIN`` and ``FMAX`` and 4,000 for each
       ``FSETP`` condition, weighted to ties, overflow, subnormal results, cancellation and NaNs. Where
       the Instruction set departs from SoftFloat's defaults (canonical NaN, ``FMIN`` and ``FMAX``, ``F2I``
       saturation), the generator applies the Instruction set's rule. For each of ``HADD2``, ``HMUL2``,
       ``HFMA2``, ``HMIN2``, ``HMAX2``, ``F2H2``, ``H2F`` and ``FDOT2`` there are 2,000 random vectors
       in each of the five rounding-mode values, the FMA testbench's directed cases (the ``FDOT2`` worked
       results and special rows in every mode and negation pair, binary16 specials, conversion edges), and 100
       vectors per mode each of exact ``HFMA2`` cancellation, ``FDOT2`` products cancelling against a
       subnormal ``c`` and ``FDOT2`` at the binary32 overflow edge. 2,000 ``IDP4`` vectors for each
       ``func`` value, and 1,000 single-instruction interpreter runs of each of the nine packed FP16,
       dot-product and ``IDP4`` opcodes check illegal encodings, register-range traps, the registers read,
       the guard and the written register
   * - ``test-model``
     - 1
     - model self-test: directed kernels with expected results written from the instruction set
       (integer corners, FP rounding in all modes, NaN and zero signs, conversions, if/else
       reconvergence, partial exit, stack overflow and underflow, memory, misaligned, error lines,
       decode traps, launch masks)
   * - ``smoke``
     - 1
     - one warp, twelve instructions through every pipe
   * - ``random_1`` to ``random_3``
     - 1 to 3
     - random straight-line kernels on partition 0
   * - ``random_fp``
     - 4
     - FP-heavy kernels, so rounding ties occur
   * - ``random_mem``
     - 5
     - memory-heavy kernels, latency up to 400 cycles, 40% request and 60% completion backpressure, a
       6-block region and rejected launches of every kind
   * - ``random_diverge``
     - 6
     - kernels with if/else nests three deep
   * - ``traps``
     - 7
     - one trap of each kind in random kernels (misaligned load and store, memory error on a global load,
       store and shared load, fetch error, illegal opcode, rounding mode (on ``FFMA``, ``HADD2``,
       ``HFMA2``, ``F2H2`` or ``FDOT2``) and function (on ``LOP``, ``H2F`` or ``IDP4``), ``IMAD`` or
       ``IDP4`` with an immediate, register range on a read and a write, stack overflow and underflow,
       and a store to an error line followed at once by an illegal instruction) beside clean warps
   * - ``barrier``
     - 10
     - CTAs of four warps that store, wait at ``BAR`` and read a neighbour's store, in global and shared
       space, and a CTA in which one warp traps before the barrier
   * - ``apb``
     - 11
     - register reset values, unmapped, read-only and unprivileged accesses, strobes, every refusal rule,
       commands and state changes, then a few warps
   * - ``reset``
     - 8
     - reset asserted asynchronously with completions held back and requests outstanding. The I-cache
       and memory models keep answering through the reset. Every port must stay closed until the units
       leave reset, the APB and memory response ports must open in the first cycle after it and the
       I-cache response port in the second. Then a launch is held valid from the release and an enable
       is written in the first cycle after the units leave reset, and ``launch_ready_o`` must stay low
       for the 128-cycle sweep
   * - ``random_init_a``, ``random_init_b``
     - 7, 9
     - random straight-line test from a random two-state start of ``ksc_core``
   * - ``deep_random_1`` to ``deep_random_40``
     - 1 to 40
     - the deep random test below, 40,000 retires each (100,000 with ``make regress``). Events run in
       every seed that is not a multiple of 5, and a core reset in every odd seed
   * - ``throughput``
     - 1
     - 24 warps of 16 registers on partition 0 (budget 1,024, slots 0 to 23, the whole register file),
       non-divergent ALU and FMA mix with equal INT and FP shares and 480 body instructions per kernel.
       It counts retires per cycle from the cycle in which the last launch is accepted to the first
       completion, prints ``THROUGHPUT ipc=<x>``, and fails below 0.8. It also prints the rate from the
       cycle in which every warp has retired an instruction (``running_ipc``)

Deep random tests
-----------------

The deep random test (``+TEST=deep_random``) runs all four partitions at once under continuous launches
until the scoreboard has checked ``RETIRES`` retires (100,000 by default). Each seed draws the partition
set-up and writes it while every partition is DISABLED: regions of 12 to 20 blocks placed one after the
other, tag quotas in multiples of 4 that sum to 64, ``CU_MIN`` of 0 to 2, levels of 0 to 3 and budgets
of 192 to 320 that sum to 1,024 at most, and a ``SCRUB_INTERVAL`` of 0, 16, 64 or 256. Partitions 1 to 3
have ``irq_en`` set. Slack reclaim is turned on in one or two partitions drawn last, and in all four when
``SLACK`` is set.

Launches
~~~~~~~~

A process per partition keeps up to 12 of its launches queued or running, so launches go on as warps
complete. It queues one CTA at a time. A CTA has 1 to 8 warps that share one kernel, and never more than
the partition's region can hold at once, because a warp waiting at ``BAR`` for a warp that cannot become
resident would wait for ever. Its CTA index is one whose earlier warps in the partition have all completed.
Register counts are 12 to 16, and in about a third of the phases 35% of the CTAs get 17 to 64 registers.
One launch group in 33, and the first of each partition, is a single launch that breaks a launch rule
(register count 0 or above 64, empty mask, CTA of 0 warps). One launch in five has a random partial mask.

Kernels
~~~~~~~

The deep kernel generator (``ksc_deep_kernel_gen`` in ``dv/tb/ksc_kernel.svh``) keeps the prologue and the
register dump of the random kernels and adds a third pointer whose lane step gives 1, 2, 4, 8, 16 or 32
lines per access. The body holds these constructs:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Construct
     - Form
   * - if/else
     - ``SSY``, a compare into P3, ``@P3 BRA``, a then-block, ``SYNC``, an else-block, ``SYNC``. The condition
       comes from a hash of the lane number (so the masks are not contiguous ranges), from a data register,
       or is uniform. Both blocks may nest further
   * - deep nest
     - in half of the kernels, if/else levels down to the last of the 16 stack entries, with seven threads
       in eight going to the deeper side at each level
   * - loop
     - a counter of 1 to 8 per thread from the lane hash or a data register, ``SSY``, a body, a decrement and
       ``@P3 BRA`` back, ``SYNC``. Each divergent turn pushes an entry. Loops nest three deep at most
   * - exit
     - inside any nest or loop, ``EXIT`` guarded by a predicate that holds for about a quarter of the
       threads, or unguarded so that a whole divergent path exits
   * - barrier
     - ``BAR`` at the top level of the kernel
   * - guards
     - on 5% to 25% of the INT, FP and memory instructions, on every branch and guarded exit, and
       (ignored by the core) on a quarter of the ``SSY``, ``SYNC`` and ``BAR`` instructions
   * - accesses
     - loads and stores through the linear pointer (1 or 2 lines), the strided pointer (32 lines) and the
       spread pointer, global or shared

The generator gives each construct the stack entries that its worst path can push, so no kernel traps
with stack overflow.

Port phases
~~~~~~~~~~~

Every 1,500 to 5,000 cycles the test draws new port behaviour: a memory latency window (1, 1 to 8, 1 to
40, 1 to 400, 100 to 200, 300 to 400 or 380 to 400 cycles), a request stall share of 0% to 60% and now
and then a burst of 20 to 300 cycles with ``mem_req_ready_i`` low, response gaps of 0% to 60%, an I-cache
latency of up to 2, 12, 60 or 200 cycles with request stalls, bursts and response gaps, a completion stall
share of 0% to 70%, and in half of the phases ``done_ready_i`` held low for 101 to 300 cycles from the next
offered completion. The first phase and every sixth one after it is a flood: latency 380 to 400, no memory
stalls, kernels with 30% of their accesses through the strided or spread pointer, and four spells of 500
cycles in which the memory answers nothing, so that every partition fills its quota and the core holds all
64 tags.

Events
~~~~~~

Between 10% and 40% of the retire target the test starts each event below once and four more drawn at
random, on a random one of partitions 1 to 3. Partition 0 never takes an event. A drain runs on beside the
events after it, which then take a partition that is not draining, and a core reset waits until no drain is
under way.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Event
     - Stimulus and expected outcome
   * - kill
     - the launches that the core has not taken yet are withdrawn, then ``CMD.kill``. In half of the kills
       ``mem_req_ready_i`` is first held low for 40 to 200 cycles, and the kill comes 20 to 40 cycles into
       that hold, so memory instructions wait in the queues and collector units. The partition must reach
       DISABLED with ``TAGS`` at 0, and every launch it took must have completed. It is then enabled
       again
   * - drain
     - launches of CTAs with no warp taken are withdrawn, then ``CMD.drain``. The rest of a CTA already
       partly taken is still offered. The partition must reach DISABLED with ``TAGS`` at 0, and is then
       enabled again
   * - single-bit
     - 1 to 8 ``INJECT_RF`` writes of one bit into random words of the register file, with or without
       verify and never twice into one word. Nothing may show at the ports
   * - double-bit
     - a verified two-bit injection into a row of the partition's region. ``irq_o`` and the class on
       ``fault_status_o`` must show within 16 cycles of the access phase, the partition must reach
       HALTED with ``fault_class`` 1, and after ``FAULT`` is cleared DISABLED. It is then enabled again
   * - mask parity
     - ``INJECT_MASK`` on the slot of a warp of the partition that has retired less than a third of its
       kernel (the youngest resident warp after 10,000 cycles without one), with the same checks and
       ``fault_class`` 2
   * - halt beside kill
     - a double-bit or mask-parity halt of one partition and, 0 to 40 cycles later, a kill or drain of
       another, each with the checks above
   * - core reset
     - ``rst_ni`` asserted asynchronously while the port models go on answering. The scoreboard drops
       every warp, the expected memory is copied from the memory model, and the test writes the set-up
       again and goes on

After a halt the partition is enabled again, and once its region clear has ended (``launch_ready_o`` high)
the test clears ``FAULT`` once more, because the scrubber may find the injected error again while the
partition is DISABLED, which sets ``ecc_double`` and leaves it DISABLED. A fault in those few cycles is
therefore not seen.

The scoreboard is the review-case scoreboard with windows. A warp may complete KILLED or FAULTED, or retire
with cause killed or fault, only between the command or injection write and the end state of its own
partition, and FAULTED only in a halt. In every test with that scoreboard, cause fault is taken only from an
instruction that may have met an injected error: one that reads a register of a bank in which an ``INJECT_RF``
of its sub-core left a word with two flipped bits, or a ``BRA``, ``SYNC`` or ``EXIT`` of a slot that an
``INJECT_MASK`` named. Rows are not compared, because the block given to a warp is not seen at the ports. A
warp that retired cause fault may complete TRAP with that cause. A launch of a draining partition may complete
REJECTED if it retired nothing. Every other retire and completion is compared with the model, so partition 0,
and every partition outside its windows, is checked bit-exact. A fault, halt or ``irq_o`` outside an injection
of its own partition fails the test. The final memory compare leaves out the 64 KB slices of warps that ended
KILLED or FAULTED, because a cut store may have written some of its lines.

Launching stops once three things hold: the checked retires plus the retires expected of queued and
running warps reach the target, every event has ended, and every range of the table below that more
launches can still reach is met. A warp is expected to retire its kernel's length times the ratio of
retires to kernel length of the warps that completed so far, because loops make a warp retire more than
its length. The test prints which ranges keep it launching. From the last launch on, every port answers at
once (memory latency 1, no stalls, gaps or holds, I-cache latency up to 2), so that the warps left finish in
a few thousand cycles instead of the 20,000 to 140,000 cycles that the slow port phases gave them. Every
range but the retire count is met before that point, so the tail checks the results of the last warps but
no longer adds port pressure. If the count falls short when every launch has completed, the test adds one
CTA at a time until it is reached.

Totals and ranges
~~~~~~~~~~~~~~~~~

At the end the test prints a line ``RANDOM deep_random retires=... depth=... tags=...`` with its totals,
all counted by the testbench from the retire trace, the completions and the port handshakes, and fails if
a range it was built to reach was missed:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Total
     - Required
   * - retires checked
     - at least ``RETIRES``
   * - most resident warps (started, not completed)
     - at least 24 (``RESIDENT_MIN``)
   * - deepest stack in the model after a retire
     - 16
   * - divergent branches
     - at least one
   * - most memory tags held at the port
     - 64, and each partition's quota reached
   * - lines per memory instruction
     - 1 and 32 both seen
   * - responses returned out of order
     - at least one
   * - backpressure
     - I-cache request stalls and response gaps, memory request stalls and response gaps, and a completion
       held for more than 100 cycles
   * - control
     - a ``BAR`` retired and an ``EXIT`` with a partial execution mask
   * - guarded instructions
     - on each of the four retire lanes
   * - rejected launches
     - at least one per partition by a launch rule
   * - events
     - with events on, at least one kill, drain, single-bit, double-bit and mask-parity injection and one
       halt beside a kill or drain, and with ``CORE_RESET=1`` one core reset
   * - memory instructions at a kill or halt
     - with events on, at least one kill or halt after which a memory instruction of the partition
       retired with cause killed
   * - reclaimed issues
     - at least one retire with ``reclaimed`` set
   * - loads into a busy bank
     - at least one load whose destination bank (register plus slot, modulo 4) took an INT or FMA write of
       another partition in the same or the previous cycle of the trace

The test also prints the most tags held per partition against the quotas, the stall counts of every port
(including cycles with ``mem_rsp_ready_o`` low under an offered response), the guarded retires per lane and
the worst fault latency, and a line with the kills and halts that met memory instructions, the memory
instructions retired KILLED per partition, the loads into a busy bank and the longest lag from issue
window to retire window.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Plusarg
     - Default
     - Effect
   * - ``RETIRES``
     - 100000
     - retires to check
   * - ``EVENTS``
     - 1
     - kills, drains and injections
   * - ``CORE_RESET``
     - 0
     - one core reset in mid-traffic
   * - ``EXTRA_EVENTS``
     - 4
     - events drawn at random beyond one of each kind
   * - ``BODY_MIN``, ``BODY_MAX``
     - 120, 320
     - body positions per kernel, before loops repeat them
   * - ``RESIDENT_MIN``
     - 24
     - resident warps that must be reached
   * - ``LIST_KERNELS``
     - off
     - print the listing of every kernel as it is generated
   * - ``LEVEL``
     - drawn
     - priority level (0 to 3) of every partition, in place of the drawn levels
   * - ``SLACK``
     - 0
     - slack reclaim on in every partition, not only in the drawn ones

Seeds and regression
~~~~~~~~~~~~~~~~~~~~

``make test-top`` runs seeds 1 to 40 as ``deep_random_<seed>`` with 40,000 retires each
(``RANDOM_CI_RETIRES``), below the 100,000 of the deep random target (README, Measured results), so that
CI keeps within its time (see the figures below). ``make regress`` checks the full 100,000 retires a seed
(``RANDOM_RETIRES``). You run more seeds outside CI with ``make regress SEEDS=<n>`` (seeds 1 to n),
``make regress SEED_FIRST=41 SEEDS=<n>`` (n seeds from 41) or ``make regress SEED_LIST="7 21 300"``, on
every core of the machine by default (``REGRESS_JOBS``). ``REGRESS_ARGS`` adds plusargs to every seed
ahead of its own, so that ``REGRESS_ARGS="+LEVEL=0"`` runs the seeds with equal levels and
``REGRESS_ARGS="+CORE_RESET=1"`` gives even seeds a core reset too. Logs go to
``build/regress/deep_random_<seed>.log`` (``REGRESS_BUILD``) and the ``RANDOM`` lines of all seeds to
``totals.txt`` in the same folder. Each seed reports its wall and processor time, and the run ends with
the processor time of all seeds.

Every seed must reach each range that it was built to reach, with two exceptions. A seed of fewer than
100,000 retires can stop one nest short of a full stack (seeds 7 and 24 reached 15 entries at 40,000
retires), and its few kills and halts can all find the partition without a memory instruction in flight
(seeds 17 and 32 at 40,000 retires), so neither is required of it on its own. ``make test-top`` then
prints a ``RANDOM_SEEDS`` line and fails unless every CI seed printed its totals, at least one of them
reached a stack of 16 entries and at least one kill or halt met memory instructions in flight. At 100,000
retires every seed must reach both.

``make coverage`` runs the test in Verilator only on seeds 1 and 2 with 40,000 retires
(``deep_random_cov1`` and ``deep_random_cov2``), to keep the coverage run short. The 40 CI seeds run in the
simulator only.

Half of the kills close the memory request port for 40 to 200 cycles first, so that memory instructions
queue up, and every kill does so until one kill of the seed has met memory instructions. Without that rule
seed 17 missed the range at 100,000 retires, with one kill and one halt that found none.

With ``make regress SEEDS=40`` on the RTL of this release, seeds 1 to 40 passed with 100,000 retires. They
checked 4,164,532 retires. Every seed reached a stack of 16 entries and 64 tags held, and each of the 32
seeds with events met memory instructions at a kill or halt. The 40 seeds took 3,112 s of processor time,
78 s a seed on a loaded machine.

On earlier RTL, seeds 41 to 156 were run at 100,000 retires with ``make regress SEED_FIRST=41 SEEDS=116``
in batches. Of these, 115 passed, with 11,941,702 retires in 29,873,089 cycles, at least 100,065 in each
seed and a stack of 16 in every seed. Seed 56 failed on a latent error that the scrubber reached during the
region clear after an enable. Such errors are now reported in ``UNOWNED`` and never halt the partition,
and seed 56 passes on the RTL of this release (``make regress SEED_LIST=56``). Further seeds ran with ``REGRESS_ARGS``: ``+LEVEL=0``
on seeds 1001 to 1010, ``+SLACK=1`` on 2001 to 2006 (3,201 to 10,328 reclaimed retires a seed),
``+EXTRA_EVENTS=12 +CORE_RESET=1`` on 3001 to 3006 and ``+BODY_MIN=40 +BODY_MAX=120`` on 4001 to 4006,
and all of them passed. With ``+LEVEL=3 +SLACK=1`` on 5001 to 5004, seed 5001 held at most 63 memory tags
at once and so missed the range of 64, although each partition reached its own quota.
In a run of ``.ci/run`` restricted to two cores of the development machine, the 40 CI seeds at 75,000
retires took 14 minutes of the 22 that ``make lint``, ``make elab``, ``make test`` and ``make mutants`` took
together, which left too little of CI's 30 minutes for coverage and the proofs. CI therefore checks 40,000
retires a seed, which simulates a little over half the cycles.

Running the tests
-----------------

You run every test with ``make test-top`` and one test with ``make test-top-<name>`` (for example
``make test-top-traps``). ``make test-top`` also runs ``test-fp-model`` and ``test-model``. The tests read
the core's file list ``rtl/ksc_core.f`` and fall back to every source under ``rtl/`` while that list is
missing. Logs go to ``build/tb/<name>.log``. A test passes only if the simulator exits 0 and the log holds
its ``TEST <name> PASSED`` line. ``make test-top`` runs one test per core of the machine at a time
(``JOBS``) and prints a pass or fail line per test and the ``THROUGHPUT`` line. The 40 deep random seeds
take most of its time (see Deep random tests), so they are started first. The processor time of each test
is written to ``build/tb/<name>.time`` and the summary gives the total.

The testbench is compiled once per build folder (``tb-image``, and ``tb-image-s1`` for one sub-core), and
every test then runs from that build, which the simulator keeps because the testbench imports no C code.
A test starts in 0.4 to 2.3 s instead of about 6 s. Each test holds one free processor of the machine for
its run and is pinned to it, because the simulator runs helper threads beside the test even with one
thread, and two seeds that shared two processors took 130 s where two pinned seeds took 99 s. ``make ci``
runs its six stages side by side on one count of ``JOBS`` and prints a pass or fail line with the wall
time of each stage.

For line, branch and cover-point coverage you run ``make coverage``. It builds the same testbench once in
Verilator, runs every top-level test and three unit testbenches from that build, merges the data and checks
the figures and the cover points, as the Coverage document describes.

To repeat a failure, take the command from the make fragment and add ``+VERBOSE`` for a line per
warp launch and completion. A failing compare prints the warp's launch and the listing of its kernel.

The unit testbenches are described in the unit chapters. The collector testbench (``make test-cu``) also
starts partition flushes a few cycles after a control instruction issues, in a directed sweep and at random,
and requires an instruction that leaves the control register in the first cycle of its partition's flush to
carry ``TRAP_KILLED`` and an empty execution mask. The partition's bit of ``part_busy_o`` must be set
while an instruction leaves on ``ctrl_in_o`` or ``mem_in_o``. With each of the nine deliberate test bugs
of ``formal/collector/bugs.py`` applied to a copy of the tree, ``make test-cu`` fails on a check of the
testbench, FC5 (a control register that ignores that flush) and FC2 (a control register that leaves
``part_busy_o`` low) included.

The scheduler testbench judges the demand rules on firm demand. A partition has firm demand in a cycle when
it is RUNNING or DRAINING, at least 3 issues below its budget, away from the last and first 8 cycles of a
window, and has at least three warps that are ready, hazard free, without a pending control instruction
and with a head that is not a memory instruction. One of them is then neither the grant nor the issue in
flight. A partition is firmly resident under the same conditions with one ready warp of any kind. A
reclaimed issue fails when another partition had firm demand in each of the six cycles before it, when
its collector unit was not beyond the unmet minimums of the partitions resident in all six cycles, or when
it goes to an INT or FMA pipe that already holds more than ``FlightCap`` (8) instructions. An in-budget
issue below its own minimum may take any free unit, and otherwise only one beyond the unmet minimums of
the partitions with firm demand in all six cycles.

The cases below cover slack reclaim, the collector minimums and the cause of a flushed instruction that
raised fault.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - What it shows
   * - ``make test-sched``
     - minimums of idle partitions
     - with ``CU_MIN`` 3, 3, 2 and 0 and only partition 3 ready, partition 3 issues 96 times in 400
       cycles. Partitions 0 to 2 then get ready warps and reach their minimums within 2 x 30 + 20 cycles
       (units held 30 cycles).
   * - ``make test-sched``
     - reclaim beside a refused partition
     - partition 1 (minimum 4) has no warp and partition 0 (minimum 2, budget 1,024) always has ready
       warps, so partition 2 reclaims nothing once past its budget of 8
   * - ``make test-sched``
     - reclaim and pipe occupancy
     - with INT retires 20 cycles after the unit is freed, no reclaimed issue goes to an INT pipe above
       ``FlightCap`` and two dependent INT chains issue as often as alone (110). Ready in-budget INT warps
       whose pipe is full keep FMA reclaim out entirely.
   * - ``make test-sched``
     - reclaim of idle slots
     - a partition with budget 0 reclaims every one of the 732 slots per window that two dependent chains
       leave idle, and the chains issue 292 as alone. With units held 20 cycles and a minimum of 8 they
       still issue 292. With a minimum of 2 they need more units than that, issue 276 and the reclaim takes
       73 slots. That loss is reported and not failed.
   * - ``make test-cu``
     - flush of faulted instructions
     - instructions that met a double-bit read, a row outside the region or bad predicate parity wait in
       the staging queues, behind an older load and behind an older FFMA of their warp. After the flush
       each leaves with ``TRAP_FAULT`` and the other four with ``TRAP_KILLED``.
   * - ``make test-cu``
     - every flushed instruction
     - a granted read of a poisoned row, or a region or parity fault met more than 2 cycles before the
       collector's flush, must leave with ``TRAP_FAULT``. A flushed instruction that met no fault (a
       poisoned row never read) must leave killed.
   * - ``make test-wb``
     - faulted result in the pool
     - a partition is flushed 0 to 5 cycles after a faulted and a plain result of it leave each pipe.
       Faulted results retire with ``TRAP_FAULT`` and at least one does so under the flush, the others
       with ``TRAP_KILLED``.
   * - ``make test-mem``
     - faulted instructions in the queue
     - a faulted load and store wait behind a slow scattered load with a quota of 2 tags when their
       partition is killed. Both retire with ``TRAP_FAULT`` and the scattered load with
       ``TRAP_KILLED``. In every kill, a faulted instruction handed over after the flush reached the
       pipe must retire killed.

Readings of the specification
-----------------------------

Where the documents leave a choice, the testbench takes the reading below.

* A register-range trap is raised by the register numbers that the instruction reads or writes, whatever
  its execution mask. Illegal encodings take precedence over register range.
* A PC that is not a multiple of 8 is treated as an illegal instruction. No test branches to one.
* For a TRAP completion the PC is checked. For OK and REJECTED it is not, and the cause must be 0 for OK.
* Decode traps (illegal, register range, fetch error) retire on lane 3. Every other trap retires on the
  lane of its pipe.
* When a memory instruction touches several lines and one of them answers with an error, the other lines
  have taken effect (see the instruction set, Traps). Tests put error lines where only single-line accesses
  reach them, so that the final memory state does not depend on response order.
* An APB access started before the units leave reset (the third rising edge after ``rst_ni`` rises)
  waits with ``pready_o`` low and completes after reset ends. The reset test starts its first access in
  the first cycle after the units leave reset.
* Younger instructions retired after a trap are checked as if the trapping instruction had done nothing.
* When a younger instruction that issued before an older trap was known traps as well (a store to an error
  line followed by an illegal instruction), the completion must report the older one, which is first in
  program order.
* A warp counts as resident for the throughput target once its launch has been accepted, so the steady
  state starts with the last launch. With 240-instruction kernels that window is short and the figure
  moves with the launch ramp, which is why the kernels are 480 instructions long.

Cover points
------------

The coverage run must show each of these reached in the top-level tests:

* every opcode retired with its execution mask full, partial and empty, and every ``func`` and rounding
  mode of the opcodes that take one;
* FP32 results that are NaN, infinite, subnormal, zero of each sign, and rounded on an exact tie;
* ``F2I`` saturation in both directions, signed and unsigned;
* every packed FP16 and dot-product opcode with its execution mask full, partial and empty, ``HADD2``,
  ``HMUL2``, ``HFMA2``, ``F2H2`` and ``FDOT2`` in each rounding mode, ``H2F`` with each element and
  ``IDP4`` with each signedness pair (``core.<OP>_*``);
* at the FMA pipe's input (``dv/coverage/ksc_cover_packed.sv``): a subnormal binary16 operand on each
  binary16 opcode, an ``F2H2`` operand below the binary16 normal range and one above its largest finite
  value, a subnormal ``c`` of ``FDOT2``, ``FDOT2`` products that cancel exactly, and the zero product sum
  that passes ``c`` through, also with a subnormal ``c``;
* at the FMA pipe's output, matched to the input by slot, sequence number and half: subnormal result
  elements of ``HADD2``, ``HMUL2``, ``HFMA2`` and ``F2H2``, an infinite element from finite operands
  (overflow) on each of them, the largest finite element from an exact value of 2\ :sup:`16` or more in
  RTZ, RDN or RUP on ``HMUL2`` and ``F2H2``, a zero element from nonzero operands on ``HADD2`` and
  ``HFMA2``, and a subnormal and an overflowed ``FDOT2`` result;
* at the INT pipe's input (``dv/coverage/ksc_cover_idp4.sv``): ``IDP4`` with bytes of both operands that
  have their top bit set, under each signedness pair, and an ``IDP4`` sum outside the signed 32-bit range
  (these 90 points of the packed FP16 and dot-product opcodes were each hit by the coverage runs of
  ``isa_edges``, ``throughput_packed``, ``traps``, ``random_1`` and ``isa_rm_unused`` alone, made with
  ``make coverage-run-<test>`` and ``dv/coverage/report.py`` on those five runs);
* every trap cause from 1 to 7 on the lane the interface names, and at least one younger instruction
  retired after a memory trap;
* a divergent ``BRA``, a uniform taken and a uniform not-taken ``BRA``, and a ``SYNC`` that pops a
  divergence and a reconvergence entry;
* a warp passing ``BAR`` with warps of its CTA still running, and a CTA whose other warp trapped;
* memory requests with 1, several and 32 lines per instruction, with all 64 tags of the core outstanding,
  with ``mem_req_ready_i`` low while a request is presented, and responses returned out of order;
* an I-cache response returned out of order and an I-cache error;
* a completion held by ``done_ready_i`` low for more than 100 cycles;
* each launch rejection rule;
* reset asserted with a completion offered, and with requests outstanding in both models;
* every APB refusal rule and every ``pslverr_o`` case;
* from the deep random test (``dv/coverage/ksc_cover_random.sv``): 64 tags held and each partition's quota
  reached (counted at the port), memory latencies of 1 cycle (the response presented in the cycle after
  the request was taken) and of 400 cycles or more, backpressure on every
  port, every launch-ready bit high at once, the stack 16 deep, 24 or more resident warps, accesses of 1
  and 32 lines, and a kill, a drain, each injection kind and a core reset in mid-traffic;
* from the deep random test's own ranges: a kill or halt after which a memory instruction of the partition
  retired killed, a reclaimed issue, and a load into a bank that another partition wrote in the same or
  the previous cycle;
* from the memory path tests below: the request port opened once every 2 to 9 cycles under back-to-back
  loads, at least four memory instructions retired killed in each kill and halt with the request port
  held, and ``mem_rsp_ready_o`` high in every cycle after reset (an assertion in
  ``dv/tb/ksc_core_if.sv``, active in every top-level test).

Known limitations
-----------------

* Only the deep random test drives kills, drains, halting faults, injections and core resets at random,
  and only on partitions 1 to 3. Watchdogs are driven only by the scheduler tests below, and slack
  reclaim by those tests and the deep random test.
* The testbench cannot see a partition's memory credit, its queue or the load-write places of a bank.
  The memory path tests reach their cases through the request port and the partition states, and they
  rely on the results against the model, the completions, the window count and the core's own
  assertions to show a fault. That a case was reached is inferred from the port activity they print.
* Warps in random tests share no memory, so ordering between warps is checked only by the barrier test.
  Its neighbour values are checked directly, because the model, stepped in retire order, would follow a
  core that did not wait at the barrier.
* The random kernels of ``+TEST=random`` never exit on divergent paths and never nest deeper than the
  ``DIVERGE`` knob allows. The deep random test does both, and the corner tests below reach 16-deep
  nesting with single-thread masks and exits on 32 paths.
* The deep random test places ``BAR`` only at the top level of a kernel, never on a divergent path, and
  its kernels never overflow the stack. Memory error lines and fetch errors are left to the traps test.
* The deep random test does not check ``ECC_CORRECTED`` after its single-bit injections, because an
  injected word may be written over before it is read.
* Predicates are not dumped at the end of a kernel. They are checked through compare signatures and guards.

Review-case tests
-----------------

These tests work through the failing cases of the design review and the isolation target at the top
level. They reuse the testbench above with a scoreboard that also takes warps that may be killed or
halted: such a warp may retire instructions with cause killed or fault (signature 0, each ``seq`` once),
and must complete exactly once with KILLED, FAULTED, or OK or TRAP as the model predicts. Kernels that can
be killed never store, so the final memory compare stays exact. Every other warp is checked against the
model as usual. All of them run from seed 21 and are part of ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``isolation``
     - partition 0 at level 3 with eight warps of 760-instruction ALU and FMA kernels, budget 256 for
       every partition, ``CU_MIN`` 3, 1, 1, 1, slack reclaim off, memory latency 400 cycles. Four windows
       run partition 0 alone, then partition 1 runs divergent kernels that load 32 lines per
       instruction, partition 2 divergent kernels with three-operand same-bank reads, and partition 3
       straight-line same-bank kernels. Eight loaded windows of partition 0 are compared with the mean of
       the solo windows, counted by the window checker. ``ISSUED`` of partition 0 is read over APB once
       in every window and held to the checker's count
   * - ``isolation_equal``, ``_fma``, ``_samebank``
     - all levels 0 (figure reported, not checked), an FMA-only partition 0 against FMA-heavy
       interference, and a partition 0 whose three-operand instructions (``FFMA``, ``IMAD``, ``IDP4``,
       ``HFMA2`` and ``FDOT2``) read three registers of one bank
   * - ``isolation_onebank``
     - partition p owns the slots with slot mod 4 equal to p - 1 (partition 0 the rest), so partitions
       1 to 3 aim every result and load at bank 0
   * - ``isolation_case1``
     - levels 3, 2, 2, 0. Partitions 1 and 2 load 32 lines per instruction from shared memory into bank-0
       registers with a 30-cycle memory, and partition 3 writes integer results into bank 0
   * - ``isolation_saturate``, ``_saturate_equal``
     - partitions 1 to 3 run ALU kernels that can use their whole budgets, with partition 0 at level 3
       and with all levels equal (figure reported)
   * - ``stale_reset``
     - the core alone is reset 50 cycles after a load is accepted while the memory keeps the request
       and answers 400 cycles after acceptance, then a new warp loads other data on tag 0. The same with
       a fetch held by the I-cache
   * - ``latent_error``
     - a verified double-bit injection into row 63 of partition 1, which its two warps do not use. The
       partition must halt with FAULTED warps and ``irq_o[1]``, and after the fault is cleared and the
       partition enabled, it must run a kernel through more than one scrub pass (``SCRUB_INTERVAL`` 16)
       without halting again
   * - ``latent_enable``
     - a latent double-bit error in a row of the DISABLED partition 1 and verified injections into its
       region during the clear, see Injection and enable tests below
   * - ``done_stall``
     - ``done_ready_i`` low for 4,000 cycles while eight warps of partition 0 finish and 24 launches of
       64 registers are offered to a one-block partition 3. At most two launches may be taken while
       held, and every launch completes exactly once after release
   * - ``drain_cta``
     - drain of partition 2 with two warps of a four-warp CTA waiting at ``BAR``. The other two warps of
       the CTA are launched during the drain and complete, launches of other CTAs complete REJECTED, and
       the partition ends DISABLED
   * - ``inject``
     - cycles from the access phase of a verified ``INJECT_RF`` write to ``irq_o`` and
       ``fault_status_o``, then 80 single-bit injections (one bit position, so never a double error)
       into rows 0 and 1 while the only warp of a one-block partition 0 writes them
   * - ``war_readless``
     - ``FFMA R1 <- R6, R10, R2`` followed by ``MOV R2 <- 0`` 40 times per warp, with every bank
       flooded by same-bank kernels of partition 1 at level 3 and of partition 0
   * - ``kill_collector``
     - eight kills of partition 1 running same-bank and load kernels while partitions 0 and 2 issue.
       Every second round first leaves double-bit errors in rows of partition 1
   * - ``kill_memory``
     - kill, then a verified double-bit injection, of partition 1 while ``mem_req_ready_i`` is held low
       for 200 cycles with a request of partition 1 presented. The request must stay presented and
       unchanged, and the state must stay KILLING or HALTING until it is taken
   * - ``kill_fetch``
     - first eight short warps of partition 3, which owns only slot 31, exit and relaunch there one after
       another with I-cache latency 1 to 200. Then a kill of partition 1 with I-cache latency 300 to 400
       and its first fetches outstanding. It must still be KILLING 100 cycles later and end DISABLED, and
       new warps in the same slots must run their own code
   * - ``dead_row``
     - a verified double-bit injection and a scrub-found one (``SCRUB_INTERVAL`` 16) in rows of a just
       killed partition 1, each of which must set ``UNOWNED[1]`` and no flag of the DISABLED partition
       (the verified one within 16 cycles), then ``INJECT_MASK`` on the active mask of a warp of
       partition 2 (latency measured) and on the bottom stack entry of a warp that pops it later
   * - ``barrier_trap``
     - a CTA of four warps in which warp 2 traps on a misaligned store before ``BAR``. The other three
       must pass the barrier and complete OK

Every partition that reaches DISABLED or HALTED in these tests must show ``TAGS`` equal to 0. A fault
latency is the number of clock edges from the one that samples the APB access phase to the first one
at which both ``irq_o`` and the fault class on ``fault_status_o`` show the fault, and the limit is 16.

These tests read the specification as follows where it leaves a choice:

* An ECC error in a read that a kill discards may or may not be reported, so a killed partition may end
  in DISABLED or HALTED. Other partitions must not see it.
* ``INJECT_MASK.entry`` counts from the bottom of the warp's stack.
* A warp resident at a kill may still complete OK if its last instruction retired before the kill took
  effect.
* The isolation target is met when every loaded window has at least 250 issues and the smallest is at
  least 98% of the mean solo window. With all levels equal the figure is printed and not checked.

In ``isolation`` and every variant in which partition 0 has the highest level, its ``WD_STARVE`` is
64 with its interrupt enabled (``+ISOLATION_STARVE=<n>`` sets another limit, 0 none). ``irq_o[0]`` must
stay low and ``FAULT`` of partition 0 must read 0 at the end. The variants with equal levels arm no
limit, because there the specification lets partition 0 be passed over.

Measured with ``make test-top-isolation*``, partition 0 issued 256 in every loaded window in every
variant, ``isolation_saturate_equal`` included, by the window checker's exact count. In the required
scenario (``make test-top-isolation``) partitions 1, 2 and 3 retired about 10, 130 and 110 instructions
per window. Partition 1 is held by its memory, because each of its loads needs 32 lines and it has 16 tags
on a 400-cycle memory.

Injection and enable tests
--------------------------

These tests check the injection latency under bank load, the scrub and verify reports around an enable
and the starvation watchdog at a limit of 64. ``inject_load`` and ``latent_enable`` are in
``dv/tests/ksc_review_tests.svh``, ``watchdog_starve_64`` in ``dv/tests/ksc_corner_tests.svh``. Every
retire, completion and the final memory are checked against the model, and all three are part of
``make test-top``. ``inject_load`` and ``watchdog_starve_64`` run from seed 61, ``latent_enable`` from
seed 21.

The tests see the register banks through a probe (``dv/tests/ksc_rf_load_probe.sv``) that is bound into
``ksc_regfile`` and reads only its ports. It samples ``rd_req_i``, ``wr_i`` and ``rd_blocked_o`` at the
falling edge and keeps, for each bank, the run of cycles in which the read port was taken (by a
collector read, or blocked by the flag of the cycle before), the cycles of the scrub reads (a read port
blocked for one cycle alone) and the last write of every lane to each row.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``inject_load``
     - partition p owns the slots with slot mod 4 equal to p, so a register of a warp names the same bank
       in every slot of its partition. Partitions 0 to 2 (budget 320, slack reclaim on) each keep eight
       warps of ``IMAD``, ``FFMA``, ``IDP4``, ``FDOT2`` and ``HFMA2`` instructions that read three
       registers of one bank, half of them INT-pipe and half FMA-pipe, with an ``SSY`` and
       ``SYNC`` pair after every 12 of them, and all three aim at the bank that the next injections
       target. Partition 3 (budget 64, ``CU_MIN`` 1, ``irq_en``) takes the injections, and each one
       halts it, after which it is cleared, enabled and given a new warp. The test writes 64 verified
       double-bit ``INJECT_RF`` errors into rows of partition 3, 16 per bank at the 16 window positions
       modulo 16, then the same 64 each behind two verified single-bit injections written back to back
       just before it, then 16 active-mask and 16 stack-entry ``INJECT_MASK`` writes (entry 0 of a warp
       that loops inside one ``SSY``). A double-bit write is made only when the probe shows the bank's
       read port taken in each of the 16 cycles before it. The cycles from the access phase to the class
       on ``fault_status_o`` and to ``irq_o`` are measured apart, and each must be at most 16. Every kind
       must cover all 16 phases, and partitions 0 to 2 must run bit-exact and show no fault
   * - ``latent_enable``
     - an unverified double-bit error in row 63 of the DISABLED partition 1 (``SCRUB_INTERVAL`` 16) must
       set ``UNOWNED[1]`` and no flag. Then the error is planted again and the partition enabled 38
       times, so that the scrubber's next read of the row falls L cycles after the access phase e of
       ``CMD.enable``, for L from -8 to 12 and from 8 cycles before to 8 cycles after the clear's write of
       the row. The planting write avoids the bank's scrub slot, so the read is due at a known cycle, and
       the probe must show it there. Each time the partition must reach RUNNING with
       ``launch_ready_o[1]``, never show a fault class or ``irq_o[1]``, end with ``FAULT`` 0, and
       ``UNOWNED[1]`` must be set exactly when the read came no later than the clear's write of the row.
       Then, with the scrubber off, a verified double-bit injection into the region is written at every
       cycle from e + 4 to 10 cycles before the clear's last write. Each must set ``UNOWNED[1]`` within 16
       cycles and no flag, and one written 8 cycles after the clear must halt the partition
   * - ``watchdog_starve_64``
     - levels 3, 0, 2 and 1, budgets 320, 64, 320 and 320, ``CU_MIN`` 0 for partition 1, ``WD_STARVE`` 64
       on partitions 0 and 1 with their interrupts enabled, and an I-cache of 1 to 2 cycles without
       stalls. Partitions 0, 2 and 3 keep eight ALU warps each, and partition 1 runs four.
       ``FAULT.starve`` and ``irq_o[1]`` must rise with partition 1 RUNNING and in budget, no earlier than
       window position 64, and no other partition may show a flag. Then the limit is written 0, the flag
       is cleared, the other partitions stop launching, and every warp of partition 1 must complete OK

Partition 1 has no collector minimum in ``watchdog_starve_64``. With a reserved minimum it is the only
partition that may take the last free unit, so it is granted whenever the units run short, and its count
never reaches the limit (``watchdog_starve`` does not trip at 8 or 16 for that reason). Without one it is
eligible only when a partition at a higher level could take the same unit.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-inject_load``
     - worst to the status and ``irq_o``: double-bit 10 cycles (all 64, at every phase, with the bank's
       read port busy before each), double-bit behind two queued injections 14 cycles, active mask 4,
       stack entry 5, limit 16, met
   * - ``make test-top-latent_enable``
     - 38 enables, 30 reads before the clear's write of the row reported unowned, 8 after it found
       nothing, no fault and ``launch_ready_o[1]`` at every step. The clear wrote the region from e + 4 to
       e + 66. 53 verified injections during the clear each set ``UNOWNED[1]`` (seen at most 10 cycles
       after the access phase, by APB reads every two cycles), and the one at e + 74 halted the partition
   * - ``make test-top-watchdog_starve_64``
     - ``irq_o[1]`` rose in cycle 1,151, at window position 113, met
   * - ``make test-top-isolation``, ``_fma``, ``_samebank``, ``_onebank``, ``_case1``, ``_saturate``
     - ``FAULT`` of partition 0 read 0 with ``WD_STARVE`` 64, and ``irq_o[0]`` stayed low, in all six

The tests read the specification as follows:

* At most one instruction issues per cycle and it reads at most three registers, so no traffic keeps all
  four read ports busy in one cycle. ``inject_load`` keeps the injected bank's port busy in every cycle
  before each double-bit write, and moves the flood from bank to bank.
* The phase of an injection is the window position of its access phase modulo 16. ``WINDOW`` and the
  reserved-slot counter both start when the units leave reset, so the 16 positions cover every slot
  phase whatever the offset between them.
* A latent error is not lost when it is reported in ``UNOWNED[1]``, or when the clear writes its row
  before any read finds it.
* A verify event arrives 9 cycles after the access phase with the engine idle. ``latent_enable`` expects
  ``UNOWNED[1]`` only for writes at least 10 cycles before the clear's last write, and a halt for one 8
  cycles after it.

Target tests
------------

These tests in ``dv/tests/ksc_target_tests.svh`` measure the scrubbing target and the throughput of the
packed FP16 and dot-product mix. They are part of ``make test-top``. The scrub tests print a ``SCRUB``
line each and ``throughput_packed`` prints a ``THROUGHPUT_PACKED`` line.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``scrub_loss``
     - the throughput scenario (24 warps of 16 registers on partition 0, budget 1,024) with 960-instruction
       kernels, run first with ``SCRUB_INTERVAL`` 0 and then, after a reset of the core, with the same
       kernels and the reset interval of 256. Retires are counted over whole windows, from the first
       window boundary after the last launch to the last boundary before the first completion, so the
       window-0 budget of 256 does not count. The loss is (ipc_off - ipc_on) / ipc_off and must not
       exceed 2%
   * - ``scrub_visit``
     - the four partitions get the regions [16p, 16p + 16) and are enabled without warps. After their
       region clears, 71 single-bit errors are injected without verify, one APB write after the other,
       into rows 8k + b of every bank b and into rows 0 and 127 of every bank. 65,536 cycles after the
       first write, ``ECC_CORRECTED`` of each partition must equal the number of errors in its rows, and
       no ``FAULT`` or ``UNOWNED`` flag may be set
   * - ``scrub_visit_spaced``
     - as ``scrub_visit`` with 16 idle cycles after each injection write
   * - ``throughput_packed``
     - the ``throughput`` scenario (24 warps of 16 registers in each sub-core, 480 body instructions,
       non-divergent, equal INT and FP shares, no memory) in which every second FMA-pipe pick is packed
       FP16 or ``FDOT2`` and every second INT-pipe pick is ``IDP4``. The test counts both pipes' body
       instructions over all kernels and fails unless each share is between 0.49 and 0.51. Retires are
       counted as in ``throughput``, and the rate of each sub-core must reach 0.8 per cycle

The scrub tests read the specification as follows:

* A row belongs to the partition whose region holds its block (row / 2), whatever the partition's state.
  The partitions are enabled only so that their region clears end before the injections.
  Counting in a DISABLED partition is not tested.
* ``ECC_CORRECTED`` counts one per corrected word, and a corrected error is written back, so it is
  counted once. The test puts one error in each row it uses.
* The 65,536 cycles run from the first injection write, and the last read ends at that limit, so rows
  injected later get slightly less time.
* The window boundary is found by reading ``WINDOW``, to within one cycle.

The two runs of ``scrub_loss`` share kernels and seed, but the port models draw different random
numbers in the second run. With the scrubber off in both runs (``+SCRUB_SECOND=0``) the two rates
differ by 0.2%, which bounds the noise of the figure. With a scrub read every cycle
(``+SCRUB_SECOND=1``) the loss is 1.0%.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-scrub_loss``
     - loss -0.13%, within noise (ipc 0.8796 off, 0.8808 on), met
   * - ``make test-top-scrub_visit``
     - all 71 errors found and corrected once within 32,970 cycles, met
   * - ``make test-top-scrub_visit_spaced``
     - every partition's ``ECC_CORRECTED`` equal to the errors in its rows, passed
   * - ``make test-top-throughput_packed``
     - 0.859 warp instructions per cycle in the slower sub-core (0.885 and 0.859), met. The bodies held
       11,580 FMA-pipe instructions of which 5,790 packed and 11,460 INT-pipe instructions of which 5,730
       ``IDP4`` (0.500 each). Counted with the prologue, ``IDP4`` is 0.480 of the INT-pipe instructions

Corner tests
------------

These directed tests reach the corner cases that the requirements name (Corner cases). Every retire,
every completion and the final memory are checked against the model. All of them run from seed 41 and are
part of ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``nest16``
     - if/else trees split by lane bits, then single-thread levels, down to one thread running at depth
       16 with both sides of every branch taken. One more push at depth 16 (by ``SSY`` and by a divergent
       ``BRA``) traps with stack overflow at the PC the model predicts
   * - ``exit32``
     - 32 threads exiting on 32 different paths: a tree of 32 ``EXIT`` instructions, a chain that peels
       one lane per level, and loops in which lane l exits at step l or 31-l, with full and partial masks
   * - ``budget_rollover``
     - a burst of issues started at a chosen ``WINDOW`` position, moved cycle by cycle until the last
       in-budget issue lands on cycle 1,023 of a window. ``ISSUED`` never exceeds the budget, and the
       next window issues the rest
   * - ``kill_holding``
     - three kills of a partition holding memory tags (up to its quota of 16) and likely collector units,
       against a 400-cycle memory, while partition 0 runs bit-exact. Each kill ends in DISABLED with
       ``TAGS`` at 0, and every warp completes KILLED once
   * - ``cover_corners``
     - an unguarded ``BRA`` with 32 active lanes, ``BAR`` with partial masks, an ``EXIT`` whose guard is
       false for every thread, and all 64 memory tags outstanding at once from four partitions

Window checker
--------------

The window checker in ``dv/tb/ksc_window_checker.svh`` counts every partition's issues in every 1,024-cycle
window of every test that runs the final checks, and checks the scheduler's budget rules against that
count. It samples the retire lanes, the launch and completion handshakes, the APB port and ``rst_ni`` in
its own process and never reads a register of its own accord.

Window count
~~~~~~~~~~~~

The checker keeps its own window count. Position 0 is the first cycle in which the units are out of
reset, which is three clock edges after the first edge that samples ``rst_ni`` high. Every ``WINDOW``
read that a test makes is compared with this count and must match exactly. A reset closes the count, and
the next release starts a new one, so no window spans a reset.

Window of an issue
~~~~~~~~~~~~~~~~~~

Every retire record carries in ``win`` the low eight bits of the window that counted its issue. The
checker takes the window k of the retire cycle and places the issue in the latest window at or before k
whose low eight bits equal ``win``, that is k less ((k - ``win``) mod 256). The count is therefore exact
for every retired instruction, killed and trapped ones included, and no timing of the units enters it.

A retire fails the test when its tag is unknown, when it stands for a window more than 128 windows before
the retire (half the range of the tag), when the window lies before the window counter started or before
the launch handshake of its warp, or when a ``seq`` is retired twice. Within a warp the windows must not
fall as ``seq`` rises, and an issue within budget must not follow a reclaimed issue of the same warp in
the same window, because once a partition reclaims it has spent its budget for the rest of the window.

The tag has eight bits because loads with a small tag quota, 32 lines each and a 400-cycle memory can
retire many windows after their issue. The longest lag in the deep random seeds of ``make test-top`` is
10 windows (Memory path tests), beyond the 8 that a four-bit tag could tell apart.

The scoreboard places every retire in the same way, from a window count that the core monitor keeps on
its own, and checks the same range and the order by ``seq``. It prints the longest lag from the window of
issue to the window of retire.

Instructions that were in flight at a core reset never retire, so the count of the windows before a
reset can be short. For each partition the checker takes the first window from which a lost instruction
can have issued: the window of the last retire of a warp that never completed, or of its launch if it
retired nothing. From that window on it leaves out the reclaim-after-budget check and the register
compare, and prints how many it left out. When the cycle watchdog stops a test, the checker closes its
count in the same way and runs its checks before the stop, so a hang does not hide a budget error.

Configuration
~~~~~~~~~~~~~

The checker replays the accepted writes to ``CTRL`` and ``BUDGET`` of every partition. Window 0 after a
reset uses the reset values. Window k takes the values written before its first cycle. A write from 8
cycles before to 2 cycles after that cycle may be latched at this boundary or the next, so for such a
window the checker keeps both values and applies the looser one to each rule. It prints how many windows
had such a write. No window is left unchecked.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - budget
     - a partition's issues without ``reclaimed`` in a window exceed its budget
   * - slots
     - the issues of all partitions in a window exceed 1,024
   * - reclaim with slack off
     - a partition has a reclaimed issue in a window whose ``slack_en`` is off
   * - reclaim after the budget
     - a partition has a reclaimed issue in a window in which its issues without ``reclaimed`` are below
       its budget
   * - order within a warp
     - a later ``seq`` carries an earlier window, or an issue within budget follows a reclaimed one in
       the same window
   * - ``ISSUED``, ``RECLAIMED``
     - a read differs from the count of the window before the read, or, in the first three cycles of a
       window, from the count of both the window before and the one before that
   * - ``WINDOW``
     - a read differs from the own window count
   * - window tag
     - a tag is unknown, stands for a window more than 128 before its retire, or before the launch

The isolation, reclaim and budget figures of the tests (``ISOLATION`` and ``RECLAIM`` lines, and the
README, Measured results) are these counts. Wherever a test reads ``ISSUED`` or ``RECLAIMED`` the register
is equal to the count, and the reclaim test checks this once more for every window it judges.

Overrun test bug
~~~~~~~~~~~~~~~~

``make overrun`` runs ``dv/overrun/run.sh``, which copies the tree to ``build/overrun/tree`` and applies a
deliberate test bug to the copy only: the budget compare of the scheduler's first stage lets a partition
count as within budget up to its budget plus one, so a partition with work issues one more than its budget
in a window. It then runs ``isolation``, ``isolation_control``, ``isolation_mixed``, ``reclaim``,
``isolation_reclaim_mem``, ``isolation_bank_load`` and ``deep_random_1`` on the copy. A run counts as
caught only when it fails with a budget error of the window checker. A build error or a missing result is
reported as missed.

These are deliberate test bugs, applied to a copy and never to the product. The runs below were made with
``make overrun`` (``OVERRUN_TESTS`` names the tests of a run) on earlier RTL and have not been repeated on
this release. Every run was caught.

.. list-table::
   :header-rows: 1

   * - Test on the copy
     - Outcome
   * - ``isolation``
     - caught: partition 0 made 257 issues within budget in window 0, 20 budget errors
   * - ``isolation_control``
     - caught: 257 within budget in window 0, 20 budget errors
   * - ``isolation_mixed``
     - caught: 257 within budget in window 1, 15 budget errors
   * - ``reclaim``
     - caught: partition 0 made 129 issues within budget of 128 in window 1, 35 budget errors (the test's
       own judgement of every window adds to the checker's)
   * - ``isolation_reclaim_mem``
     - caught: 257 within budget in window 1, 18 budget errors, found by the checks run at the cycle
       watchdog, because on that RTL the test also hung without the test bug
   * - ``isolation_bank_load``
     - caught: 257 within budget in window 0, 20 budget errors
   * - ``deep_random_1``
     - caught: partition 1 made 203 issues within budget of 202 in window 8, 20 budget errors

Scheduler tests
---------------

These tests in ``dv/tests/ksc_isolation_tests.svh`` drive the scheduler's isolation, slack reclaim and
watchdogs at the top level and measure the memory response rate. Their kernels are built with the
assembler, every retire, completion and the final memory are checked against the model, and all of them
run from seed 51 and are part of ``make test-top``. The rows from ``reclaim_keep`` on are kept in
``dv/tests/ksc_share_tests.svh`` and run from seed 131, except ``isolation_reclaim``, whose seed 1 puts
every reclaiming partition above partition 0. Every warp has 16 registers, so eight warps fill a
partition's region.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it does
   * - ``isolation_control``
     - partition 0 at level 3, budget 256, ``CU_MIN`` 3, runs eight warps that loop four times over a
       four-deep if/else nest on lane bits with INT and FMA work, coalesced loads and stores in the first
       nodes, and then exit on four paths. New warps replace finished ones. Four solo windows are
       followed by eight loaded windows, in which partition 1 runs loads of 32 lines each, 16-deep nests
       with single-thread masks and lane-peeling nests, partition 2 the two nests, 32-path exits and
       same-bank code, and partition 3 same-bank code and 32-path exits, with a 400-cycle memory.
       Partition 0 also has ``WD_STARVE`` 8 and ``WD_PROGRESS`` 4,096 with its interrupt enabled, and
       neither may trip. The target is at least 250 issues in every loaded window and at least 98% of the
       solo mean
   * - ``isolation_control_equal``
     - the same with all levels 0 and no starvation limit on partition 0 (figure reported)
   * - ``isolation_mixed``
     - every partition runs four warps that load 32 lines per instruction and four warps of independent
       INT and FMA work, with partition 0 at level 3 and budget 256 and a 400-cycle memory. The target
       is at least 250 issues of partition 0 in each of eight windows. The ``+MIXED_ROLES`` option of
       ``isolation`` gives partitions 1 to 3 such a mix but measures partition 0, which runs ALU kernels
       only, so this test puts the mix into the measured partition
   * - ``reclaim``
     - partition 0 with slack reclaim, budget 128, partition 1 with budget 256 and partition 2 with budget
       128, both without reclaim, all at level 0 with eight always-ready warps. For four windows
       partition 0 must reclaim slots only after its 128 issues, and partitions 1 and 2 must get exactly
       their budgets. Then reclaim is turned off for partition 0, and for three windows it must stay
       within 128 with ``RECLAIMED`` 0. ``ISSUED`` and ``RECLAIMED`` of partitions 0 to 2 are read in
       every window
   * - ``watchdog_starve``
     - partition 1 at level 0 with ``WD_STARVE`` 4 (``+STARVE_LIMIT``) runs four INT and FMA warps
       against partitions 0, 2 and 3 at levels 3, 2 and 1, whose warps mix INT, FMA and stores with an
       empty mask so they can fill every issue cycle. ``FAULT.starve`` and ``irq_o[1]`` must rise with
       partition 1 still RUNNING, no other partition may show a flag, and after the flag is cleared every
       warp of partition 1 completes OK
   * - ``watchdog_progress``
     - the memory holds every response to partition 1 while its two warps wait on their loads, with
       ``WD_PROGRESS`` 2,000. ``irq_o[1]`` must rise 2,000 to 2,016 cycles after the last retire of
       partition 1, with ``FAULT.progress`` set and the state RUNNING, while partitions 0, 2 and 3 run
       loads and INT and FMA work bit-exact and silent. Then the memory answers and partition 1 completes
       OK
   * - ``mem_rate``
     - two warps in each partition load 32 lines per instruction, four loads in flight per warp, from a
       memory that answers in 1 to 4 cycles and never stalls a request. Responses taken are counted over
       4,096 cycles from 1,000 cycles after the launches, and the target is 0.9 per cycle
   * - ``reclaim_keep``
     - budgets 400, 400, 32 and 0, partitions 0 and 1 at level 0 and partition 2 at level 3 with slack
       reclaim, each with six warps per sub-core that loop 100 times over twelve independent ``IADD`` and
       ``FADD``. In each of six windows of every sub-core partitions 0 and 1 must issue exactly 400 and
       partition 2 must reclaim some slots, so reclaimed issues cost no in-budget partition an issue.
       ``reclaim_keep_off`` is the same with reclaim off (400 each, nothing reclaimed), and both also run
       with one sub-core (``test-top-s1-*``)
   * - ``isolation_reclaim``
     - the isolation target while partitions 1 to 3 reclaim: partition 0 at level 0 and budget 256 with
       eight looping ``IADD`` and ``FADD`` warps per sub-core, partitions 1 to 3 at levels 3, 1 and 1 with
       budget 64, slack reclaim and eight looping divergent nests per sub-core, reset minimums and a
       400-cycle memory. Partition 0 must issue at least 250 in each of eight loaded windows of every
       sub-core, and its worst loaded window must be within 2% of its mean over four solo windows
   * - ``cu_min_idle``
     - ``CU_MIN`` 3, 3, 2 and 0 written while DISABLED, all four partitions enabled, and one warp of seven
       instructions launched in partition 3 only. It must complete OK, bit-exact, within 2,000 cycles of
       its acceptance (about 300 are needed), so an idle partition's minimum never shuts out a partition
       with work. ``cu_min_idle_after`` first runs loops in partitions 0 to 2 to their end

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-isolation_control``
     - 256 in every loaded window, 256 solo, ratio 1.000, met
   * - ``make test-top-isolation_control_equal``
     - 256 in every loaded window, ratio 1.000 (reported)
   * - ``make test-top-isolation_mixed``
     - 256 in every window by the exact count, equal to ``ISSUED``, met
   * - ``make test-top-reclaim``
     - partition 0 reclaimed 374 to 386 slots per window after its 128, partitions 1 and 2 got 256 and 128,
       and 128 with no reclaim once it was off, every count equal to ``ISSUED`` and ``RECLAIMED``, met
   * - ``make test-top-watchdog_starve``
     - tripped in cycle 587, met
   * - ``make test-top-watchdog_progress``
     - tripped 2,002 cycles after the last retire, met
   * - ``make test-top-mem_rate``
     - 0.946 responses per cycle over 4,096 cycles, met
   * - ``make test-top-reclaim_keep``
     - 400 for partitions 0 and 1 in every window of both sub-cores, partition 2 reclaimed 59 to 75 per
       window, met (one sub-core: 400, 60 to 72)
   * - ``make test-top-reclaim_keep_off``
     - 400 for partitions 0 and 1 in every window, nothing reclaimed, met (also with one sub-core)
   * - ``make test-top-isolation_reclaim``
     - 256 in every loaded window of both sub-cores, ratio 1.000 to the solo run, met
   * - ``make test-top-cu_min_idle``
     - completed OK 109 cycles after its acceptance, 107 in ``cu_min_idle_after``, met

The tests read the specification as follows:

* The starvation count is cleared at every grant, so it reaches its limit only when the partition goes
  that many cycles with a stage-2 candidate between two grants. The partitions above partition 1 in
  ``watchdog_starve`` leave the issue port idle in some cycles (963 of 1,024 slots issued in the second
  measured window, 201 of them by partition 1), and neither candidates nor grant cycles can be seen at
  the ports. A limit of 4 trips in cycle 587, while limits of 8 and 16 (``+STARVE_LIMIT``) did not trip
  in 16,000 cycles with gaps of up to 32 cycles between retires of partition 1. This is not counted as a
  failure, and the test uses a limit of 4.
* A partition at the highest level that is in budget and has a candidate is always granted, so its
  starvation watchdog never trips at any limit. With all levels equal it can be passed over, so
  ``isolation_control_equal`` arms no starvation limit.
* The progress watchdog trips one limit after the partition's last retire, and ``irq_o`` follows within the
  16-cycle fault latency.

Exact slack reclaim
~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/ksc_reclaim_tests.svh`` check that reclaimed work leaves an in-budget partition's
retire trace unchanged. Each ``reclaim_exact_*`` test runs twice in one simulation, and a core reset
comes before each run. ``BUDGET`` is 0 for partitions 1 to 3 and 1,024 for partition 0, ``CTRL`` of
partitions 0 and 1 is at level 0, and the other registers keep their reset values. Partition 1 has
``slack_en`` clear in the first run and set in the second, and nothing else differs. The launches
alternate between the partitions with the same launch IDs, arguments and CTA indices in both runs. Every
model answers at a fixed latency without backpressure (memory 20 cycles, the I-cache a latency that the
seed picks from 1 to 12), the launcher leaves no gap and completions are never stalled, so a run repeats
exactly. Every kernel starts with ``S2R R0`` (lane), ``S2R R1`` (argument), ``SHL R2, R0, 2``,
``IADD R3, R1, R2``, ``MOV R7, 400``, ``MOV R8, 1``, ``MOV R9, 0x3F800000`` and ``MOV R10, 3``, and ends
its loop with ``IADD R7, R7, -1``, ``ISETP P0, R7 > 0``, ``@P0 BRA`` and ``EXIT``. Every warp has 16
registers, and no warp finishes within a run.

The core is reset 300 cycles after window 4 ends, and the retires of windows 0 to 4 are judged. Window 0
runs with the reset budgets of 256, because the scheduler latches the configuration at the first window
boundary, so partition 1 reclaims from window 1 on. The test fails unless all of the following hold:

* partition 0's issues, counted per window from the retire trace's ``win``, are equal in both runs in
  every window of every sub-core
* partition 0's retire records are equal in both runs, record for record: the cycle counted from the
  first accepted launch, sub-core, lane, slot, launch ID, ``seq``, ``pc``, ``reclaimed``, ``win``,
  ``cause`` and ``sig``
* the first launch is accepted in the same cycle after the release of reset in both runs
* partition 1 reclaims at least one slot in each of windows 2 to 4 of every sub-core in the second run

The test prints both runs' counts for each window and sub-core and a ``RECLAIM_EXACT`` line per sub-core
with partition 0's issues in windows 2 to 4 of each run, the range of partition 1's reclaimed issues and
the number of differing records. With ``+SECOND_SLACK=0`` the second run also keeps ``slack_en`` clear,
which shows that the testbench repeats a run exactly.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``reclaim_exact_ffma``
     - partition 0 runs eight warps per sub-core of twelve ``FFMA R9, R9, R10, R11``, each depending on
       the one before. Partition 1 runs eight warps per sub-core of twelve independent instructions that
       alternate ``IMAD R(11 + j mod 5), R8, R10, R9`` and ``FFMA R(11 + j mod 5), R9, R10, R8``
       (j = 0 to 11). With one sub-core it also runs from seeds 142, 143 and 146
       (``test-top-s1-reclaim_exact_ffma_142`` and so on), which give other I-cache latencies
   * - ``reclaim_exact_iadd``
     - partition 0 runs four warps per sub-core of twelve dependent ``IADD R8, R8, j + 1``. In this and
       the three tests below, partition 1 runs eight warps per sub-core of twelve independent
       instructions that alternate ``IADD R(11 + j mod 5), R8, R10`` and ``FADD R(11 + j mod 5), R9, R9``
   * - ``reclaim_exact_fadd``
     - four warps per sub-core of twelve dependent ``FADD R9, R9, R9``
   * - ``reclaim_exact_mix``
     - six warps per sub-core of the two chains interleaved, six ``IADD R8, R8, j + 1`` and six
       ``FADD R9, R9, R9`` in turn
   * - ``reclaim_exact_ldg``
     - eight warps per sub-core of ``LDG R10, [R3]`` followed by two ``IADD R8, R8, R10``, four times
   * - ``reclaim_kill_exact``
     - the kernels of ``reclaim_exact_ffma`` with the I-cache at 3 cycles and memory at 4. In window 2,
       at one of 24 positions (100 to 951 in steps of 37), ``CMD`` of partition 1 is written with
       ``kill`` in the same cycle of both runs. Partition 0's records must be equal through 300 cycles past
       window 3 and its issues in windows 2 and 3 equal, in every sub-core. In both runs ``STATE`` must
       show KILLING in the cycle after the write and DISABLED within 100 cycles, every warp of partition 1
       must complete KILLED and no other completion may come, and partition 0 must retire while
       partition 1 is KILLING. ``+KILL_AT=`` takes a list of positions. It prints a
       ``RECLAIM_KILL_EXACT`` line per position and sub-core and a summary line
   * - ``fault_cause_store``
     - ``BUDGET`` 0 for partitions 2 and 3, 256 for partition 1 and 768 for partition 0, ``CTRL`` of
       partition 0 at level 3 and partition 1 at level 0, ``REGION`` of partition 1 blocks 20 to 21,
       ``SCRUB_INTERVAL`` 0 and a 4-cycle memory. One warp of partition 1 (8 registers, slot s) loops
       100,000 times on ``STG [R3], R5`` and a counter, with R3 the lane's address above 0x3000. Once it
       has retired eight instructions, partition 0 gets six warps per sub-core of 16 registers. Each takes
       k = slot mod 4 with ``S2R`` and ``LOP`` and branches to a loop of 24 passes over twelve ``FFMA``
       whose sources R(4 + c), R(8 + c) and R(12 + c), with c = (b - k) mod 4, all lie in bank
       b = (3 + s) mod 4 of partition 1's R3. 800 cycles after those launches are queued, an unverified
       ``INJECT_RF`` flips bits 4 and 17 of lane 3 of R5 (bank (5 + s) mod 4, row 41). Partition 1 must
       halt with ``ecc_double``, exactly one of its retires must have cause fault and be the ``STG``, and
       every other retire with a trap cause must have cause killed. It prints a ``FAULT_CAUSE_STORE`` line

All seven tests run from seed 141 and are part of ``make test-top``, and ``reclaim_exact_ffma`` also runs
with one sub-core on seeds 141, 142, 143 and 146, which give I-cache latencies of 7, 9, 4 and 11 cycles.
``reclaim_kill_exact`` also runs with one sub-core. It takes 116 s of processor time with two sub-cores and
43 s with one, and no other test more than 23 s. The figures of the ``reclaim_exact_*`` tests are partition
0's issues in windows 2 to 4 of sub-cores 0 and 1, equal with slack reclaim clear and set.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-reclaim_exact_ffma``
     - 1,360 and 1,357, all 4,393 records equal, partition 1 reclaiming 98 to 127 per window
   * - ``make test-top-s1-reclaim_exact_ffma`` and ``_142``, ``_143``, ``_146``
     - 1,359, 1,341, 1,392 and 1,321, every record equal, 116 to 129 reclaimed per window
   * - ``make test-top-reclaim_exact_iadd``
     - 718 and 720, every record equal, 138 to 144 reclaimed per window
   * - ``make test-top-reclaim_exact_fadd``
     - 689 and 687, every record equal, 143 and 144 reclaimed per window
   * - ``make test-top-reclaim_exact_mix``
     - 1,667 and 1,661, every record equal, 116 to 128 reclaimed per window
   * - ``make test-top-reclaim_exact_ldg``
     - 1,091 and 1,089, every record equal, 130 to 137 reclaimed per window
   * - ``make test-top-reclaim_kill_exact``
     - 48 of 48 cases (24 positions, two sub-cores) with partition 0's trace unchanged, 930 and 931 issues
       in windows 2 and 3, KILLING for 24 cycles in both runs. On the RTL before the drop path, 19 of 24
       positions failed, with partition 0's issues falling by up to 5
   * - ``make test-top-s1-reclaim_kill_exact``
     - 24 of 24 positions with the trace unchanged, KILLING for 16 cycles. On the RTL before the drop
       path, 18 of 24 positions failed
   * - ``make test-top-fault_cause_store``
     - halted with ``ecc_double``, the ``STG`` retired with cause fault and no other retire had it

With ``+SECOND_SLACK=0`` both runs keep slack reclaim clear, which checks that the testbench repeats a run
exactly.

The tests read the specification as follows:

* The retire trace shows no collector read, so ``fault_cause_store`` cannot name the store that met the
  error. It relies on the halt (only the store reads R5, and the scrubber is stopped) and expects exactly
  one fault retire. If two stores read R5 after the flip, both may rightly retire with cause fault and
  the test fails, so such a failure must be read from the log before it is taken as a fault of the core.
* The exact comparison holds only with the fixed models above. Backpressure on the request ports and
  completions inside the compared windows, which the reclaim rule leaves as limits, are not exercised.

Memory path tests
-----------------

These tests in ``dv/tests/ksc_mem_tests.svh`` drive the memory instruction queues, the load-data buffer
and the load writes at the top level. They run from seed 61 and are part of ``make test-top``. Their
kernels are built with the assembler, and every retire, completion and the final memory are checked
against the model. A one-line kernel points every lane at its own word of one 128-byte line and runs 16
memory instructions per pass of its loop, each at a different line of the warp's slice, and each load of
a pass writes a register of its own.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it does
   * - ``mem_issue_rate``
     - the rate kernel runs 16 one-line loads and 16 one-line stores, alternating, in each of eight passes
       of its loop, then stores its eight load registers and its two results. Of its 299 instructions,
       266 go to memory and the rest are the start, the loop count and the exit. A warp needs 16
       registers (two blocks), so eight warps fill a partition's eight slots and its 16 blocks, and the
       four partitions together hold 32 warps in the 64 blocks of the register file. Each partition is
       kept at ten warps launched and not completed, eight resident and two in its launch queue, and the
       launcher offers launches per partition, so a partition with every slot taken holds back no other.
       Partition 0 first runs alone with budget 1,024, the other partitions DISABLED with budget 0, so
       they reserve no collector unit. Then every partition gets budget 256 and partitions 1 to 3 are
       enabled. In each phase, completed memory instructions (memory retire lane, no trap) are counted
       over 4,096 cycles from 2,048 cycles after the first launches, in four quarters of 1,024 cycles,
       and the test fails if a partition in the phase completes none in some quarter. The memory answers
       in 1 to 4 cycles and never stalls a request. The targets are 0.25 per cycle alone and 0.45 with four
       partitions (``MEM_RATE instructions`` line)
   * - ``mem_credit_b2b``
     - eight warps of partition 0 issue one-line loads back to back into 16 registers, beside two warps
       of partition 1 with loads and stores. The memory takes one request every 2, 3 and so on up to 9
       cycles, 600 cycles per period, twice over, so the queue stays full and one place at a time comes
       back at every position against the next issue (Design review, DR-14). Every load is checked
       bit-exact
   * - ``kill_queued``
     - partition 1 starts four warps of back-to-back one-line loads, which fill its region, the request
       port is closed for 150 cycles, and the partition is killed (rounds 0 and 2) or halted by a verified
       double-bit injection into its region (rounds 1 and 3). Then the port opens, the partition must
       reach DISABLED with ``TAGS`` 0, its warps must complete KILLED or FAULTED with every ``seq``
       retired exactly once, and at least four of its memory instructions (the three queue places and
       the one being sent) must retire killed. It is enabled again and eight warps of loads must complete
       OK within 30,000 cycles (Design review, DR-15). Partitions 0 and 2 run loads, stores and INT and
       FMA work bit-exact throughout
   * - ``isolation_reclaim_mem``
     - partition 0 at level 3 with slack reclaim and ``CU_MIN`` 3 runs four control-flow warps with loads
       and stores and four compute warps. Partitions 1 and 2 run loads of 32 lines and same-bank reads,
       partition 3 streams loads and same-bank reads, all at level 0 within their budgets of 256, with a
       400-cycle memory. Partition 0 must get at least 250 issues in each of eight windows (Design
       review, DR-16)
   * - ``isolation_bank_load``
     - slots are given so that partitions 1 to 3 can aim at bank 0. Partitions 1 and 3 write INT results to
       bank 0 and partition 2 loads into bank 0, from six warps each, against partition 0 at level 3 with a
       probe warp that waits on one load at a time into bank 2 and six compute warps, with a 20-cycle
       memory. Partition 0 must get at least 250 issues in each of eight windows and 98% of its mean over
       four solo windows on the same configuration. The probe's mean and worst latency from request to
       retire are printed for both phases (``ISOLATION load_latency`` line). The specification sets no
       limit on the latency, so it is reported, and the test fails only if a phase measured no load
       (Design review, DR-17)

The response port is checked in every top-level test by the assertion in ``dv/tb/ksc_core_if.sv``:
``mem_rsp_ready_o`` must be high at every sampling edge from the fourth edge after ``rst_ni`` rises,
which samples the first cycle after the units leave reset.

The results below were measured by ``make test-top`` in ``.ci/run`` on the RTL of this release.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-mem_issue_rate``
     - 0.370 memory instructions per cycle alone and 0.500 with four partitions, targets 0.25 and 0.45,
       passed
   * - ``make test-top-mem_credit_b2b``
     - every load and store bit-exact with one queue place freed at every cycle position, passed
   * - ``make test-top-kill_queued``
     - memory instructions queued and in collector units retired killed in every round, every warp of
       partition 1 completed OK after each enable, partitions 0 and 2 bit-exact, passed
   * - ``make test-top-isolation_reclaim_mem``
     - partition 0 at 385 or more issues in each of eight windows of sub-core 0 and 374 or more in
       sub-core 1, reclaimed issues included, every warp
       completed within the 400,000-cycle watchdog, passed
   * - ``make test-top-isolation_bank_load``
     - partition 0 at 256 in every window, solo 256, ratio 1.000; probe load latency 31.1 cycles solo and
       31.4 loaded (worst 32 and 33), longest issue-to-retire lag 1 window, passed
   * - ``make test-top`` (40 deep random seeds at 40,000 retires)
     - 40 of 40 passed, 2,158,412 retires, every seed holding 64 tags at once, 38 seeds reaching a stack of
       16, 118 kills and halts that met memory instructions in flight, longest issue-to-retire lag 10
       windows

The 100,000-retire regression of the same seeds (``make regress SEEDS=40``) passed on this RTL, with
the figures given in Seeds and regression.

Fault containment tests
-----------------------

These tests in ``dv/tests/ksc_fault_tests.svh`` check the containment rule with injections into several
partitions a few cycles apart. They are part of ``make test-top`` and run from seed 71, except
``fault_burst_pops``. Every partition that takes injections is filled with eight warps, one in each of its
slots, that push stack entry 0 with ``SSY``, meet at a CTA barrier and then loop on a guarded ``BRA`` for
ever. Each warp thus keeps the divergence unit busy and holds entry 0 below its stack depth.
``CTRL.irq_en`` is set in every partition.

In each round the test writes one injection per partition, back to back, so an APB transfer ends every
two cycles. An injection is one of these:

* ``INJECT_MASK`` on the active mask of a warp (``mask``);
* ``INJECT_MASK`` with ``stack`` = 1 on entry 0 of a warp (``stack``);
* a verified two-bit ``INJECT_RF`` into a row of the partition's region above the rows of its warps
  (``rf``).

The targeted warp sits in the lowest or the highest slot of its partition, alternating over partitions
and rounds. Every partition must then reach HALTED with only its own flag in ``FAULT`` (``mask_parity`` or
``ecc_double``) and its warps completed FAULTED or KILLED. After the flags are cleared it is enabled and
filled again for the next round. The write order rotates every round, so each injected partition is
written last once in each pass, and the kinds move over the write positions from pass to pass, so each
partition is also written last with each kind. A partition that takes no injection runs divergent kernels
with loads throughout. Its warps are checked against the model retire by retire and by their final
registers and memory, and it must never show a fault class or ``irq_o``.

A partition's latency is counted as in the review-case tests, from the edge that samples the access phase
of its own write to the first edge at which its class shows on ``fault_status_o``, and to the first edge
with ``irq_o[p]`` high. Both must be at most 16, and at most the cycles of the injection table in the
register map with no earlier injection in progress: 4 for ``mask``, 5 for ``stack`` and 10 for ``rf``. A
partition that shows a fault before its own write fails the test, and so does a class other than that of
its injection. Each measured partition prints a line per round, for example

.. code-block:: text

   FAULT_LATENCY test=fault_burst round=2 part=3 source=stack slot=31 order=3/3 writes=3 exec_faults=0 exec_same_cycle=0 status=5 irq=5 cycles=5 table=5 limit=16 result=MET

and a ``FAULT_LATENCY_WORST`` line at the end. ``order`` is the place of the partition's write among the
measured writes. ``exec_faults`` counts the control retires with cause fault between the write and the
report, and ``exec_same_cycle`` those retired in the cycle in which the report leaves the divergence unit
when it waits for nothing (one edge before the table's figure). After a run, ``make fault-latency``
prints the ``FAULT_LATENCY_WORST`` lines of all five logs and fails when a log is missing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``fault_burst``
     - partitions 1 to 3 take a ``stack`` and two ``mask`` injections in each round, with the reset slot
       owners (partition 3 in slots 24 to 31). Partition 0 runs the clean work. Three passes of three
       rounds
   * - ``fault_burst_swap``
     - as ``fault_burst`` with the owner map reversed (partition p owns slots 24 - 8p to 31 - 8p), so that
       partition 0 holds the highest slots. Partitions 0 to 2 take the injections and partition 3 runs
       the clean work
   * - ``fault_burst_rf``
     - as ``fault_burst`` with an ``rf``, a ``stack`` and a ``mask`` injection in each round, so that a
       register-file report falls among the divergence unit's reports
   * - ``fault_burst_all``
     - all four partitions take an ``rf``, a ``stack`` and two ``mask`` injections in each round, so every
       partition is written last once in each pass. No partition runs clean work. Four passes of four
       rounds
   * - ``fault_burst_pops``
     - every second warp also pushes and pops entry 1 in each turn of its loop. In each round two of
       partitions 1 to 3 take a ``stack`` and a ``mask`` injection. The third takes a flip of entry 1 of
       a random popping warp ahead of each of these writes and after the last, so that a pop of a flipped
       entry can raise an execution fault among their reports. It is not measured, and if no flip was
       found it is halted through entry 0 after the burst. Partition 0 runs the clean work. Six passes
       of three rounds, then further passes, up to 20 in all, until an execution fault has retired in the
       cycle in which a measured report is due. The test fails if none has. It runs from seed 77, because
       seed 71 met no such cycle in 60 rounds
   * - ``fault_cause``
     - one warp of partition 1 (``REGION`` blocks 20 to 21, 8 registers) loops 2,000 times on
       ``IADD R6, R5, R6`` and a counter. After 20 retires an unverified ``INJECT_RF`` flips bits 4 and 17
       of lane 3 of R5. The partition must halt with ``ecc_double``, the ``IADD`` that read R5 must retire
       with cause fault and every other flushed instruction with cause killed. It is kept in
       ``dv/tests/ksc_share_tests.svh`` and runs from seed 131

The tests read the specification as follows:

* The bound applies to the first fault of each partition. A second report of a halting partition, from a
  later flip or from a pop, is not timed.
* The partition written last is the one whose measured write comes last. In ``fault_burst_pops`` the
  entry-1 flips of the unmeasured partition fall between the measured writes.
* With one transfer every two cycles and the report times of the injection table (*a* + 4 for the
  active mask, *a* + 5 for a stack entry), no two injection reports leave the divergence unit in the
  same cycle. A report can therefore wait only behind an execution fault of the same cycle,
  which the ports cannot place at a chosen cycle. ``fault_burst_pops`` offers such faults, and the
  ``exec_faults`` count shows how many fell between a write and its report. A flipped entry traps only
  when its pop is decided before the flush of its halting partition reaches the divergence unit, which
  leaves a window of a few cycles.

The results below were measured with each test's make target on the RTL of this release.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-fault_burst``
     - worst cycles to the class and ``irq_o`` over 27 measured reports: active mask 4, stack entry 5.
       Partition 0 bit-exact over 33 warps. Passed
   * - ``make test-top-fault_burst_swap``
     - worst cycles to the class and ``irq_o`` over 27 measured reports: active mask 4, stack entry 5.
       Partition 3 bit-exact over 44 warps. Passed
   * - ``make test-top-fault_burst_rf``
     - worst cycles to the class and ``irq_o`` over 27 measured reports: active mask 4, stack entry 5,
       register file 10. Partition 0 bit-exact over 44 warps. Passed
   * - ``make test-top-fault_burst_all``
     - worst cycles to the class and ``irq_o`` over 64 measured reports: active mask 4, stack entry 5,
       register file 10. Passed
   * - ``make test-top-fault_burst_pops``
     - worst cycles to the class and ``irq_o`` over 36 measured reports: active mask 4, stack entry 5.
       Execution faults: 2 in 18 rounds, 2 of them in the cycle of a report (seed 78). Partition 0
       bit-exact over 39 warps. Passed
   * - ``make test-top-fault_cause``
     - halted with ``ecc_double``, the ``IADD`` (seq 23) retired with cause fault and nothing else was in
       flight. Passed

Reset, kill and register-map tests
----------------------------------

These tests in ``dv/tests/ksc_release_tests.svh`` check the reset rules and the register map of the
interface chapter (sections Clock and reset, Handshakes and Registers) from the ports alone. They are part
of ``make test-top`` and run from seed 91. In all of them the I-cache and memory models keep answering
through a reset, as in ``reset``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``release_reset``
     - three resets: the first reset, released at a clock edge; a reset of five cycles that cuts traffic on
       all four partitions, asserted and released between edges; and a reset that covers one edge and falls in
       the access phase of an APB read. In each, a memory and a fetch response are offered through the reset
       and an APB access waits in it. While ``rst_ni`` is low, and up to the third edge after it rises, every
       ready and valid output must be low. In the second and third resets ``pready_o`` and both response
       readies must also fall within 1 ns of the fall of ``rst_ni``. The held APB access and the memory
       response must then complete in the first cycle after that edge and the fetch response in the second, a
       ``WINDOW`` read held from reset must return 0 and the read after it 2. A held write of ``CTRL`` must
       take effect. The enable of partition 0 follows at once, ``STATUS.init_done`` must first read set 128 to
       131 cycles after the units' release, and a launch held valid from the release must be taken in the
       first cycle in which ``launch_ready_o[0]`` is high, not before the sweep has ended. No completion of a
       warp cut by the reset may appear, and every register but those written after the release must read its
       reset value
   * - ``release_kill``
     - two kills of partition 1, the second one from DRAINING, while it holds warps and memory tags and
       completions are held back, with traffic on the other partitions throughout. A launch offered in the
       first cycle of the kill must be taken and completed KILLED. From the cycle after, ``launch_ready_o[1]``
       must stay low, every command and set-up write must be refused (``drain``, ``enable`` and ``kill`` in
       KILLING, ``drain`` and ``enable`` in DRAINING, ``REGION``, ``CU_MIN``, ``TAG_QUOTA`` and a slot owner
       change in both) and change nothing. An enable whose setup phase falls in the first cycle in which
       ``fault_status_o`` shows DISABLED must be accepted, and a launch held valid through the kill must be
       taken in the first cycle of ``launch_ready_o[1]``, at least 62 cycles later because of the region
       clear of 32 rows a bank
   * - ``release_apb``
     - every register's reset value; all 1,024 word addresses, of which the 959 unmapped ones must refuse
       reads and writes and leave every register unchanged; ``paddr[1:0]`` ignored; writes of all ones that
       land only in the listed fields; unprivileged writes refused for any ``pprot[2:1]`` while reads are
       allowed; writes to every read-only register refused and write-only registers read as 0; two
       ``WINDOW`` reads back to back two cycles apart; strobe merges, refusals judged on the merged value,
       the sum rules at and one past their limits, an empty region that overlaps another and command bytes
       with strobe 0; ``UNOWNED[0]`` from a response on a tag that is not outstanding, ``UNOWNED[1]`` from a
       verified double-bit injection into a DISABLED partition, ``ECC_CORRECTED`` from a verified single-bit
       injection and ``FAULT``, ``STATE`` and ``irq_o`` after a halt, each cleared only by an accepted
       write of one (``ECC_CORRECTED`` by any accepted write). Every write of the test is followed at once by
       a read of the same register

The tests read the specification as follows:

* The first cycle after a reset is the cycle after the third rising edge that follows the rise of
  ``rst_ni``, whether it rises at an edge or between edges.
* ``icache_rsp_ready_o`` must be low in the first cycle, because the table of Clock and reset gives the
  second cycle as the first in which the port can take a response.
* A memory response taken in the first cycle, before ``mem_idle_i`` has been seen high, must be dropped.
  Whether it also sets ``UNOWNED[0]`` is not specified, and the test does not check it.
* The kill ends in the first cycle in which ``fault_status_o`` shows DISABLED. The memory response, I-cache
  response, APB and completion ports serve all partitions and do not close for a kill.

``make test-top-release_reset`` saw ``STATUS.init_done`` first set at edge 134 after the rise of ``rst_ni``
(reads every two cycles) and ``launch_ready_o[0]`` rise at edge 200 after all three resets. The enable
came during the sweep, so the region clear of partition 0 seems to start only when the sweep ends, which
the interface chapter allows. ``make test-top-release_kill`` saw
``launch_ready_o[1]`` rise 70 and 73 cycles after the enable.

Meeting-request tests
---------------------

These tests in ``dv/tests/ksc_meet_tests.svh`` make two requests meet on one address or resource, for the
cases of the interface chapter's section Where requests meet that the tests above do not reach or do not
check. They run from seed 81 and are part of ``make test-top``. Every retire, completion and the final
memory are checked against the model. Each test also counts how often the two requests met, at the
ports or, in ``meet_store_word``, from the launch masks and guards. It prints the count in a ``MEET`` line
and fails below its minimum.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it does
   * - ``meet_store_word``
     - 16 warps of partitions 0 and 1, with full, sparse and random launch masks, store to one global or
       shared word from every active thread, under lane-bit guards and twice in a row, and read the word
       back in every thread. The model stores the threads in lane order, so the highest active thread must
       win. At least 100 stores must have two or more threads on the word
   * - ``meet_store_load``
     - one warp per partition at a time stores a word and loads it back with 0 to 3 instructions between,
       over 16 lines, in three rounds (one with random masks), against a memory of 1 to 80 cycles with 40%
       request stalls. On the request port the store to a line must be taken before the load behind it,
       and that load before the next store to the line. At least 40 loads must leave while their store is
       outstanding
   * - ``meet_part_line``
     - four warps in each partition store to and load their own eight words of one of four global lines
       that every partition uses, and load a fifth line that no warp writes. A request taken while a
       request of another partition to the same line is outstanding must carry a tag of its own. At least
       200 requests, loads and stores among them, must meet such a request
   * - ``meet_scrub_write``
     - ``SCRUB_INTERVAL`` 16 and a one-block region, so R5 of the only warp lies in row 1 of one bank. The
       test times the scrubber's visits to that row from ``ECC_CORRECTED`` after a flipped bit. In each of
       28 trials it flips a bit of the row 60 cycles before the predicted count and has the load into R5
       answered from 14 cycles before to 13 cycles after it, one cycle later in each trial. R5 is read
       right after the load and eight instructions later. The count shows from which offset on the scrubber
       read the row before the load wrote it. The sweep must cross that offset, and it and the three
       offsets after it count as meetings
   * - ``meet_inject_pair``
     - on rows of partition 3, RUNNING without warps and with the scrubber off, writes 0 to 3 idle cycles
       apart: an unverified flip, then a verified flip of another bit of the word, whose verify read must
       show ``ecc_double`` within 16 cycles; and a verified flip, an unverified flip of a second bit and a
       verified flip of that bit again, which must count 2 in ``ECC_CORRECTED`` and show no fault. A
       refused write is written again. Partition 0 runs checked work meanwhile
   * - ``meet_kill_response``
     - two warps of partition 1 each wait on one load, which the memory holds. Partition 1 is killed, and
       one response is taken from 6 edges before to 5 edges after the edge that samples the kill's access
       phase, the other about 30 cycles after it. A load answered after that edge must retire with cause
       killed and its warp complete KILLED. The partition must reach DISABLED with ``TAGS`` 0, and a new
       warp in the same slots must read R5 and R6 as 0
   * - ``meet_slot_relaunch``
     - partition 3 owns only slot 31 and runs 14 warps through it, with an I-cache of 1 to 150 cycles and
       completions held for 1 to 60 cycles when offered. A third of the warps trap on a misaligned load
       ahead of straight code, the others branch over filler to their ``EXIT``. The first retire and the
       first fetch of a warp must come after the completion of the warp before it was accepted, and its
       first fetch must find no fetch of another warp outstanding. At least 3 relaunches must follow a
       completion held with the next launch already taken, and at least 3 a warp with a fetch outstanding
       at its last retire
   * - ``meet_done_order``
     - 40 warps each in partitions 0 and 1, of 20 to 160 ALU instructions, with 80% completion stalls and
       holds of 40 to 200 cycles. Within a partition every completion must come from a warp whose last
       retire is no earlier than that of the one before it. At least 20 completions must have waited
       behind another of their partition

The other cases are checked elsewhere. ``budget_rollover`` moves the last in-budget issue onto the last
cycle of a window and one cycle past it, ``kill_memory`` kills and halts a partition while its request is
presented and not accepted, and ``inject`` writes single-bit injections into rows that an instruction
writes. A read and a write of one row in one cycle cannot be placed from the ports, so the RAM
testbench of ``make test-rf`` checks it, with every fifth operation reading the row it writes.

The results below were measured with each test's make target on the RTL of this release.

.. list-table::
   :header-rows: 1

   * - Make target
     - Result
   * - ``make test-top-meet_store_word``
     - 609 stores with two or more threads on one word, every load and the memory bit-exact, passed
   * - ``make test-top-meet_store_load``
     - 383 loads sent with their store outstanding, no order error on the request port, passed
   * - ``make test-top-meet_part_line``
     - 516 loads and 365 stores sent while another partition held the line, each on its own tag, passed
   * - ``make test-top-meet_scrub_write``
     - scrub visits 2,048 cycles apart, the scrubber found the error from offset -10 on, and every load
       write stood at all 28 offsets, passed
   * - ``make test-top-meet_inject_pair``
     - ``ecc_double`` after 10 or 11 cycles at every gap from 0 to 3 idle cycles, and the three flips counted 2
       at every gap, passed
   * - ``make test-top-meet_kill_response``
     - every load answered from 6 edges before the kill's access phase to 39 after it retired with cause
       killed, every warp completed KILLED, passed
   * - ``make test-top-meet_slot_relaunch``
     - 13 relaunches behind a held completion, 4 warps with a fetch outstanding at their last retire and
       none at the acceptance of their completion, passed
   * - ``make test-top-meet_done_order``
     - 80 completions in order, 33 of them behind another of their partition, passed

``meet_inject_pair`` first waits for ``launch_ready_o`` of partition 3, because a verified injection
into a region that is still being cleared after the enable is reported in ``UNOWNED[1]`` and does not
halt the partition (Registers, region clear). A first version of the test wrote its first pair during the
clear and so saw no fault class.

Each test was also run once on a scratch copy of the tree with a wrong expected value (the model
storing the lowest thread last, a load expected ahead of its store, a tag expected to repeat, completions
expected in reverse order, a relaunch expected before the completion, one correction expected in place of
two, a load answered after the kill expected to retire without a trap, and the model loading a flipped
bit in lane 3), and every one failed. The copies were not kept.

The tests read the specification as follows:

* An injection includes its verify read. The verify read must find every flip accepted before it and
  none accepted after it.
* A warp finishes at its last retire. Two warps of one partition whose last retires fall in one cycle may
  complete in either order.
* A load whose response is taken after the edge that samples the kill's access phase was in flight at
  the kill. A load answered earlier may retire OK or killed.
* The testbench cannot see a scrub read or a bank write, so ``meet_scrub_write`` places them from
  ``ECC_CORRECTED`` and the response handshake. The offsets that it counts as meetings are those at and
  just after the change in the count, not measured write cycles.
* In ``meet_slot_relaunch`` no warp that ended by ``EXIT`` had a fetch outstanding at its last retire,
  and no warp had one when its completion was accepted. The four warps that trapped on a misaligned load
  and had a successor in the slot each had one, so only they reach the fetch half of the case at the
  ports.

Instruction-set tests
---------------------

Every other top-level test compares the RTL with the model, so a rule of the Instruction set that both
read the same wrong way is found by none of them. The tests in ``dv/tests/ksc_isa_tests.svh`` therefore
work out each expected value from the Instruction set alone and never call the model. They run from
seed 101 and are part of ``make test-top``. The scoreboard still compares every retire, completion and
the final memory with the model, so a result that differs from the document is reported against the RTL,
the model or both, each with its instruction and operands.

The test keeps its own binary32 and binary16 arithmetic, which rounds exact values of up to 768 bits in
each mode and applies the rules of the sections FP32 arithmetic and Packed FP16 and dot products (the
``FDOT2`` table row by row, then one rounding of the exact sum), and a one-thread interpreter of the
encoding and both opcode tables. Its expected values come from these, from the completion port (for the
warp slot) and from the launch. Before it queues any launch, ``isa_edges`` checks that arithmetic against
92 values worked out by hand from the document: the five ``FDOT2`` vectors of the Dot product section in
every rounding mode, binary16 ties in each mode, overflow to infinity and to the largest finite value,
subnormal products, signed zeros, ``HMIN2`` and ``HMAX2`` NaN and zero rules, ``F2H2`` and ``H2F``
edges, the ``FDOT2`` special rows and ``IDP4`` signedness and wrap. A difference fails the test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``isa_edges``
     - an operation kernel of 256 result rows run on sixteen sets of 32 operand triples (integer edges,
       a set under a partial launch mask, FP32 specials in two pairings, chosen pairs of signed zeros,
       NaN kinds, exact zeros and subnormal ties, rounding ties and overflow, conversion edges, and two
       seeded sets). The rows cover every integer opcode in register and immediate form, shifts of 32 and
       more, every compare condition, ``SEL`` and ``PSETP`` on all functions and inversions, guarded writes
       of registers and predicates, every special register, and ``FADD``, ``FMUL``, ``FFMA``, ``F2I`` and
       ``I2F`` in all five rounding modes with every negation. Further rows run ``HADD2``, ``HFMA2`` and
       ``FDOT2`` in every mode with every negation, ``HMUL2`` in every mode with both negations, ``F2H2``
       in every mode, ``HMIN2``, ``HMAX2``, ``H2F`` of each element, ``IDP4`` with each signedness pair,
       the fields that these opcodes ignore (``b_imm``, ``func``, negations, ``rm`` where they do not
       round) and guarded forms. Seven more operand sets give binary16 specials in every element in two
       pairings, ties, overflow, subnormal products, exact cancellation, binary32 values next to the
       binary16 limits and ties, the worked ``FDOT2`` vectors and its special rows, the largest products
       of both signs, exactly and nearly cancelling products beside small and subnormal ``c``, and
       ``IDP4`` bytes of -128, -1, 127 and 255 with sums that wrap. Small kernels check the register range
       on the ``ra``, ``rb``, ``rc`` and ``rd`` fields of most opcodes at counts of 5, 8, 13, 57 and 64,
       and on fields that the opcode does not read (``rc`` of ``HADD2``, ``HMIN2`` and ``F2H2``, ``rb``
       and ``rc`` of ``H2F``, ``rb`` under ``b_imm`` of ``HMUL2``). They also check every undefined opcode,
       every ``func`` value outside the table (``H2F`` 2 to 7, ``IDP4`` 4 to 7), ``b_imm`` on ``IMAD`` and
       ``IDP4``, rounding modes 5 to 7 on the rounding opcodes and their acceptance on ``HMIN2``,
       ``HMAX2``, ``H2F`` and ``IDP4``, and each packed FP16, dot-product and ``IDP4`` opcode guarded off
       on every thread.
       Memory kernels check address wrap, misaligned threads (also guarded
       off), store collisions, a guarded load, load and store order, the oldest of two traps and the
       shared space of two partitions. Divergence kernels check the guard of ``SSY``, ``SYNC`` and ``BAR``,
       uniform and empty branches at stack depth 16, pops of exited entries, partial ``EXIT``, stack
       overflow and both underflow cases, a ``BAR`` of a CTA whose other warps trap or exit, and the zero
       registers and predicates of ten warps launched into used slots
   * - ``isa_rm_unused``
     - ``FMIN``, ``FMAX`` and ``FSETP`` with rounding modes 5 to 7, which the Instruction set allows on
       opcodes that do not round
   * - ``isa_mem_error_split``
     - a store whose threads fall on two lines, the second answering with an error. The first line must
       hold its store data (section Traps)
   * - ``isa_open_branch``
     - ``BRA`` and ``SSY`` targets and launch start PCs with low bits 1 to 7, with uniform, divergent and
       untaken branches, and an illegal instruction or a misaligned load at the target, whose trap PC
       must have the low bits clear

Each test prints an ``ISA_EDGES`` line with the words and completions checked and the results that
differ, and one line per group of differing results. ``make test-top-isa_edges`` checked 167,394 words
and 272 completions, and neither the RTL nor the model differed from the document in any. On the RTL
before the packed FP16 and dot-product opcodes were implemented, where they still decoded as illegal, the
same test (without the ``fdot2_cancel`` set and the guarded-off cases, which came later) reported 43,823
differences for the RTL and as many for the model, on every new row and on every new decode case that
expects no trap or a register-range trap.
``make test-top-isa_mem_error_split`` (16 words, 1 completion) and ``make test-top-isa_open_branch``
(2,688 words, 78 completions) found no difference either. ``make test-top-isa_rm_unused`` gave all 960
results as the document does. On earlier RTL the FMA pipe's assertion ``RmLegal_A`` checked the rounding
mode of every operation and failed 120 times there. It now checks only the operations that round.

The test was also run once on a scratch copy of the tree with wrong expected values (round to nearest
ties away from zero, a shift amount of six bits, the wrong trap cause, the lowest thread winning a store
collision, ``F2I`` of a NaN giving the low end, nonzero start registers, the load ahead of the store
seeing the new value, a ``BAR`` with a false guard passing early, the guard ignored on ``FSETP``,
register count 13 allowing R13, the younger trap reported and an overflow at a uniform branch), and
every one failed. The copy was not kept.

The tests follow the Instruction set's rules for decode traps (raised whatever the guard, illegal
instruction ahead of register range) and for the sign of an exact zero sum (a sum of two zeros of the
same sign keeps that sign). A decode trap is known before the next instruction issues, so the store after
it must not happen. After a stack or memory trap the test does not check the next instruction, because
the document does not say when such a trap becomes known.

Tininess after rounding changes no result, because no exception flags are kept, so no test can observe
it.

Two-sub-core tests
------------------

The testbench is built for one number of sub-cores, set by the make variable ``SUBCORES`` (2 by default,
passed as ``KSC_SUBCORES``). Every top-level test runs with two sub-cores under ``make test-top``, where a
test that relied on one sub-core checks the same in the sub-core where its warps run, or in both, and the
window checker, isolation figures and budgets are per sub-core. The scoreboard learns each warp's sub-core
and slot from its first retire, checks that every retire and the completion of a warp come from that
sub-core and that the warps of a CTA share one, and predicts the distributor's REJECTED for a CTA that no
sub-core's owned slots can hold. ``make test-top`` also runs smoke, isolation, throughput, reset and deep
random seed 1 with one sub-core (``make test-top-s1-<name>``). The design-review cases DR-19 to DR-24 and
a draining launch handed off after its placement are in ``dv/tests/ksc_subcore_review_tests.svh``
(``make test-top-review_sc_*``).

These tests in ``dv/tests/ksc_subcore_tests.svh`` run the core with two sub-cores (``SUBCORES`` 2, the
default) and fail at once if the build or ``STATUS.subcore1`` shows one sub-core. They use the scoreboard
of the review-case tests, which also checks that every warp of a CTA runs in one sub-core and that each
completion names the sub-core and slot of the warp's retires. A meter counts retires per sub-core and
partition, memory instructions completed or killed, and the cycle of every completion. The tests are
listed in ``dv/tests/subcore.mk`` and are part of ``make test-top``. Each prints a ``SUBCORE`` line, or the
target line named below, with its figures.

The launch-distribution tests derive every expected sub-core from the placement rule of Launch
distribution in the interface document. A first warp goes only to a sub-core with room, that is with at
least ``cta_warps`` free slots of the partition, the one with more free slots and sub-core 0 on a tie, and
waits at the head of the distributor queue while no sub-core that owns enough slots has room. Each case is
built so that a placement by any other rule (a tie on zero free slots, more free slots without room, or a
later warp placed as a first warp) runs a group in the other sub-core or at another time, and fails.
The distributor tests run from seed 121, so ``make test-top-sc_dist_full`` and the like repeat them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``sc_nest16``, ``sc_exit32``
     - the 16-deep divergence nests and the 32 exits of the corner tests, one copy of each kernel in each
       sub-core at once, as one CTA per sub-core (seed 41)
   * - ``sc_budget_rollover``
     - a budget that runs out on the last cycle of a window, in both sub-cores at once, with ``ISSUED``
       read in both fields (seed 41)
   * - ``sc_kill_holding``
     - a kill of a partition that holds collector units in both sub-cores and memory tags, three rounds
       (seed 41)
   * - ``sc_dead_row``
     - scrub and verify double-bit errors on rows of a partition just killed, in each register file, which
       must show only in ``UNOWNED`` (seed 41)
   * - ``sc_dist_full``
     - partition 0 owns slots 0 to 7 in each sub-core. CTA A of eight warps goes to sub-core 0 on the tie,
       and CTA B of three, sent while A runs, must run and finish in sub-core 1 before any warp of A
       completes. CTA C of eight (one 40-instruction warp and seven of 1,200) fills sub-core 0 and CTA D of
       eight (two of 400 and six of 1,200) fills sub-core 1. Once C's short warp has completed, CTA E of two
       warps is sent, and both its launches must be taken with exactly that one completion seen. Sub-core 0
       then has more free slots (one) but no room, so E must wait and run in sub-core 1, with its first
       retire after D's second completion, which must come before C's second. Then sub-core 1 is given only
       four slots of partition 0, and CTA F of eight warps (500 to 1,200 instructions, 100 apart, so that
       its warps end one by one) fills sub-core 0. CTA G of six warps can be held by sub-core 0 only and
       must retire nothing before F's sixth completion. CTA H of three, sent behind G, must run in sub-core
       1 and retire nothing before that cycle either. ``cases=4/4`` counts the four timing checks
   * - ``sc_dist_queue``
     - partition 0's 16 slots are filled by two CTAs of eight 1,200-instruction warps, one in each
       sub-core. Six single-warp CTAs with indices not in use are then offered. Over 3,000 cycles with no
       completion, the port must take exactly two launches (``taken_while_full``), because the head waits
       for room and the distributor queue has two places. Every extra warp must complete OK, and none may
       retire before the first completion of the CTA in its sub-core
   * - ``sc_dist_reject``
     - partition 0 owns 8 slots in sub-core 0 and 10 in sub-core 1, partition 2 owns 16 in each and
       partition 3 none. First warps with ``cta_warps`` 11, 63 (partition 0), 1 (partition 3) and 17
       (partition 2) must complete REJECTED from the distributor with sub-core 0, slot 0, cause none and PC
       0, and each of three warps of the 11-warp CTA counts as a first warp. A CTA of ten and one of nine
       must run in sub-core 1, the only one that owns enough slots, the ten waiting there for a single warp
       to finish. A single warp sent when both sub-cores are empty must run in sub-core 1 (10 against 8
       free), and the two single warps after the CTA of nine in sub-core 0. A 16-warp CTA of partition 2
       goes to sub-core 0 on the tie, and ``cta_warps`` 0 is the slot manager's rejection
   * - ``sc_dist_follow``
     - CTAs of exchange warps that store a word per lane, meet at a barrier, load the next warp's word and
       store it again, launched one CTA after another. Later warps must follow the first warp's sub-core
       although the other sub-core has more free slots. A CTA of four runs in sub-core 0, then a single
       warp and a CTA of two in sub-core 1. Four CTAs of four run in sub-cores 0, 1, 0 and 1 (the third on
       the tie of four free slots), and two CTAs of eight in sub-cores 0 and 1. Every exchanged word is
       compared with the neighbour's store
   * - ``sc_dist_kill_full``
     - partition 1 runs four warps of back-to-back loads in each sub-core, the request port is held, and
       the partition is killed (rounds 0 and 2) or halted by an ``INJECT_RF`` write aimed at sub-core 0 or
       1 (rounds 1 and 3). ``STATE`` and ``fault_status_o`` must name that sub-core, at least three memory
       instructions of each sub-core must retire killed, and after the enable loads must complete in
       both sub-cores, which needs every credit back. Partitions 0 and 2 run bit-exact throughout
   * - ``sc_dist_reset``
     - a core reset between clock edges while every partition has a warp in both sub-cores and both fetch
       ports and the memory have requests outstanding, then a full run in which both sub-cores must retire
   * - ``sc_isolation``, ``sc_isolation_equal``
     - partition 0's issues per window in each sub-core while partitions 1 to 3 flood both sub-cores, as
       the ``isolation`` test does for one (``ISOLATION`` lines with ``subcore=``, seed 21)
   * - ``sc_throughput``
     - warp instructions per cycle on the random ALU and FMA mix, 24 warps in each sub-core. The target is
       0.8 in each sub-core and 1.6 together (``THROUGHPUT`` line, seed 1)
   * - ``sc_scrub_loss``
     - the throughput mix with the scrubbers off and then at the reset interval, the loss given for each
       sub-core (``SCRUB loss`` line, seed 1)
   * - ``sc_mem_rate``
     - one-line loads and stores from both sub-cores with a memory of 1 to 4 cycles. The target is 0.45
       memory instructions per cycle together (``MEM_RATE`` line, seed 61)
   * - ``sc_scrub_visit``
     - latent single-bit errors in every row of both register files, each found once within the visit
       limit (``SCRUB visited`` line, seed 31)
   * - ``sc_inject``
     - verified double-bit and mask-parity injections aimed at each sub-core, reported within 16 cycles
       with the right ``fault_subcore`` (``FAULT_LATENCY`` lines, seed 71)
   * - ``sc_deep_random_501`` to ``_504``
     - the deep random test on four seeds, with a core reset on the odd seeds. Each sub-core must retire at
       least a quarter of the instructions and every partition something in each (``SUBCORE_SHARE``
       lines)

On the current RTL, ``make test-top-sc_dist_full`` printed ``cases=4/4``, ``make test-top-sc_dist_queue``
``taken_while_full=2``, ``make test-top-sc_dist_reject`` six distributor rejections, all predicted, and
``make test-top-sc_dist_follow`` nine CTAs with every exchanged word as expected. ``sc_dist_kill_full`` and
``sc_dist_reset`` passed as well. The other two-sub-core tests were not run for this section.

The launcher must send the warps of one CTA one after another and reuse a CTA index only after the
previous CTA of that index has completed. The distributor tests keep to both rules. Tests that use the
testbench's default launch (one-warp CTAs with a random index) may reuse an index while a warp of the
previous CTA is resident, which the interface does not allow. A warp that runs no barrier is not
affected, but the tests have not been checked one by one for barriers in such warps.
