# Kapok-SC

Kapok-SC is a safety-partitioned SIMT shader core for an automotive cockpit GPU. Each of its sub-cores
runs 32 warps of 32 threads in four isolation partitions, and the core isolates every shared resource, not
only the issue port, so that ASIL-B shaders and QM shaders can share one core. The core holds one or two
sub-cores (parameter `SubCores`, default 2), which share one memory pipe, one safety manager and one
launch port. It is written in SystemVerilog for one 400 MHz clock in ASAP7. Release 1.0 is the core with one
sub-core, on the RTL it was released with. The present RTL, with two sub-cores by default and the packed
FP16 and dot-product instructions, is not a release, because the release runs have not all been repeated on
it and CI's time is open (Known issues).

```
        launch             completion          APB4, fault status, irq
          |                    ^                          |
   +------v-------------+  +---+---------------+  +------v------------+
   | launch distributor |  | completion merge  |  |  safety manager   |
   +---+------------+---+  +---^-----------^---+  +------+------------+
       |            |          |           |             | state, flush, configuration
   +---v--------+ +-v----------+-+         |             v (both sub-cores)
   | sub-core 0 +-+  sub-core 1  +---------+
   +--+------+--+ +-+------+-----+
      |      |      |      |
  I-cache 0  |  I-cache 1  |   memory instructions, load writes, retire
          +--v-------------v--+
          |    memory pipe    |<--> memory requests and responses
          +-------------------+
```

One sub-core:

```
            launch  completion        APB4          fault status, irq
               |        ^               |                 ^
         +-----v--------+--+     +------v-----------------+------+
         |  slot manager   |<--->|        safety manager         |
         +--+--------+-----+     +--------------+----------------+
            |        |                          | configuration, rank
   I-cache  |  +-----v------+   +-----------+   |   +----------------+
   <------->+->|   fetch    |-->| scheduler |<--+-->|  scoreboard    |
            |  |  decode    |   | (budgets) |       +----------------+
            |  +------------+   +-----+-----+
            |                         | issue
            |   +---------------------v---------------------+
            |   |  operand collector (8 units, 4 bank ports) |<---> register file
            |   +--+----------+-------------+------------+--+      (4 SECDED banks,
            |      |          |             |            |          scrubber)
            |  +---v---+  +---v---+  +------v-----+  +---v--------+
            |  | INT32 |  |  FMA  |  |   memory   |  | divergence |
            |  | pipe  |  | pipe  |  |    pipe    |  |    unit    |
            |  +---+---+  +---+---+  +--+------+--+  +------------+
            |      |          |         |      ^ memory requests, responses
            |   +--v----------v---------v--+   +--> L1 / shared memory
            +-->|   writeback arbiter      |--> register file, retire trace
                +--------------------------+
```

## Features

- One or two sub-cores. With two, a launch distributor places each CTA whole on the sub-core with room for
  it, the two sub-cores' completions are merged, each sub-core has its own I-cache port, retire trace,
  scheduler and register file, and the memory pipe keeps a queue and a credit per sub-core and partition
  and a load-data buffer per sub-core. Partition states, tags and quotas are shared.
- 32 warp slots owned by four partitions, a two-entry launch queue and a ready bit per partition.
- A 64-bit SIMT instruction set with integer, FP32, packed FP16, dot-product, predicate, branch,
  reconvergence, barrier, load/store and exit instructions (see the Instruction set document).
- A two-stage scheduler with a per-partition budget per 1,024-cycle window, a partition rank used by every
  shared arbiter, slack reclaim and starvation and progress watchdogs. Slack reclaim takes only what
  in-budget work leaves unused: reclaimed instructions have a collector unit, staging places, pool entries
  and load places of their own and yield every shared choice, so a partition with budget 0 leaves the other
  partitions' retire traces unchanged cycle for cycle.
- A 64 KB register file in four banks with (39,32) SECDED, a scrubber, immediate error injection and an
  init sweep after reset, and a predicate file with parity.
- Eight operand collector units with per-partition minimums and a ninth unit for reclaimed work, bank
  arbitration by rank, and staging queues of two places and a reclaim place.
- A 16-lane INT32 pipe (four stages) with a four-byte dot product (`IDP4`), and a 16-lane FMA pipe (five
  stages, five rounding modes, subnormals) with binary32 arithmetic, packed binary16 pairs (`HADD2`,
  `HMUL2`, `HFMA2`, `HMIN2`, `HMAX2`, `F2H2`, `H2F`) and an exact two-element dot product with one
  rounding (`FDOT2`), each lane giving one result per cycle.
- A coalescing memory pipe with a three-instruction queue and a coalescing context per partition, a 64-tag
  outstanding table with quotas, and a load-data buffer of one entry per tag behind an always-ready
  response port.
- A reconvergence stack of 16 entries per warp with parity and subset checks on every mask.
- Partition drain, kill and halt while the other partitions run, and fault reports on lanes of their
  own, so that no partition's faults delay another partition's status and interrupt, an APB4
  register map (Interface, Registers) and a C register header (`include/ksc_regs.h`).

## Using it

The Interface document specifies the ports, the register map and the outcome wherever two requests meet
on one address or resource. The Architecture document describes the design, and each unit has a chapter
of its own. The Verification document is the test plan, and the Design review document is a table of
failing cases, each with its fix and its test. The documents are kept in these files:

| Document | File |
|---|---|
| Architecture | `doc/architecture.rst` |
| Interface, with the register map (Registers) | `doc/interface.rst`, `doc/registers.rst` |
| Instruction set | `doc/isa.rst` |
| Sub-core wrapper, Launch distributor, Slot manager, Fetch and decode, Scoreboard, Partitioned scheduler, Operand collector, Register file, INT32 pipe, Memory pipe, Divergence unit, Writeback arbiter, Safety manager | `doc/units/subcore.rst`, `launch.rst`, `slot.rst`, `fetch.rst`, `scoreboard.rst`, `scheduler.rst`, `collector.rst`, `regfile.rst`, `int_pipe.rst`, `mem_pipe.rst`, `divergence.rst`, `writeback.rst`, `safety.rst` |
| FMA Pipe | `doc/fma_pipe.rst` |
| Verification | `doc/verification.rst` |
| Coverage | `dv/coverage/README.rst` |
| Formal proofs | `doc/formal.rst` |
| Design review | `doc/design_review.rst` |
| Implementation | `doc/implementation.rst` |
| Tools | `tools/README.rst` |

The RTL file list of the core is `rtl/ksc_core.f`, and `include/ksc_regs.h` is the register header for
software. The Implementation document describes synthesis and layout. Synthesis takes the whole core. The
core is too large to route whole on the layout machine, so it is laid out unit by unit (Implementation,
Layout). `make synth` and then `make pnr` run the release layout, which took 98 minutes on 8 cores and
24 GB and needs about 50 GB of free disk under `build/`. Each of 19 units is synthesized alone and laid out whole and at full size, from the one
configuration `syn/config.mk` and the one constraint file `syn/ksc_core.sdc`. These are the nine units of a
sub-core besides the register file, the register file's bank and control block, the five sub-modules of
the memory pipe, the safety manager, the launch distributor and the completion merge. The bank
(`ksc_rf_bank`, with 20 macros) stands for the four identical banks, and `ksc_regfile` only connects them
and the control block (`ksc_rf_ctrl`). The memory pipe's sub-modules carry port budgets generated from the
whole pipe where they join (`syn/budgets`). The tools that run each step, and
everything that names them, are kept in `tools/` and listed in the Tools document.
The FMA testbench takes its expected values from Berkeley SoftFloat through the `softfloatpy` package,
which `.ci/run` installs, and those of `FDOT2` from an exact rational sum (`dv/fma/fp16_ref.py`).

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `ksc_core`, with two sub-cores and with one |
| `make elab` | reads the whole design, with two sub-cores and with one, for latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench and every top-level test, side by side, each top-level test from one build of the testbench |
| `make mutants` | the 52 deliberate test bugs, each on a copy of the tree, and the equivalence proofs of five of them |
| `make coverage` | line, branch and cover-point coverage of the RTL over the top-level tests |
| `make regress SEEDS=N` | the deep random test on seeds 1 to N (from `SEED_FIRST` if given, or on `SEED_LIST`), beyond the 40 seeds of `make test` (not run in CI) |
| `make formal` | the formal proofs of `formal/` and the simulator runs of their properties |
| `make formal-bugs` | the deliberate test bugs of the proofs, each on a copy of the tree, which their properties must catch (not run in CI) |
| `make ci` | lint, elab, test, mutants, coverage and formal side by side on `JOBS` slots (every processor by default), with a pass or fail line and the wall time of each; this is the test command that CI runs |
| `make synth` | synthesis of the full core at 2.5 ns, failing on a negative worst setup slack (not run in CI) |
| `make boundary` | synthesis of each unit alone, failing on a path through a unit that Architecture, Unit boundaries does not list (not run in CI) |
| `make overrun` | the isolation tests and a deep random seed on a copy of the tree with a deliberate budget overrun of one issue, which every run must catch (not run in CI) |
| `make pnr` | the release layout: synthesis, place and route, checks and equivalence proof of each of the 19 units alone, in three jobs at a time, and the gate-level runs of the whole core's netlist, with one line per unit and per run (not run in CI) |
| `make pnr-unit PNR_DESIGN=<unit>` | synthesis, place and route and checks of one unit (not run in CI) |
| `make eq-unit PNR_DESIGN=<unit>` | equivalence of a routed unit with its RTL (not run in CI) |
| `make gl-smoke`, `make gl-reset-x` | the smoke test and a reset from unknown values on the synthesized core (not run in CI) |

## Measured results

Each figure was measured by the make target named beside it, on the fixed seeds of the test suite. The
targets are the figures of the requirements (Targets, and Verification and sign-off), and the depth of the
deep random test is the test plan's (Verification, Deep random tests). Issues per window
are counted exactly from the window field of the retire trace and agree with the `ISSUED`, `RECLAIMED`
and `WINDOW` registers wherever a test reads them.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Two sub-cores: partition 0 issues per window in each sub-core at once, while partitions 1 to 3 run bank-conflicting, divergent and memory-flooding code in both sub-cores against memory that answers in 400 cycles | at least 250 in every window of each sub-core, within 2% of its solo run | 256 in every window of each sub-core, 100% of solo | `make test-top-sc_isolation` |
| The same with all priority levels equal | reported | 255 or more in every window of sub-core 0 (99.6% of solo) and 256 in sub-core 1 | `make test-top-sc_isolation_equal` |
| Two sub-cores: warp instructions per cycle, random ALU and FMA mix, 24 resident warps in each | at least 0.8 in each, 1.6 in all | 0.896 and 0.882, 1.778 in all | `make test-top-sc_throughput` |
| Two sub-cores: memory instructions per cycle from both, one-line loads and stores, memory answering in 1 to 4 cycles | at least 0.45 in all | 0.501 (0.250 from each) | `make test-top-sc_mem_rate` |
| Two sub-cores: scrub visits and loss on the throughput mix | every row of each register file within 65,536 cycles, at most 2% loss | 1,024 of 1,024 latent errors in both register files found within 34,784 cycles; loss -0.12%, within noise | `make test-top-sc_scrub_visit`, `make test-top-sc_scrub_loss` |
| Two sub-cores: verified double-bit and mask-parity injections into each sub-core, to status and `irq_o` | 16 cycles, the other partitions bit-exact | 10 cycles (double bit), 4 (active mask) and 5 (stack entry) in each sub-core, `STATE.fault_subcore` as injected | `make test-top-sc_inject` |
| Two sub-cores: the required corner cases in both sub-cores at once (budget out at the window roll-over, a kill holding collectors in both sub-cores and memory tags, a scrub double error on a row of a partition just killed in each register file, nesting 16 deep with single-thread masks, 32 threads exiting on 32 paths) | reached and checked against the model | all reached and passed | `make test-top-sc_budget_rollover`, `make test-top-sc_kill_holding`, `make test-top-sc_dead_row`, `make test-top-sc_nest16`, `make test-top-sc_exit32` |
| Two sub-cores: launch distribution (a CTA placed while one sub-core's slots of the partition are full, a CTA that fits neither, later warps following their CTA, a kill while both sub-cores' memory queues of the partition are full, a reset with both sub-cores busy) and the review cases DR-19 to DR-24 | the outcome that the Interface document gives | all met | `make test-top-sc_dist_full`, `make test-top-sc_dist_queue`, `make test-top-sc_dist_reject`, `make test-top-sc_dist_follow`, `make test-top-sc_dist_kill_full`, `make test-top-sc_dist_reset`, `make test-top-review_sc_*`, `make test-launch` |
| Two sub-cores: deep random with each sub-core's share of the retires checked | every seed passes, each sub-core at least a quarter | 4 of 4 seeds pass, shares 0.43 to 0.57 | `make test-top-sc_deep_random_501` to `_504` |
| Partition 0 issues per 1,024-cycle window while partitions 1 to 3 flood the core | at least 250 in every window, within 2% of its solo run | 256 in every window of each sub-core, 100% of solo | `make test-top-isolation` |
| The same with all priority levels equal | reported | 256 in every window of each sub-core; with partitions 1 to 3 using their whole budgets 255 or more in sub-core 0 (99.6% of solo) and 256 in sub-core 1 | `make test-top-isolation_equal`, `make test-top-isolation_saturate_equal` |
| Partition 0 issues per window with divergent nests, loops, exits, loads and stores, against nests, exits, bank conflicts and memory floods | at least 250 in every window, within 2% of its solo run | 256 in every window of each sub-core, 100% of solo | `make test-top-isolation_control` |
| The same with all priority levels equal | reported | 256 in every window of each sub-core, 100% of solo | `make test-top-isolation_control_equal` |
| Issues per window of a partition with four memory-flooding and four compute warps, budget 256, while the others flood | at least 250 in every window | 256 in every window of each sub-core | `make test-top-isolation_mixed` |
| Partition 0 with slack reclaim on, partitions 1 to 3 flooding memory and one bank within their budgets | at least 250 in every window | 313 or more in every window of sub-core 0 and 307 or more in sub-core 1 (reclaimed issues included) | `make test-top-isolation_reclaim_mem` |
| Partition 0 (level 0, budget 256) while partitions 1 to 3 (levels 3, 1 and 1, budget 64) reclaim with divergent loops against a 400-cycle memory | at least 250 in every window, within 2% of its solo run | 256 in every window of each sub-core, 100% of solo | `make test-top-isolation_reclaim` |
| Partitions 0 and 1 at budgets of 400 while partition 2 (level 3, budget 32) reclaims beside them | 400 each in every window, as with reclaim off | 400 each in every window of each sub-core; partition 2 reclaimed 21 to 29 per window (one sub-core: 400, 21 to 29) | `make test-top-reclaim_keep`, `make test-top-reclaim_keep_off`, `make test-top-s1-reclaim_keep` |
| Partition 0 (budget 1,024, eight warps of dependent `FFMA`, `IADD`, `FADD`, mixed or `LDG` chains per sub-core) beside partition 1 (budget 0) with slack reclaim off and then on, from the same state | the same issues in every window, as with reclaim off | partition 0's retire trace equal record for record in every case, with two sub-cores and with one (four seeds for `FFMA`); 1,360 and 1,357 `FFMA` issues in windows 2 to 4 of the two sub-cores, partition 1 reclaiming 98 to 144 per window | `make test-top-reclaim_exact_ffma`, `_iadd`, `_fadd`, `_mix`, `_ldg`, `make test-top-s1-reclaim_exact_ffma` and `_142`, `_143`, `_146` |
| The `FFMA` case with partition 1 killed in window 2, at 24 positions of the window, in the same cycle of both runs | partition 0's trace as with reclaim off, the kill finished while partition 0 runs | partition 0's retire trace equal record for record in all 48 cases with two sub-cores and all 24 with one, 930 and 931 issues in windows 2 and 3, KILLING for 24 cycles (16 with one sub-core) in both runs | `make test-top-reclaim_kill_exact`, `make test-top-s1-reclaim_kill_exact` |
| A warp of a partition with collector minimum 0 while idle partitions hold minimums summing to 8 | completes | completes 109 cycles after its launch (107 after the other partitions' work has finished) | `make test-top-cu_min_idle`, `make test-top-cu_min_idle_after` |
| An instruction whose operand read meets a double-bit error | retires with cause fault, the other flushed instructions with cause killed | as required, also for a store whose other operand arrives after the flush | `make test-top-fault_cause`, `make test-top-fault_cause_store` |
| Partition 0 while partitions 1 to 3 keep one bank busy and partition 2's loads return to it | at least 250 in every window, within 2% of its solo run | 256 in every window of each sub-core, 100% of solo; probe load latency 31.3 cycles against 31.2 solo | `make test-top-isolation_bank_load` |
| Memory instructions per cycle, one-line loads and stores, memory answering in 1 to 4 cycles | at least 0.45 with four partitions, 0.25 with one | 0.500 with four partitions, 0.500 with one whose warps run in both sub-cores | `make test-top-mem_issue_rate` |
| Memory responses taken per cycle, memory answering in 1 to 4 cycles, loads of 32 lines | at least 0.9 over 4,096 cycles | 1.000 (the response port is ready in every cycle after reset, asserted in every test) | `make test-top-mem_rate` |
| Control instructions per cycle through the divergence unit, single-pop streams on 32 warps | at least 0.9 | 0.989 while all 32 warps run | `make test-div` |
| Slack reclaim: idle slots taken by partition 0 (budget 128) beside partitions at their full budgets | only idle slots, never past the budget with reclaim off | 193 to 196 slots per window in each sub-core (65 to 67 reclaimed), partitions 1 and 2 at 256 and 128, 128 and no reclaim when off | `make test-top-reclaim` |
| Warp instructions per cycle, random ALU and FMA mix, 24 resident warps | at least 0.8 | 0.868 and 0.873 with 24 warps in each of the two sub-cores, with the new opcodes in a fifth of the mix; 0.874 with one sub-core (`make test-top-s1-throughput`) | `make test-top-throughput` |
| Warp instructions per cycle, random non-divergent mix in which every second FMA-pipe instruction is packed FP16 or `FDOT2` and every second INT-pipe instruction is `IDP4`, 24 resident warps in each sub-core | at least 0.8 in each | 0.885 and 0.859 (half of the body's FMA-pipe instructions packed FP16 or `FDOT2`, half of its INT-pipe instructions `IDP4`) | `make test-top-throughput_packed` |
| Scrub loss on that mix | at most 2% | -0.02%, within noise (0.8847 without scrubbing, 0.8849 with it) | `make test-top-scrub_loss` |
| Deep random regression: four partitions under continuous launches, nests to 16 entries, loops, exits, barriers, memory latencies of 1 to 400 cycles, slack reclaim, kills with memory instructions queued, drains, injections and core resets, checked against the reference model | at least 100,000 retires per seed, 40 seeds in CI | On the present RTL, with exact slack reclaim, the 40 seeds of CI at 40,000 retires pass (`make test`), and `make regress` was not run. On the RTL of commit 3517428 (two sub-cores, the new opcodes, the present scheduler, fault cause and merge): 40 of 40 seeds at 100,000 retires (4,187,211 retires, every seed reaching a stack of 16 and 64 tags, 73 kills and 152 stops that met memory instructions, 3,551 s of processor time). On the RTL of commit eed7308, before those changes: the same 40 seeds (4,213,621 retires). On the RTL before the change of the buffered flags and the new opcodes: seeds 101 to 116 (1,710,490 retires), seeds 201 to 208 with every partition at the top level and slack reclaim on (855,336), seeds 301 to 306 with 12 more events and core resets (671,159) and seeds 401 to 406 with longer kernels (613,951), all passing; in CI the same 40 seeds at 40,000 retires, and seed 1 with one sub-core (`make test-top-s1-deep_random_1`). Release 1.0 with one sub-core passed the same sets | `make test-top`, `make regress SEEDS=40`, `make regress SEED_FIRST=101 SEEDS=16`, `make regress SEED_FIRST=201 SEEDS=8 REGRESS_ARGS="+LEVEL=3 +SLACK=1"`, `make regress SEED_FIRST=301 SEEDS=6 REGRESS_ARGS="+EXTRA_EVENTS=12 +CORE_RESET=1"`, `make regress SEED_FIRST=401 SEEDS=6 REGRESS_ARGS="+BODY_MIN=40 +BODY_MAX=120"` |
| Requests that meet on one address or resource (Interface, Where requests meet): two threads of one store on one word, two partitions on one line, a load behind a store of its warp, a scrub write-back against a load write to the row, two injections into one word back to back, a kill against a taken response, a relaunch behind a held completion, completions of two partitions | the outcome that the Interface document gives | each outcome met at every cycle offset tried, against the reference model | `make test-top-meet_store_word`, `make test-top-meet_store_load`, `make test-top-meet_part_line`, `make test-top-meet_scrub_write`, `make test-top-meet_inject_pair`, `make test-top-meet_kill_response`, `make test-top-meet_slot_relaunch`, `make test-top-meet_done_order` |
| Every instruction on edge operands (overflow, shifts of 32 and more, immediates, FP32 and binary16 specials in every rounding mode, conversions, the `FDOT2` specials), every decode trap, memory wrap, misalignment and a store split over a good and an erroring line, branch and reconvergence targets and start PCs with low bits set, divergence limits, with expected values written from the Instruction set alone | every result as the Instruction set gives it | every result as given, in the RTL and in the reference model (167,394 words and 272 completions in `isa_edges`, the packed FP16, `FDOT2` and `IDP4` rows and their decode traps included) | `make test-top-isa_edges`, `make test-top-isa_rm_unused`, `make test-top-isa_mem_error_split`, `make test-top-isa_open_branch` |
| Each reset alone and in mid-traffic, and a kill, with an access on every input port in the first cycle in which it accepts again; every register and address of the APB map | no transfer taken in reset, the first access after it taken, every register as the register map gives it | all met (three resets, two kills, all 1,024 word addresses) | `make test-top-release_reset`, `make test-top-release_kill`, `make test-top-release_apb` |
| Register file visited by the scrubber | every 65,536 cycles | 142 of 142 latent errors spread over all banks of both register files found and corrected once within 33,708 cycles | `make test-top-scrub_visit` |
| Verified double-bit injection to status and `irq_o`, with the injected bank read in every cycle, at every phase of the reserved slot | 16 cycles | 10 cycles, 14 behind two queued injections | `make test-top-inject_load` |
| Mask-parity injection to status and `irq_o` under the same traffic | 16 cycles | 4 cycles for an active mask, 5 for a verified stack entry | `make test-top-inject_load` |
| Each partition's report latency from its own APB write, with active-mask, verified stack-entry and verified double-bit injections into three or four partitions written back to back, each partition written last in turn, the injected warps in the highest and the lowest slots, and execution faults of another partition in the same cycle | 16 cycles for every partition, the partitions not injected bit-exact | 4 cycles for an active mask, 5 for a stack entry and 10 for a register-file row, for every partition in every round (181 reports) | `make test-top-fault_burst`, `make test-top-fault_burst_swap`, `make test-top-fault_burst_rf`, `make test-top-fault_burst_all`, `make test-top-fault_burst_pops` |
| First fault report of every partition from detection in the divergence unit, with mask-parity errors of all 32 warps, an execution fault and a bad stack entry in one cycle, and with fault streams from three partitions when a fourth partition's fault arises | 16 cycles | 1 cycle to the divergence unit's output for every partition in all 18 runs, and 1 more cycle to status and `irq_o` for events of every partition and source in one cycle (26 sets) | `make test-div`, `make test-safety` |
| Starvation watchdog at a limit of 64 | trips when higher levels hold the issue port | trips in cycle 1,168 with its status bit and interrupt; silent at 64 in the isolation tests | `make test-top-watchdog_starve_64` |
| Line and branch coverage of the RTL | 90% each | 99.1% lines, 99.0% branches, with two sub-cores, the new opcodes and exact slack reclaim | `make coverage` |
| Test-plan cover points | all | 351 of 351 (90 of them on the new opcodes), with 4 more excluded as unreachable, each with its reason | `make coverage` |
| Mutants killed | 30, two waived at most | 52 rows (six drawn on the new lines of the launch distributor, the completion merge and the safety manager's fault intake, and 16 on the lines added for the packed FP16 and dot-product instructions; M32, M34 and M36 follow their lines on the present RTL): 45 killed, 5 proved equivalent (M08, M16, M40, M45, M59), 2 waived (M01, M38; each a reset value overwritten before use) | `make mutants` |
| Formal proofs | all decided, the isolation invariants without a bound | 19 of 19 tasks passed in `make ci` on the present RTL, the longest (`mem_tags:credit`) in 361.1 s beside the other stages: the collector's register region, issue order and rank inheritance, the memory tags' ownership and credits (the credits also per sub-core and partition with two sub-cores), the writeback and the scheduler budget unbounded at full size; the memory held-tag counts and quota unbounded with 8 tags (also with two sub-cores, with tag ownership per sub-core), the collector hand-off unbounded with 4 units and bounded to 8 cycles at full size, the reconvergence mask unbounded with two warps of four-entry stacks, and one cover run | `make formal` |
| Deliberate test bugs of the proofs, one per new or changed property | each caught by its property | With two sub-cores: 41 of 41 caught (9 collector, 8 divergence, 24 memory, B13 and B16 on their present lines) on the RTL before the buffered flags changed; after it, B15, B20 (in a new form), B22 and B24, whose lines changed, and the new B25 were run again and caught. On the present RTL: 17 of 17 collector bugs (FC8 on `DestInRegion` at step 4, FC13 to FC17 new), 3 of 3 writeback bugs and 8 of 8 divergence bugs caught, each failing its own property; the memory bugs were not run again. Release 1.0: 35 of 35 | `make formal-bugs-cu`, `make formal-bugs-wb`, `make formal-bugs-div`, `make formal-bugs` |
| Combinational paths through a unit from an input to an output | only those listed with a reason | none but the four listed APB read paths of the safety manager and the listed port-to-port paths of the launch distributor and the completion merge (Architecture, Unit boundaries) | `make boundary` |
| Worst setup slack of the whole core after synthesis, slow corner | 0 ps at 2.5 ns | 83.6 ps on the present RTL (total negative slack 0; 2,589,173 cells, 456,445 registers, 205 macros; 264 s on four threads). On the RTL of commit 3517428: 55.8 ps; before the new opcodes: 144.6 ps. The memory pipe alone: 182.2 ps on earlier RTL (`make synth-unit UNIT=ksc_mem_pipe`). Release 1.0 with one sub-core: 122.3 ps | `make synth` |
| Gate-level runs of that netlist | pass | on the present RTL, within `make pnr`, the smoke test and a reset from unknown values with every control output known in the 200 cycles after it pass; on the RTL of commit 3517428 also `random_1` (904 retires, 472 in sub-core 0 and 432 in sub-core 1) | `make pnr`, `make gl-smoke`, `make gl-smoke GL_TEST=random_1`, `make gl-reset-x` |
| Release layout of the 19 units, at the slow and fast corners | every net routed, no router violation, no negative setup or hold slack, separate minimum and maximum delays on all ports, each routed netlist proved equal to its RTL | `make synth` then `make pnr` from a clean checkout of commit 0531fe3 (8 cores, 24 GB): all 19 units met every check and were proved equal, in 98 minutes. Least setup slack at WC 31.0 ps (`ksc_mem_table`), least hold slack at BC 5.7 ps (`ksc_fma_pipe`); no design-rule violation, unrouted or open net, or port without delays in any unit; every clock at 2,500 ps in both modes (Implementation, Results, Layout). OpenROAD's own design-rule check (`make pnr-drc-openroad`) was not run on these layouts | `make pnr`, `make pnr-unit`, `make pnr-report`, `make eq-unit` |

The Implementation document gives the layout of each unit, the RTL it was measured on, and what was not
run.

Release 1.0, with one sub-core, passed every check that the requirements ask of a release, on the RTL it was
released with. The present RTL, with two sub-cores by default, the packed FP16 and dot-product instructions
and exact slack reclaim, is not a release. On it, `make synth` and then `make pnr` pass from a clean
checkout (commit 0531fe3, whose RTL, flow and checks the later commits leave unchanged): the core meets
2.5 ns after synthesis, all 19 units are laid out and proved equal to their RTL, and the core's netlist
passes the gate-level smoke test and the reset from unknown values. CI's stages were last run as the rows
above give. `make regress SEEDS=40` and `make boundary` last passed on earlier RTL (commit 3517428 before
exact slack reclaim, and commit 9a74ada for `make boundary`) and were not run again. The regression sets
from seed 101 on and `make overrun` last passed on the RTL before the change of the memory pipe's buffered
flags and the new opcodes, and the memory bugs of `make formal-bugs` were not run on this RTL. CI's time
and some design-rule checks are open
(Known issues). None of these is a missing feature, a known data corruption or a hang.

## Known issues

This is the project's one list of known issues. Each line gives the issue and its reason.

- Layout: the core is laid out unit by unit, and no unit layout times a path between two units laid out
  apart. Every unit takes the core's port budgets of 1,000 ps input delay and 1,000 ps output delay against
  the 2,500 ps clock and its 50 ps uncertainty. On a net between two units, the driving unit's layout lets
  its output reach the pin up to 1,450 ps after the clock edge, while the receiving unit's layout assumes
  that the data arrives at 1,000 ps, so up to 450 ps of the net are timed by neither layout before any wire
  between the units is counted. Only the whole core's synthesis estimate (`make synth`) bounds these paths.
  The exception is the memory pipe's coalescer, tag table and load-data buffer, whose port budgets are
  generated from the whole pipe (`syn/budgets`) so that they add up within the period on the nets that
  join them and on most of their nets toward the tracker and the queues. Eleven of their ports keep the
  core's budgets (Memory pipe, Layout of the sub-modules). No unit layout contains the about 90 cells of
  `ksc_core` and `ksc_subcore` themselves (the reset synchronizer and the 24 release stages, the OR of
  partition activity and the reset gates on the outputs), which only `make synth` and its gate-level runs
  contain, and the eight register-file banks are copies of the one laid-out `ksc_rf_bank`. A layout of the
  whole core stopped in global routing on congestion after 3.6 hours with 44 GB in one process, more than
  the 24 GB of the layout machine (Implementation, Layout), and the whole memory pipe and the whole
  register file have not been laid out, so recovery and removal of the per-unit reset stages after the
  clock tree are not measured either. The tag table needs its router's leftover
  markers mended in place (`PNR_MEND_FLOW_ROUTE=1`, which `syn/syn.mk` sets for it), and its macros moved
  after placement so that their pins lie between the tracks of the layer above
  (`syn/macro_pin_tracks.tcl`). `syn/syn.mk` and `syn/config.mk` route the divergence unit in the same way.
- Two sub-cores, port budgets of the memory pipe's split layout: the budgets generated from the whole pipe
  (`syn/budgets`, Memory pipe, Layout of the sub-modules) add up within 2.5 ns on every net between two
  separately laid-out sub-modules. `take_valid` has the least margin, 43.4 ps, and `tag_buffered` 1,075.3
  ps. The coalescer's look-ahead `ctx_free_next_o` is formed from its registers alone, so no path runs
  from the queues through the coalescer back into the queues. The whole pipe's synthesis meets with 42.3 ps
  (`make synth-unit UNIT=ksc_mem_pipe`, worst path from `mem_in_i` to a queue's credit), but its figure
  moved between 36 and 123 ps over runs of nearly the same RTL, so the margin is small.
- Two sub-cores, launch placement counts slots only. A partition's launcher must keep the rules of
  Interface, Launch distribution: the warps of one CTA back to back, a CTA index not reused while a
  previous CTA with that index and a barrier is resident, registers of every resident warp within the
  region, and no rest of a CTA cut by a kill sent after the kill. A launcher that breaks them can leave a
  CTA waiting at its barrier for ever (review findings DR-20 and DR-21). The testbench's launchers keep
  them, which the review tests check.
- Two sub-cores, memory pipe: the queue arbiter guarantees only that ties alternate. A sub-core whose queue
  of a partition holds only reclaimed instructions ranks below in-budget work and keeps that partition's
  credits there, so the memory unit test saw 1,530 against 518 instructions taken from the two sub-cores
  with every queue flooding. Loads that wait for one sub-core's busy banks keep their tags, which count
  against the partition's shared quota in the other sub-core too (Memory pipe, Limits). The queue pick and
  the coalescer's rule for two ranks are checked by the memory unit testbench's model and assertions, and
  by no proof. `mem_tags:owner2` (7 minutes of processor time) is not run by `make formal`, because CI's
  time on two cores is already past its limit (CI time, below), and `mem_tags:counts2` proves the same
  ownership with 8 tags.
- Two sub-cores, coverage: the coverage build has two sub-cores, so it does not count the one-sub-core
  branches of `ksc_core` and of the shared units, which `make test-top-s1-*` runs without coverage. The
  design cover point of fatal faults in both sub-cores in one cycle is not hit by a top-level test (the
  safety unit testbench makes it), nor is the writeback's side drain of a killed reclaimed entry
  (`SideDrain_C`), whose lines only the writeback unit testbench reaches. `meet_slot_relaunch` runs in the coverage build on seed 82, because
  Verilator's stimulus from seed 81 reaches only two of the three relaunches that it requires. `sc_kill_holding` runs on seed 42 in both simulators, because the stimulus from seed 41, with the new opcodes in the flooding kernels, reaches no kill with a memory instruction of one sub-core in flight; the test fails when a seed does not reach that corner.
- Not run: `make pnr-drc-klayout`, a layout of the whole memory pipe, a layout of the whole core to its
  end (Implementation, Layout), and `make pnr-drc-openroad` on the layouts of the release run of `make pnr`.
  OpenROAD's design-rule check ran to its end on earlier layouts of the present RTL of `ksc_writeback`, `ksc_mem_coalescer` and `ksc_mem_table` (1,042, 1,276 and 828 markers, none found again in its own box), was stopped on that of `ksc_collector` after 478 of its 2,833 boxes were checked again (none of their markers found again), and was not run on the other layouts of the present RTL, nor earlier on
  the final layouts of `ksc_int_pipe` and `ksc_fma_pipe`, and it was stopped unfinished on an earlier
  layout of `ksc_mem_table`. The router of the flow reported no violation on each.
- The binary16 element (`ksc_fma_half.sv`) and the FDOT2 datapath (`ksc_fma_dot.sv`) repeat the FP32
  lane's rounding decision, addend placement and leading-zero count functions and its stage structure at
  their own widths, which the repository's duplicate check reports. A datapath parameterized by format
  would share them.
- The collector's lockstep reclaim testbench (`dv/unit/cu/tb_ksc_cu_reclaim.sv`) repeats the register-file
  and writeback models of the collector testbench, and the writeback's repeats parts of its own unit
  testbench, which the repository's duplicate check reports. A shared model file would serve both. The
  directed drop cases of the collector and writeback testbenches also repeat the wait for a partition to go
  idle and a drive sequence of their own testbench.
- The gate-level run of `random_1` executes 61 instructions of the new opcodes but no `HMUL2`
  (`make gl-smoke GL_TEST=random_1`).
- The deep random test launches until every range that more launches can reach is met, so a seed that can
  never reach one runs on to its cycle watchdog (20 times its retire target plus 200,000 cycles) before it
  fails. The done port's range of a 100-cycle stall is reached only now and then, because the monitor holds
  the port only after the completion that starts a hold, and two of the 40 CI seeds launch about 50,000
  cycles longer for it.
- Design rules: the platform's KLayout deck does not finish on any unit, because its latch-up rule
  (`ACTIVE.LUP.1`) sizes every transistor's active area by 30 um and merges the result, and the deck sets
  its own mode and reads no option that could change that. With the ACTIVE layer left out of a copy it
  finished on `ksc_safety` only, with 677 violations: 536 are M4 and M5 wires on neighbouring tracks that
  run side by side for less than 44 nm (`M4.S.5`, `M5.S.5`) and 14 wire ends near power-grid via pads,
  which the deck counts but the technology rules that the router follows do not hold, and the rest lie
  inside the PDK's cells and via arrays (`make pnr-drc-klayout PNR_DRC_LEAVE_OUT=11/0`,
  Implementation, Design rules by the other checkers). OpenROAD's check found no violation again in its own box on 15 of the
  17 laid-out designs (`make pnr-drc-openroad`), the earlier markers of `ksc_mem_tracker` and
  `ksc_mem_queue` included, but those of `ksc_writeback` and `ksc_mem_tracker` ran on their layouts
  before commit 993f029. On the layouts of `ksc_scheduler` and `ksc_mem_tracker` on that commit it found
  291 and 661 markers and none of them again. On the release 1.0 layout of `ksc_collector` it has not run to its end (3,389 markers, all
  within 0.1 um of a line beyond a tile edge, none checked again in its own box, which would take about
  seven hours), and on its layout of commit 993f029 it was not run, so `ksc_collector` relies on the
  flow's final check alone.
- Timing margins, on commit 3517428 (`make synth` was not run on the present RTL): `make synth` of the whole core meets 2.5 ns with 55.8 ps, from the safety manager's
  `status_q` to sub-core 1's scheduler `elig_q`, and its own layout estimate with only 24.4 ps, from
  `paddr_i` to the safety manager's `static_error_q`. The memory pipe alone meets with 182.2 ps
  (`make synth-unit UNIT=ksc_mem_pipe`, earlier RTL), but that pipe's layout estimate meets by only 2.5 ps,
  from the port `issue_i` to a tracker count. In the whole core's layout estimate, the sections of twelve
  kept modules give a negative slack to a path from a register to the module's output port (the worst,
  `ksc_slot_manager`, -107.3 ps to `slot_info_o`, and `ksc_collector`, -96.8 ps to `cu_busy_o`), which
  each section needs about 100 ps after the clock edge; the netlist's timing of the same paths on to their
  registers meets. Between registers, the sections of the collector and the divergence unit miss by 7.3
  and 3.0 ps (`info_q` to `wait_q`, and `stage_q` to `active_par_q`), the slot manager's misses by 21.6 ps
  from the port `done_ready_i`, and the INT32 pipe's meets by only 6.0 ps. Alone, the layout estimates of
  the memory tracker, the collector, the scheduler, the INT32 and FMA pipes, fetch and the divergence unit
  meet by only 1.1, 4.2, 4.9, 8.9, 6.2, 9.0 and 5.6 ps, and those of the slot manager and the writeback arbiter by 7.4 and 17.6 ps
  (`make synth-unit`). After layout each of these units met with 110.9 ps or more, and on the present RTL with 98.4 ps or more (the scheduler). On the present RTL the collector's own netlist meets with 129.2 ps (toward `mem_in_o`) and its layout estimate with 7.5 ps (from `issue_i` to the region-fault register), and the writeback's with 177.7 and 30.3 ps (`make synth-unit`).
- CI time: the aims are 30 minutes on eight cores and CI's limit of two hours on two cores. On the present
  RTL, `.ci/run` on a clean clone of commit bdd7113 with an empty `HOME` passed with `make ci` taking
  3,053 s (50.9 minutes) on eight cores, while layouts took four to six of the cores (load up to 16), with
  6,337 s of simulator processor time over 172 top-level tests. The eight-core aim was therefore not
  measured on an idle machine, where commit 9b2399e took 1,590 s with 160 tests, and is taken as unmet.
  The two-core aim was not measured on this RTL and is taken as unmet (Implementation, Run time of CI).
  Deep random tests in CI check 40,000 retires a seed, not the 100,000 that the test plan asks of a random
  test, and `make regress SEEDS=40` checks 100,000 a seed on the same seeds outside CI.
- A CI deep random seed is not required to reach a stack of 16 or a kill that meets memory instructions
  on its own, only one of the 40 seeds (Verification, Deep random tests). At 100,000 retires every seed with
  events must meet memory instructions at a kill or halt, and seed 17 missed that with the earlier
  stimulus, so every kill now holds the memory request port until one kill has met them. With
  `make regress REGRESS_ARGS="+LEVEL=3 +SLACK=1"`, seed 5001 held at most 63 memory tags at once on the
  earlier RTL and missed the range of 64. This is counted as a gap of the stimulus. It has not been run
  again, and seeds 201 to 208 with the same arguments each held all 64 tags on this RTL.
- `+EXTRA_EVENTS` of `make regress` adds nothing to a seed whose own arguments turn events off (every fifth
  seed), because the seed's `+EVENTS=0` still holds, so seeds 305 and 405 of the regression sets ran without
  kills, drains or injections.
- The load-write sender of the memory pipe takes the lowest ready tag when the best class has no ready
  load, so a lower class's later tags can wait behind its earlier ones while a better class keeps the
  sender busy. While a load is on its way to a bank with one place left, that bank is not picked again, so
  such a bank takes a load write only every other cycle.
- The memory credits rely on the collector handing every issued memory instruction to the memory pipe
  exactly once, killed ones included. A lost hand-off would keep the partition busy, so a kill could not
  end. Assertions in both units check the count in every test.
- Formal, reduced sizes: the memory pipe's held-tag counts and quota are proved without a bound only with
  8 tags (`mem_tags:counts`). At 64 tags an induction with prefix counts gave no answer within 15 minutes,
  so at full size they are checked only to 16 cycles from reset by `mem_tags:bmc` (871.6 s), which
  `make formal` does not run. The collector's hand-off bookkeeping is proved without a bound only with four
  collector units. With eight units and four partitions the induction step gave no answer within 900 s with
  Bitwuzla or Yices, nor ABC PDR within 600 s, so at full size it is proved to 8 cycles from reset, in
  `make formal`. The reconvergence property is proved without a bound only for two warps with four-entry
  stacks and four lanes. At full size these properties run in the simulator only (Formal proofs).
- `make test-top-watchdog_starve_64` trips the starvation watchdog at 64 only with the starved partition's
  collector minimum at 0. With a minimum of 1 the partition always gets the last free unit, so its count
  never reaches 64. The ports show neither stage-2 candidates nor grants, so the test cannot check the
  count cycle by cycle.
- `make test-top-latent_enable` does not judge verified injections from 9 cycles before the last clear
  write to 7 after it, because the cycle in which the clear-pending flag falls is known there only to a
  couple of cycles.
- The top-level fault tests cannot make two injection reports meet in one cycle, because the APB port
  takes one write every two cycles and the reports follow at fixed delays. A partition's report meets
  another partition's execution fault only by chance, so `make test-top-fault_burst_pops` keeps injecting
  until that has happened at least once and fails if it never does. It runs seed 78 in both simulators.
  Seeds 77, 79 and 80 met none in 60 rounds (2, 3 and 0 execution faults, none in a report's cycle, and
  seed 77 met none in the coverage build either) once a collector minimum reserved units only for a
  partition with work, which moves when the popping warps issue, while each met one within 18 rounds with
  the earlier rule. The per-partition lanes are
  tested with every partition's faults in one cycle only in the unit testbenches (`make test-div`,
  `make test-safety`). The bound of 5 cycles for collector-read reports of the register file is taken from
  its pipeline and is not measured, because the detection cycle is not visible at the ports.
- The window checker places a retire in the latest window whose low eight bits match its window field, so
  it assumes that no instruction retires more than 128 windows after its issue. The longest lag seen was
  10 windows, with a quota of 4 tags and a 400-cycle memory.
- Slack reclaim takes fewer idle slots than before it was made exact. One reclaim unit, one reclaim place
  per staging queue and one reclaim entry per result pool carry all reclaimed work, and a reclaimed
  dispatch waits for a cycle that no in-budget instruction can want. Beside partitions at their full
  budgets, partition 0 reclaimed 65 to 67 slots per window against about 255 before
  (`make test-top-reclaim`). A reclaimed instruction waits as long as in-budget work keeps a resource busy,
  and the dependent instructions of its warp wait with it.
- Slack reclaim, the limits of exactness (Architecture, Partition rank and isolation): a request held until
  it is accepted (I-cache and memory requests) cannot be withdrawn, so while the outside holds ready low
  an in-budget request waits behind a reclaimed one presented first. Completions leave a sub-core in finish
  order, so a warp that finished by reclaimed issues can delay another partition's completion. A partition
  in budget again lends its class to its own older reclaimed instructions, in its collector units and its
  staging places, which then compete as its in-budget work. The exactness rule is stated for a partition
  with budget 0. The register file holds a scrub
  write-back back for a cycle when any write reaches the bank, a reclaimed one included, so after a
  corrected single-bit error an in-budget write can slip a cycle (Writeback arbiter, Limits). A partition
  that issues both classes around a window boundary can change the tag numbers that other partitions get,
  not their timing. The top-level exactness tests use memory and I-cache models that never lower ready and
  no completion inside the compared windows.
- Formal: the scheduler's properties `ReclaimUnitFree`, `RotationOnInBudgetGrants` and
  `InBudgetFlightCounts` and the writeback's fault-cause counts and reclaim-entry properties have no
  deliberate test bug in `make formal-bugs`. Three bugs planted on a private copy of the scheduler each left
  `scheduler:prove` unproved at the intended property (the induction failed) instead of failing from
  reset. The collector's `DropOnlyKilledReclaimed` takes a partition as flushed from its flush until it
  next holds nothing, so a drop of an instruction issued after a flush ended while an older one of that
  partition is still inside would not be caught, and that every drop's credit comes back is proved only as
  a safety property (never more credits than drops). The deliberate test bug FC14 (a reclaim place that
  starts while its partition is flushed) is caught by the proof but not by the collector testbench
  (`make formal-sim-cu`). The collector flow property of a flushed unit takes cause fault as
  well as killed, so it no longer tells a wrongly kept fault from a real one, which only the collector
  testbench's model checks (`make test-cu`). `mem_tags:credit` now takes 10 to 14 minutes, so the default
  limit per proof is 1,500 seconds.
- The divergence unit ranks partition queues strictly and sends a walk through empty stack entries to the
  back of its queue for each entry. Only walk rounds and barrier completions can push its load above one
  instruction per cycle, and while they do, a low-ranked partition's control instructions wait until the
  rank turns (Divergence unit).
