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
| `make formal` | the formal proofs of `formal/` (`make formal-extra` adds two bounded collector proofs) |
| `make ci` | all of the above; this is the test command that CI runs |
| `make synth` | synthesis of the full core at 2.5 ns (not run in CI) |
| `make pnr` | place and route of the core (not run in CI) |

## Measured results

Each figure was measured by the make target named beside it, on the fixed seeds of the test suite. The
targets are the requirements' figures.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Partition 0 issues per 1,024-cycle window while partitions 1 to 3 flood the core | at least 250 in every window, within 2% of its solo run | 256 in every window, 100% of solo | `make test-top-isolation` |
| The same with all priority levels equal | reported | 256 (254 with partitions 1 to 3 using their whole budgets) | `make test-top-isolation_equal`, `make test-top-isolation_saturate_equal` |
| Warp instructions per cycle, random ALU and FMA mix, 24 resident warps | at least 0.8 | 0.858 (0.903 once all 24 warps run) | `make test-top-throughput` |
| Scrub loss on that mix | at most 2% | 0.27% (0.8807 without scrubbing, 0.8783 with it; run-to-run noise of the port models is about 0.2%) | `make test-top-scrub_loss` |
| Register file visited by the scrubber | every 65,536 cycles | 71 of 71 latent errors spread over all banks found and corrected once within 32,752 cycles | `make test-top-scrub_visit` |
| Verified double-bit injection to status and `irq_o` | 16 cycles | 10 cycles | `make test-top-inject` |
| Mask-parity injection to status and `irq_o` | 16 cycles | 4 cycles | `make test-top-dead_row` |
| Line and branch coverage of the RTL | 90% each | 99.4% lines, 99.0% branches | `make coverage` |
| Test-plan cover points | all | 238 of 238, with 4 more excluded as unreachable, each with its reason | `make coverage` |
| Mutants killed | 30, two waived at most | 26 killed, 2 waived (M01, M07), 2 proved equivalent (M08, M16) | `make mutants` |
| Formal proofs | all decided | 8 of 8 proved, one bounded at 16 cycles | `make formal` |
| Worst setup slack of the whole core after synthesis, slow corner | 0 ps at 2.5 ns | -242 ps in the netlist, 70 ps in the synthesis tool's layout estimate | `make synth` |
| Registers behind one reset release stage | bounded per unit | at most 10,854 (fetch), 39,443 in all over 12 stages | `make synth`, then `make synth-resets` |

Synthesis of the whole core gave 887,549 cells, 155,601 registers, 153,307 um2 of cells and 87 macros
(`make synth`). Layout of the whole core has not been completed, see the known issues and
`doc/implementation.rst`.

## Known issues

This is the project's one list of known issues. Each line gives the issue and its reason.

- Timing: the whole core misses 2.5 ns at the slow corner in the synthesized netlist by 242 ps, and meets
  it with 70 ps in the layout estimate (`make synth`). The ten worst endpoints are all in the memory pipe,
  on two paths that enter it from other units. From the writeback's pool entries through the load-write
  arbitration and `ld_wr_ready_o` into the memory pipe's tracker counts (best figure -242 ps), and from the
  collector's unit state through the memory hand-off `mem_in_o` into the memory pipe's pending counts (best
  figure -215 ps). `doc/implementation.rst` lists them.
- Unit boundaries: the following paths still cross two unit boundaries, against the rule of
  `doc/architecture.rst`. In the writeback arbiter, `ld_wr_ready_o` and `clr_ready_o` follow the request,
  the blocked flags and the flush of the same cycle. In the collector, `rf_rd_req_o` follows
  `rf_rd_blocked_i` and `mem_in_o` follows `mem_ctx_ready_i`, and the issue slot passes through to the
  predicate read, whose data returns in the same cycle. In the safety manager, `pslverr_o` follows
  `inject_busy_i`. The other units have not been checked against the rule.
- Reset: every unit is released by its own stage, which drives at most 10,854 registers (the fetch unit),
  where one synchronized reset net drove 42,720 before. Recovery and removal after the clock tree have
  not been measured, because the layout of the core has not been run.
- Layout: `make pnr` has not produced a clean layout of the core. Global placement of the whole core was
  stopped by the host running out of memory, and on the register-file bank alone the router left 1,056
  violations at the macro pins. Equivalence of a netlist with the RTL and gate-level simulation from
  unknown values have not been run.
- Formal: the memory pipe's held-tag counts and quota are proved only to a depth of 16 cycles from reset,
  because the unbounded proof did not finish (`make formal`, `doc/formal.rst`).
- Formal: the collector's hand-off bookkeeping and register region properties are proved only to 10 cycles
  from reset, and only by `make formal-extra`, not in CI. Their k-induction on the full collector ran for
  more than ten minutes without an answer (`doc/formal.rst`). The writeback's counterparts are proved
  unbounded in `make formal`.
- Memory response port: a response waits in a one-entry buffer until its load data is written, so the port
  takes at most one load line every three cycles.
- A partition whose own memory-flooding warps share it with compute warps falls to about 25 issues per
  window, because collector units stay held by loads waiting for the partition's coalescing context. Other
  partitions are not affected (measured with the isolation test's `+MIXED_ROLES` option).
- The divergence unit resolves one control instruction at a time for all warps, so divergent code of many
  warps queues there.
- Watchdogs and slack reclaim are checked by the scheduler's testbench only, not at the top level.
