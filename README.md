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
| `make pnr-unit PNR_DESIGN=<unit>`, `make pnr-units` | place and route unit by unit, one line per unit (not run in CI) |
| `make eq-unit PNR_DESIGN=<unit>` | equivalence of a routed unit with its RTL (not run in CI) |
| `make gl-smoke`, `make gl-reset-x` | the smoke test and a reset from unknown values on the synthesized core (not run in CI) |

## Measured results

Each figure was measured by the make target named beside it, on the fixed seeds of the test suite. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Partition 0 issues per 1,024-cycle window while partitions 1 to 3 flood the core | at least 250 in every window, within 2% of its solo run | 256 in every window, 100% of solo | `make test-top-isolation` |
| The same with all priority levels equal | reported | 256 (255 with partitions 1 to 3 using their whole budgets, where `ISSUED` shows 256) | `make test-top-isolation_equal`, `make test-top-isolation_saturate_equal` |
| Partition 0 issues per window with divergent nests, loops, exits, loads and stores, against nests, exits, bank conflicts and memory floods | at least 250 in every window, within 2% of its solo run | 256 in every window, 100% of solo | `make test-top-isolation_control` |
| The same with all priority levels equal | reported | 256 in every window, 100% of solo | `make test-top-isolation_control_equal` |
| Issues per window of a partition with four memory-flooding and four compute warps, budget 256, while the others flood | at least 250 in every window | 255 (`ISSUED` 256 in every window) | `make test-top-isolation_mixed` |
| Memory responses taken per cycle, memory answering in 1 to 4 cycles, loads of 32 lines | at least 0.9 over 4,096 cycles | 0.999 | `make test-top-mem_rate` |
| Control instructions per cycle through the divergence unit, single-pop streams on 32 warps | at least 0.9 | 0.989 while all 32 warps run (0.953 over the whole stream) | `make test-div` |
| Slack reclaim: idle slots taken by partition 0 (budget 128) beside partitions at their full budgets | only idle slots, never past the budget with reclaim off | 261 to 263 slots per window, partitions 1 and 2 at 256 and 128, 128 and no reclaim when off | `make test-top-reclaim` |
| Warp instructions per cycle, random ALU and FMA mix, 24 resident warps | at least 0.8 | 0.858 (0.903 once all 24 warps run) | `make test-top-throughput` |
| Scrub loss on that mix | at most 2% | 0.27% (0.8807 without scrubbing, 0.8783 with it; run-to-run noise of the port models is about 0.2%) | `make test-top-scrub_loss` |
| Deep random regression: four partitions under continuous launches, nests to 16 entries, loops, exits, barriers, memory latencies of 1 to 400 cycles, kills, drains, injections and core resets, checked against the reference model | at least 100,000 retires per seed, 40 seeds in CI | 40 of 40 seeds pass at 100,000 retires (4,149,350 retires, every seed reaching a stack of 16, 64 tags held and every quota); CI runs the same 40 seeds at 40,000 retires. Of seeds 41 to 156, 115 pass and seed 56 fails on a known issue | `make regress SEEDS=40`, `make test-top`, `make regress SEED_FIRST=41 SEEDS=116` |
| Register file visited by the scrubber | every 65,536 cycles | 71 of 71 latent errors spread over all banks found and corrected once within 32,752 cycles | `make test-top-scrub_visit` |
| Verified double-bit injection to status and `irq_o` | 16 cycles | 10 cycles | `make test-top-inject` |
| Mask-parity injection to status and `irq_o` | 16 cycles | 4 cycles | `make test-top-dead_row` |
| Line and branch coverage of the RTL | 90% each | 99.8% lines, 98.9% branches | `make coverage` |
| Test-plan cover points | all | 261 of 261, with 4 more excluded as unreachable, each with its reason | `make coverage` |
| Mutants killed | 30, two waived at most | 26 killed, 2 waived (M01, M07), 2 proved equivalent (M08, M16) | `make mutants` |
| Formal proofs | all decided | 12 of 12 tasks passed: two bounded (16 and 14 cycles), one cover to 14 cycles, the rest unbounded; 2 of 2 bounded collector tasks (8 and 10 cycles) | `make formal`, `make formal-extra` |
| Worst setup slack of the whole core after synthesis, slow corner | 0 ps at 2.5 ns | 74 ps in the netlist (total negative slack 0), 71 ps in the synthesis tool's layout estimate | `make synth` |
| Registers behind one reset release stage | bounded per unit | at most 10,854 (fetch), 39,502 in all over 12 stages | `make synth`, then `make synth-resets` |
| Layout of `ksc_scoreboard`, `ksc_scheduler`, `ksc_rf_bank`: nets routed, router violations, worst slack at both corners | all routed, no violation, no negative slack | all routed; 0, 0 and 7 violations; worst hold 20.4, 17.9 and -11.0 ps (`ksc_rf_bank` timed again on its older layout) | `make pnr-unit`, `make pnr-report` |
| Routed unit netlists proved equal to their RTL | every unit | 3 of 3 laid out | `make eq-unit` |
| Synthesized core at gate level: smoke test, and control outputs known after reset from unknown values | pass | both pass, and `random_1` passes too (923 retires) | `make gl-smoke`, `make gl-smoke GL_TEST=random_1`, `make gl-reset-x` |

Synthesis of the whole core gave 904,417 cells, 155,676 registers, 154,737 um2 of cells and 87 macros
(`make synth`, on the RTL of commit 325d643), and the gate-level runs above used that netlist. The core
is laid out unit by unit. The layout and equivalence figures were measured on older RTL (the scoreboard
and scheduler on commit 43989f5, `ksc_rf_bank` on commit 0c40944), and only the three units named have
been laid out so far (`doc/implementation.rst`).

## Known issues

This is the project's one list of known issues. Each line gives the issue and its reason.

- Deep random tests in CI check 40,000 retires a seed, not the 100,000 that the requirements ask of a
  random test, because 40 seeds at 75,000 took 14 of CI's 30 minutes on two cores. `make regress SEEDS=40`
  checks 100,000 a seed and passes. A CI seed is not required to reach a stack of 16 on its own (seeds 7
  and 24 reach 15 at 40,000 retires), only one of the 40 (`doc/verification.rst`).
- CI time: `.ci/run` on a clean clone, restricted to two cores of the development machine, passed in
  32.5 minutes, above the half-hour that CI aims at. The 40 deep random seeds take 11.5 minutes of it, the
  other tests 6, coverage 6 and the proofs 5.5. The make targets run one job per core, so a larger
  machine takes less.
- Timing of units alone: the unit figures of `doc/implementation.rst` were taken before synthesis aimed
  at 88% of the period (`tools/README.rst`). With the aim, `make synth-unit` meets 2.5 ns for
  `ksc_writeback` and `ksc_slot_manager` in worst slack, between registers and by the layout estimate,
  the slot manager's estimate by only 0.7 ps, on a path from `done_ready_i` to the free-slot register.
  `make synth-units` has not been run again for the other units.
- Unit boundaries: in the writeback arbiter, `ld_wr_ready_o` follows `ld_wr_i.valid`, `ld_wr_i.bank` and
  `wr_blocked_i` of the same cycle, so paths from the memory pipe's write queue and from the register file
  pass through the arbiter into the memory pipe, against the rule of `doc/architecture.rst`. A registered
  ready needs a change in the memory pipe (`doc/units/writeback.rst`, Limits). Its slack in the whole
  core has not been reported on its own. The divergence unit, the memory pipe and the scheduler have not
  been checked against the rule. The collector and the register file were checked by reading their RTL, and each meets
  2.5 ns alone under the core's port budgets (`make synth-unit`).
- Whole-core timing: on the RTL with the registered collector and register-file paths, `make synth` misses
  2.5 ns by 56.0 ps (total negative slack -223.9 ps, layout estimate +29.0 ps). Every negative endpoint lies
  in the divergence unit, on its paths from the partition of the stage register through the flush check to
  the exited flags, the family that missed by 33 ps on commit 47563e6. The divergence unit's RTL did not
  change, and commit affa5b5 before the change met with 74.2 ps. Synthesis now reports the clock as loose
  and trades time for area (154,107 against 154,737 um2), and that trade left this path short.
- The collector takes the memory contexts' ready flags one cycle late, so it relies on the coalescer's
  rule that a flag falls only in the cycle after an instruction was taken or a flush ended
  (`doc/units/collector.rst`). Assertions in both units check the rule in every test that runs them. A
  memory instruction can leave the collector at most once every three cycles, where the coalescer could
  take one every two.
- Reset: every unit is released by its own stage, which drives at most 10,854 registers (the fetch unit),
  where one synchronized reset net drove 42,720 before. Recovery and removal after the clock tree have
  not been measured, because the layout of the core has not been run.
- Layout: `ksc_scoreboard` and `ksc_scheduler` meet every layout target (worst hold 20.4 and 17.9 ps at the
  fast corner) on the RTL of commit 43989f5, before the scoreboard's hazard check was registered.
  `ksc_rf_bank` meets every layout target on the RTL of commit affa5b5 (worst hold 17.6 ps at the fast
  corner, no violation by the final check and none confirmed by OpenROAD's) with OpenROAD's detailed router
  standing in at the macros. The flow's own router still leaves about 1,900 violations at the macro pins
  (`tools/README.rst`). KLayout's deck gave no result for `ksc_rf_bank`: it spent 27 minutes on rule
  ACTIVE.W.2 of the cells' active layer and was stopped, as on the earlier layout, so no design rule of
  the GDS has been checked by it. `ksc_collector` meets every layout target on the RTL of commit 234d0d3
  (worst setup 232.0 ps at the slow corner, worst hold 14.9 ps at the fast corner, no violation by the
  final check) and its routed netlist is proved equal to the RTL (`make eq-unit`), but `make pnr-drc` did
  not finish for it, because OpenROAD's check of the whole die was stopped by the out-of-memory killer at
  10 GB, so neither OpenROAD's nor KLayout's count exists. The check now runs in boxes of 40 um
  (`doc/implementation.rst`). The other units, the register file as a whole and the core have not been
  laid out with the present flow (`make pnr-unit`, `make pnr-drc`, `doc/implementation.rst`).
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
- The window checker bounds each issue cycle from the retire trace, so a budget excess of a few issues in
  a single window is missed when it lies within the uncertainty at the window edges (about 25 issues at
  each edge for partition 0 in the isolation tests). The isolation figures use its estimate, which agreed
  with `ISSUED` in every read of those tests except `isolation_saturate_equal` and `isolation_mixed`, where
  it is off by up to three in 5 of 12 and by one in 2 of 8 windows (`doc/verification.rst`).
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
