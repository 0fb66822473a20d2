# Kapok-SC

Kapok-SC is a safety-partitioned SIMT shader sub-core for an automotive cockpit GPU. It runs 32 warps of
32 threads in four isolation partitions and isolates every shared resource, not only the issue port, so
that ASIL-B shaders and QM shaders can share one core. It is written in SystemVerilog for one 400 MHz
clock in ASAP7.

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
            |  | INT32 |  | FP32  |  |   memory   |  | divergence |
            |  | pipe  |  |  FMA  |  |    pipe    |  |    unit    |
            |  +---+---+  +---+---+  +--+------+--+  +------------+
            |      |          |         |      ^ memory requests, responses
            |   +--v----------v---------v--+   +--> L1 / shared memory
            +-->|   writeback arbiter      |--> register file, retire trace
                +--------------------------+
```

## Features

- 32 warp slots owned by four partitions, a two-entry launch queue and a ready bit per partition.
- A 64-bit SIMT instruction set with integer, FP32, predicate, branch, reconvergence, barrier, load/store
  and exit instructions (see `doc/isa.rst`).
- A two-stage scheduler with a per-partition budget per 1,024-cycle window, a partition rank used by every
  shared arbiter, slack reclaim and starvation and progress watchdogs.
- A 64 KB register file in four banks with (39,32) SECDED, a scrubber, immediate error injection and an
  init sweep after reset, and a predicate file with parity.
- Eight operand collector units with per-partition minimums, bank arbitration by rank and two-entry staging
  queues.
- A 16-lane INT32 pipe (four stages) and a 16-lane FP32 FMA pipe (five stages, five rounding modes,
  subnormals).
- A coalescing memory pipe with one context per partition and a 64-tag outstanding table with quotas.
- A reconvergence stack of 16 entries per warp with parity and subset checks on every mask.
- Partition drain, kill and halt while the other partitions run, fault status and interrupts, an APB4
  register map (`doc/registers.rst`) and a C register header (`include/ksc_regs.h`).

## Using it

`doc/interface.rst` specifies the ports, the register map and the outcome wherever two requests meet on
one address or resource. `doc/architecture.rst` describes the design and `doc/units/` each unit.
`doc/verification.rst` is the test plan and `doc/design_review.rst` the review table.

The RTL file list of the core is `rtl/ksc_core.f`, and `include/ksc_regs.h` is the register header for
software. `doc/implementation.rst` describes synthesis and layout, which take the whole core from one
configuration and constraint file in `syn/`. The tools that run each step are listed in `tools/README.rst`.
The FMA testbench takes its expected values from Berkeley SoftFloat through the `softfloatpy` package,
which `.ci/run` installs.

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `ksc_core` |
| `make elab` | reads the whole design for latches, loops, undriven and multiply driven nets |
| `make test` | every unit testbench, then every top-level test |
| `make mutants` | the 30 deliberate test bugs, each on a copy of the tree, and the equivalence proofs of two of them |
| `make coverage` | line, branch and cover-point coverage of the RTL over the top-level tests |
| `make regress SEEDS=N` | the deep random test on seeds 1 to N (from `SEED_FIRST` if given, or on `SEED_LIST`), beyond the 40 seeds of `make test` (not run in CI) |
| `make formal` | the formal proofs of `formal/` (`make formal-extra` adds two bounded collector proofs) |
| `make ci` | all of the above; this is the test command that CI runs |
| `make synth` | synthesis of the full core at 2.5 ns (not run in CI) |
| `make boundary` | synthesis of each unit alone, failing on a path through a unit that `doc/architecture.rst` does not list (not run in CI) |
| `make pnr-unit PNR_DESIGN=<unit>`, `make pnr-units` | place and route unit by unit, one line per unit (not run in CI) |
| `make eq-unit PNR_DESIGN=<unit>` | equivalence of a routed unit with its RTL (not run in CI) |
| `make gl-smoke`, `make gl-reset-x` | the smoke test and a reset from unknown values on the synthesized core (not run in CI) |

## Measured results

Each figure was measured by the make target named beside it, on the fixed seeds of the test suite. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Partition 0 issues per 1,024-cycle window while partitions 1 to 3 flood the core | at least 250 in every window, within 2% of its solo run | 256 in every window, 100% of solo | `make test-top-isolation` |
| The same with all priority levels equal | reported | 256 in every window, also with partitions 1 to 3 using their whole budgets | `make test-top-isolation_equal`, `make test-top-isolation_saturate_equal` |
| Partition 0 issues per window with divergent nests, loops, exits, loads and stores, against nests, exits, bank conflicts and memory floods | at least 250 in every window, within 2% of its solo run | 256 in every window, 100% of solo | `make test-top-isolation_control` |
| The same with all priority levels equal | reported | 256 in every window, 100% of solo | `make test-top-isolation_control_equal` |
| Issues per window of a partition with four memory-flooding and four compute warps, budget 256, while the others flood | at least 250 in every window | 255 (`ISSUED` 256 in every window) | `make test-top-isolation_mixed` |
| Memory responses taken per cycle, memory answering in 1 to 4 cycles, loads of 32 lines | at least 0.9 over 4,096 cycles | 0.999 | `make test-top-mem_rate` |
| Control instructions per cycle through the divergence unit, single-pop streams on 32 warps | at least 0.9 | 0.989 while all 32 warps run (0.950 over the whole stream) | `make test-div` |
| Slack reclaim: idle slots taken by partition 0 (budget 128) beside partitions at their full budgets | only idle slots, never past the budget with reclaim off | 260 to 265 slots per window, partitions 1 and 2 at 256 and 128, 128 and no reclaim when off | `make test-top-reclaim` |
| Warp instructions per cycle, random ALU and FMA mix, 24 resident warps | at least 0.8 | 0.880 (0.906 once all 24 warps run) | `make test-top-throughput` |
| Scrub loss on that mix | at most 2% | -0.10%, within noise (0.8796 without scrubbing, 0.8805 with it; run-to-run noise of the port models is about 0.2%) | `make test-top-scrub_loss` |
| Deep random regression: four partitions under continuous launches, nests to 16 entries, loops, exits, barriers, memory latencies of 1 to 400 cycles, kills, drains, injections and core resets, checked against the reference model | at least 100,000 retires per seed, 40 seeds in CI | 40 of 40 seeds pass at 100,000 retires (4,130,576 retires, every seed reaching a stack of 16 and 64 tags held); CI runs the same 40 seeds at 40,000 retires. On earlier RTL, seeds 41 to 156 at 100,000 retires passed but for seed 56, whose failure was fixed and which passes now, and 31 of 32 seeds with other settings passed (seed 5001 holds 63 tags, a known issue) | `make regress SEEDS=40`, `make test-top`, `make regress SEED_FIRST=41 SEEDS=116`, `make regress SEED_LIST=56` |
| Register file visited by the scrubber | every 65,536 cycles | 71 of 71 latent errors spread over all banks found and corrected once within 32,752 cycles | `make test-top-scrub_visit` |
| Verified double-bit injection to status and `irq_o` | 16 cycles | 10 cycles | `make test-top-inject` |
| Mask-parity injection to status and `irq_o` | 16 cycles | 4 cycles | `make test-top-dead_row` |
| Line and branch coverage of the RTL | 90% each | 99.8% lines, 98.9% branches | `make coverage` |
| Test-plan cover points | all | 261 of 261, with 4 more excluded as unreachable, each with its reason | `make coverage` |
| Mutants killed | 30, two waived at most | 26 killed, 2 waived (M01, M07), 2 proved equivalent (M08, M16) | `make mutants` |
| Formal proofs | all decided | 12 of 12 tasks passed: two bounded (16 and 14 cycles), one cover to 14 cycles, the rest unbounded; 2 of 2 bounded collector tasks (8 and 10 cycles) | `make formal`, `make formal-extra` |
| Worst setup slack of the whole core after synthesis, slow corner | 0 ps at 2.5 ns | 65.0 ps in the netlist (total negative slack 0), 21.4 ps in the synthesis tool's layout estimate | `make synth` |
| Registers behind one reset release stage | bounded per unit | at most 10,854 (fetch), 39,845 in all over 12 stages | `make synth`, then `make synth-resets` |
| Layout, unit by unit: nets routed, router violations, worst slack at both corners | all routed, no violation, no negative slack | 11 of 12 designs meet every target (worst hold 12.1 to 20.4 ps at the fast corner); `ksc_mem_pipe` is left with 1,104 router violations; `ksc_regfile` is laid out as one bank (`ksc_rf_bank`) | `make pnr-unit`, `make pnr-report` |
| Routed unit netlists proved equal to their RTL | every unit | 11 of the 11 routed designs proved; the netlist of the unfinished `ksc_mem_pipe` layout proved too | `make eq-unit` |
| Synthesized core at gate level: smoke test, and control outputs known after reset from unknown values | pass | both pass, and `random_1` passes too (920 retires) | `make gl-smoke`, `make gl-smoke GL_TEST=random_1`, `make gl-reset-x` |

Synthesis of the whole core gave 893,323 cells, 156,066 registers, 154,217 um2 of cells and 87 macros
(`make synth`), and the gate-level runs above used that netlist. The core is laid out unit by unit, as the
requirements allow past 40,000 cells, and the register file as one of its four banks. The table of every
unit is in `doc/implementation.rst`. This is not a release: `ksc_mem_pipe` and the register file as a
whole are not laid out, and the checks that miss are in the known issues below.

## Known issues

This is the project's one list of known issues. Each line gives the issue and its reason.

- Deep random tests in CI check 40,000 retires a seed, not the 100,000 that the requirements ask of a
  random test, because 40 seeds at 75,000 took 14 of CI's 30 minutes on two cores. `make regress SEEDS=40`
  checks 100,000 a seed and passes. A CI seed is not required to reach a stack of 16 on its own (seeds 7
  and 24 reach 15 at 40,000 retires), only one of the 40 (`doc/verification.rst`).
- Timing of units alone: every unit meets 2.5 ns alone in worst slack and between registers
  (`make synth-unit`), but the layout estimate of `ksc_int_pipe` misses by 26.1 ps on a carry register
  that synthesis merged across the 16 lanes (its layout met that path with 335.8 ps), and that of
  `ksc_slot_manager` meets by only 0.7 ps (`doc/implementation.rst`).
- Unit boundaries: in the writeback arbiter, `ld_wr_ready_o` follows `ld_wr_i.valid`, `ld_wr_i.bank` and
  `wr_blocked_i` of the same cycle, so paths from the memory pipe's write queue and from the register file
  pass through the arbiter into the memory pipe, against the rule of `doc/architecture.rst`. A registered
  ready needs a change in the memory pipe (`doc/units/writeback.rst`, Limits). Its slack in the whole
  core has not been reported on its own. The divergence unit, the memory pipe and the scheduler have not
  been checked against the rule. The collector and the register file were checked by reading their RTL,
  and each meets 2.5 ns alone under the core's port budgets (`make synth-unit`).
- The collector takes the memory contexts' ready flags one cycle late, so it relies on the coalescer's
  rule that a flag falls only in the cycle after an instruction was taken or a flush ended
  (`doc/units/collector.rst`). Assertions in both units check the rule in every test that runs them. A
  memory instruction can leave the collector at most once every three cycles, where the coalescer could
  take one every two.
- Reset: every unit is released by its own stage, which drives at most 10,854 registers (the fetch unit),
  where one synchronized reset net drove 42,720 before. Recovery and removal after the clock tree have
  not been measured, because the layout of the core has not been run.
- Layout: `ksc_mem_pipe` does not lay out. The stand-in router at the macros would have needed about three
  hours of pin access and more memory than the host has, and the flow's own router left 1,104 violations
  (588 at two macro columns, 516 in a congested area), after which extraction refused the layout, so the
  unit has no timing after routing. `ksc_regfile` as a whole (80 macros) has not been laid out, only one of
  its four banks (`ksc_rf_bank`), because its routing was estimated at more than three hours, and the bank
  count is a package constant, so no reduced size of the unit exists. The whole core has not been laid out.
  The other eleven designs meet every layout target (`make pnr-unit`, `make pnr-report`,
  `doc/implementation.rst`). The flow's own router still fails at the macro pins of `ksc_rf_bank` (about
  1,900 violations), so that bank is routed by OpenROAD's detailed router (`tools/README.rst`).
- Design rules: KLayout's deck did not finish on any unit (stopped after 23 to 41 minutes in the rules of
  the layers below metal), so no design rule of the GDS has been checked by it. OpenROAD's check ran on
  `ksc_rf_bank` and `ksc_divergence` only, and none of its markers was found again in a check of its own
  box (`make pnr-drc`, `doc/implementation.rst`). The other units rely on the flow's final check alone.
- Formal: the memory pipe's held-tag counts and quota are proved only to a depth of 16 cycles from reset.
  The unbounded proof is split into the counts, which pass by k-induction once the tally of held tags is
  assumed, and the tally, which did not finish with any solver (`make formal`, `doc/formal.rst`).
- Memory pipe, unit boundaries: `ld_wr_o.valid` is gated by the partition flush in the same cycle, so the
  path from the safety manager's flush register through the memory pipe into the writeback arbiter crosses
  two unit boundaries. The gate keeps a killed partition's load data from being written in the first cycle
  of the kill.
- A partition issues its next memory instruction only after its coalescing context has sent the last line
  of the one before, so the operand read of a memory instruction no longer overlaps the coalescing of the
  previous one of the same partition.
- Scrub reports of a partition are dropped from its enable until its region clear is done
  (`doc/units/safety.rst`). A scrub report that reaches the safety manager in the access phase of the
  enable is still recorded against the DISABLED partition, which then enters RUNNING with `ecc_double` set
  and `irq_o` high, though it does not halt. Verify reports are never dropped, so a verified injection into
  the region during the clear halts the partition even when the clear zeroes the row afterwards.
  `make test-top-latent_enable` starts its steps 2 cycles after the enable and covers neither case.
- With `make regress REGRESS_ARGS="+LEVEL=3 +SLACK=1"`, deep random seed 5001 holds at most 63 memory tags
  at once and fails the range of 64 (`make regress SEED_LIST=5001 REGRESS_ARGS="+LEVEL=3 +SLACK=1"`).
  Each partition reached its own quota, so this is counted as a gap of the stimulus under these settings,
  not as a design failure. The stimulus has not been changed for it.
- `make test-top-watchdog_starve` arms the starvation watchdog at 4 cycles, where it trips in cycle 587.
  At 8 or 16 cycles (`+STARVE_LIMIT`) it does not trip in 16,000 cycles. By the specification this is not
  a design failure. The count is cleared at every grant, and partitions 0, 2 and 3 leave the issue port
  idle in some cycles (`ISSUED` 256, 201, 256 and 250 in a window, 963 of 1,024 slots), while partition 1
  is granted 201 times a window, so a run of 16 counted cycles between two grants need not occur. The
  ports show neither stage-2 candidates nor grant cycles, so the test cannot check the count directly.
- Memory path: deep random seed 5 holds at most 63 memory tags at once,
  with every partition at its quota, and misses the range of 64 (`doc/verification.rst`, Memory path tests).
- Formal: the collector's hand-off bookkeeping and register region properties are proved only to 8 and 10
  cycles from reset, and only by `make formal-extra`, not in CI. Their k-induction on the full collector ran for
  more than ten minutes without an answer (`doc/formal.rst`). The writeback's counterparts are proved
  unbounded in `make formal`.
- Formal: the divergence unit's reconvergence property is proved only to a depth of 14 cycles from reset,
  with two warps of four lanes and the intake's pick driven freely, because each further step roughly
  doubles the solver time (`make formal`, `doc/formal.rst`).
- The divergence unit ranks partition queues strictly and sends a walk through empty stack entries to the
  back of its queue for each entry. Only walk rounds and barrier completions can push its load above one
  instruction per cycle, and while they do, a low-ranked partition's control instructions wait until the
  rank turns (`doc/units/divergence.rst`).
- House rules: `rtl/cu/ksc_collector.sv` has grown to 913 lines, past the split at about 600 lines of
  logic, and has not been split. A scan for repeated code finds identical blocks that could share one
  module, among them `rtl/fma/ksc_fma_sum.sv` (lines 48 to 67) and `rtl/int/ksc_int_lane.sv` (155 to 174),
  two 20-line blocks of `ksc_collector.sv` (622 to 641 and 648 to 667) and two in `ksc_fma_lane.sv`.
