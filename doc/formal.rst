Formal proofs
=============

``make formal`` proves, with SymbiYosys, a few properties of the blocks where random simulation is most
likely to miss a fault: ordering, exclusive ownership of units and tags, and nothing lost or duplicated.
Each proof has its own folder in ``formal/`` with a ``.sby`` file, a wrapper that instantiates the block with
free inputs, and a property module. Every property also exists as a concurrent assertion, and ``make formal``
runs those in the simulator before it starts the proofs. The outputs go to ``build/formal/``.

Yosys takes only immediate assertions and clocked assertions of one expression, so each property module
holds two forms of the same check. The ``FORMAL`` form is read by Yosys (``read_slang -DFORMAL``), and the
other form, with ``disable iff`` and implications, runs in the simulator. Both forms share the same
reference logic, such as a shadow counter or a tag state table.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 14 22 16 48

   * - Proof
     - Block and size
     - Mode and depth
     - Properties
   * - ``fifo``
     - ``ksc_fifo``, ``Width`` 2, ``Depth`` 1, 3 and 4
     - prove, ABC PDR (unbounded)
     - ``count_o`` equals pushes less pops since the last flush; ``push_ready_o`` and ``pop_valid_o`` follow
       that count; an entry chosen freely at its push leaves at exactly the pop predicted by the entries
       ahead of it, with its data. Together these give nothing lost, nothing duplicated and order kept
   * - ``age_matrix``
     - ``ksc_age_matrix``, ``N`` = 4
     - prove, ABC PDR (unbounded)
     - the relation is irreflexive and antisymmetric, and on allocated entries total and transitive; an
       allocated entry becomes younger than every other; no other pair changes
   * - ``collector``
     - ``ksc_collector``, full size (8 units)
     - prove, k-induction, k = 4
     - a unit is allocated only while free; each issue makes exactly one unit busy, owned by the issuing
       partition; no unit becomes busy without an issue; a unit is released only while busy
   * - ``collector_flow``
     - ``ksc_collector``, full size (8 units, both staging queues)
     - two tasks, BMC from reset: ``handoff_bmc`` 8 cycles, ``region_bmc`` 10 cycles, run by
       ``make formal-extra`` only
     - ``handoff``: per partition, every hand-off (half 0 on ``int_req_o`` or ``fma_req_o``, ``mem_in_o``,
       ``ctrl_in_o``) is of an instruction that was issued and has not left yet, and while
       ``part_busy_o[p]`` is low every issued instruction of *p* has left; a hand-off carries
       ``TRAP_KILLED`` when its partition's flush was set where the collector samples it (one cycle
       before the hand-off on ``mem_in_o`` and ``ctrl_in_o``, two before half 0 on the registered pipe
       ports); a trapped hand-off carries an empty mask; every bank read is made for a partition that has
       an instruction in the collector. ``region``: every bank read lies in its partition's region;
       every hand-off without a trap that writes a register, both halves included, names a row in its
       partition's region; an issue that names a row outside its region pulses ``region_fault_o`` for its
       partition in the next cycle, and no other cycle has a region fault
   * - ``writeback``
     - ``ksc_writeback``, full size (two pools of 4 entries)
     - prove, k-induction, k = 2
     - per partition, every retire is of a result whose half 0 arrived and that has not retired, and
       while ``part_busy_o[p]`` is low every arrived result of *p* has retired or retires in that cycle;
       a retire has cause ``TRAP_KILLED`` when its partition was flushed in the cycle before, in which
       the registered retire was formed; a pool credit goes out exactly with each retire of its pool; a
       scoreboard release and a predicate write come only with a retire of the same slot on the same
       lane, the predicate write only without a trap; every bank write that was not granted to a clear
       or to load data comes with a retire without a trap that writes a register, in whose partition's
       region the row lies, and there are no more such writes than such retires
   * - ``scheduler``
     - ``ksc_scheduler``, full size (32 slots, 1,024-cycle window)
     - prove, k-induction, k = 3
     - at most one warp is granted per cycle; in every window, issues without ``reclaimed`` never exceed the
       window's budget, and every such issue leaves fewer than ``budget`` issues of its partition before it
   * - ``mem_tags``
     - ``ksc_mem_pipe`` (coalescer and table), full size (64 tags, 4 partitions)
     - ownership: prove, k-induction, k = 2. Counts and quota: BMC, 15 cycles
     - a tag is taken only when free; a request is accepted only with a presented tag; ``tag_free_o``
       follows each tag's life, so a tag is freed exactly once, by the response that arrives while it is
       outstanding or, for load data taken into the buffer, by its release from the buffer; ``tags_held_o``
       equals the number of presented, outstanding or buffered tags of the partition and never exceeds
       ``tag_quota``
   * - ``divergence``
     - ``ksc_divergence`` with ``Slots`` = 2 (stack and command storage of two warps), two warps of four
       lanes
     - BMC, 14 cycles, and a cover run of the same depth
     - after a pop that lands on a reconvergence entry, the active mask equals the active mask at the
       ``SSY`` that pushed the entry, less the exited threads; the cover run reaches such a landing, once
       directly and once after passing an empty entry
   * - ``mem_tags:credit``
     - ``ksc_mem_pipe``, full size (32 slots, 4 partitions)
     - prove, k-induction, k = 2
     - for every partition, the free places, the queued instructions and the instructions issued but not yet
       handed over add up to ``MemCredits``, and the queued places run in order from head to tail, through
       issues, hand-offs, takes and flushes; for every bank, the free load-write places and the writes sent and
       not yet returned add up to ``LdWrSlots``, and the sender's registered free check of the bank agrees
       with them

The parameters of ``ksc_mem_pipe``, ``ksc_scheduler`` and ``ksc_collector`` come from ``ksc_pkg`` and cannot be
reduced, so these blocks are proved at full size. Logic that does not reach a property (operand data, load
data, trackers, watchdogs) is removed by Yosys before the proof. ``collector_flow`` and ``writeback`` use Bitwuzla, which
finished the writeback proof in about a minute where Yices took six, and first split wide registers into their bits (``splitcells``), because a packed entry that is read in part
otherwise keeps its data bits in the model.

The collector hand-off and region proofs are bounded. Their k-induction tasks (``collector_flow:handoff``
and ``collector_flow:region``, k = 2, with the supporting invariants of the wrapper) ran for more than ten
minutes on the full collector without an answer, with Yices and with Bitwuzla, and are not part of any
target. The BMC steps of the full collector grow from seconds to minutes (step 9 of ``handoff_bmc`` ran
for more than eight minutes), so the bounded tasks stop at 8 and 10 cycles and run only in
``make formal-extra``, to keep ``make formal`` within CI's time. An instruction issued in the first cycle
after reset reaches the staging queue's output in about seven cycles, so these runs cover the first
instructions through every route, but not a full unit set or a long flush. The properties themselves
run in the collector testbench and in every top-level test.

The memory tag proof has five tasks, and ``make formal`` runs three of them. ``mem_tags:owner`` proves the
ownership properties (taken only when free, accepted only while presented, freed once by its response) by
k-induction with k = 2, so they hold in every reachable state. ``mem_tags:bmc`` checks every property, the
held counts and the quota included, from reset to a depth of 15 cycles. A tag is first taken about seven
cycles after reset, so this bounded run covers roughly the first nine takes and quotas of that size.
``mem_tags:credit`` proves the memory credits. The held counts and the quota are proved to a depth of 15
cycles only, as explained next.

The depth was 16 cycles until the run took 929 seconds with Yices, over the 600-second limit of
``make formal``. The solver time grows about threefold per step from step 13 on. With wide registers split
into their bits (``splitcells``), Yices reached step 15 after 222 seconds and was still in it 195 seconds
later, when it was stopped, so the depth is 15. ABC ``bmc3`` was no faster (88 seconds through step 13,
against 87 for Yices) and Bitwuzla was slower at every step. The front end runs the steps of ``prep``
without its ``check``, which took one to two minutes per call on this model and is run once more by
SymbiYosys. At 15 cycles ``mem_tags:bmc`` passed in 314 and 246 seconds in two runs by ``formal/run.py`` (the
runner of ``make formal``), each beside one other proof on a shared eight-core machine.

An unbounded proof of the counts is split in two, because a single sum over all 64 tags did not finish in
any solver. The property module keeps a ghost count per partition, raised at a take and lowered when the tag
is free again (two cycles after the answering response, or at the release of buffered load data), and the
same count per group of eight tags.

* ``mem_tags:counts`` takes the ownership properties and the tally below as given, and proves that
  ``tags_held_o`` equals the ghost count and that the quota holds, by k-induction with k = 2. It passes in
  one to six minutes.
* ``mem_tags:tally`` proves, on the property module alone with its inputs free except for the order of a
  tag's life, that the ghost count of each group equals the group's held tags and that the groups add up to
  the ghost count. It does not finish. With groups of eight tags the induction step gave no answer within
  400 seconds with Yices or Boolector, nor within two minutes with Bitwuzla, and ABC PDR did not converge
  within 400 seconds. Yices gave no answer within 400 seconds with groups of two either.

Neither task is part of ``make formal``, because ``mem_tags:counts`` is only as strong as the tally it
assumes. You can run them with ``python3 formal/run.py --build build/formal mem_tags:counts
mem_tags:tally``.

The divergence proof runs the unit with its ``Slots`` parameter at 2, which sizes the stack RAM and the
command store for two warps (32 stack entries, so the RAM is built from flops), and drives two warps whose
launch masks use four lanes. The per-warp state of the other 30 warps is constant and removed by Yosys. The
intake's pick and command outputs are cut and driven freely, so any of the two warps can be picked with any
control instruction in any cycle, as long as the warp is not in the resolve stage. A warp can therefore run
an instruction every two cycles. ``divergence:reach`` shows that a pop lands on a reconvergence entry at
cycle 6 and that a pop which passes an empty entry first lands on one at cycle 12, so the bounded run
covers both. ``divergence:bmc`` stops at 14 cycles because each further step roughly doubles the solver
time (step 13 alone took about two minutes). The same property runs in the simulator over the whole unit
testbench at full size.

Environment
-----------

Every wrapper holds reset low in the first cycle and high after it. The other assumptions are the
contracts of the neighbouring units.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
   * - ``collector``
     - ``issue_i.valid`` only while some unit is free, as the scheduler guarantees
   * - ``collector_flow``
     - ``issue_i.valid`` only while some unit is free; the region of a partition changes only after a
       cycle in which its ``part_busy_o`` was low and it made no issue, because ``REGION`` can be written
       only while the partition is DISABLED
   * - ``writeback``
     - on each pipe, half 1 comes in the cycle after half 0 with the same ``meta`` and at no other time;
       half 0 comes only while fewer than four results of that pool are held, as the collector's credit
       count ensures; a result without a trap that writes a register names a row in its partition's
       region, which ``collector_flow`` proves for the collector's hand-off; the region of a partition
       changes only after a cycle in which it had no result in the pools and none arrived
   * - ``mem_tags``
     - ``tag_quota`` of every partition is constant after reset, because quotas change only while a
       partition is disabled
   * - ``mem_tags``
     - ``mem_in_i.valid`` only while ``ctx_ready_o`` of its partition is high
   * - ``divergence``
     - a picked warp is one of the two warps and is neither in the resolve stage nor being launched, as the
       intake guarantees by holding one control instruction per warp; a launch does not hit the warp in the
       resolve stage
   * - ``divergence``
     - picked instructions are ``SSY``, ``BRA``, ``SYNC``, ``EXIT`` or ``BAR`` without an arriving trap, because
       the others and traps retire without touching a mask
   * - ``mem_tags:credit``
     - a memory issue only while ``mem_credit_o`` of its partition is not zero, and only for a warp with no
       waiting operands or of the same partition; ``mem_in_i`` only for a warp with an issued instruction
       waiting, of the warp's partition
   * - all others
     - none; every input is free in every cycle

Memory responses in ``mem_tags`` carry any tag at any time, and partition flushes are free, so stale,
unknown and duplicate responses are all covered.

Three abstractions are used, and all can only add behaviour, so a proof holds for the real design. In
``mem_tags``, the lanes gathered into a line by each context (``ctx_lanes``) and the alignment result
(``gen_misaligned``) of the coalescer are cut and driven with free values in every cycle. In ``mem_tags:counts``, the
ownership invariants are assumed, and they are proved separately by ``mem_tags:owner``. In ``divergence``,
the pick and command of the intake are cut as described above.

The property modules also assert supporting invariants that make induction succeed, such as the window position
equal to the cycle count since reset, the latched budget equal to the guide's rule, and the table's tag
states equal to the shadow states. These are proved with the properties and run in the simulator too.

Simulator runs
--------------

.. list-table::
   :header-rows: 1

   * - Proof
     - Simulator run
     - Concurrent assertions
   * - ``fifo``
     - ``formal/fifo/tb_ksc_fifo_formal.sv``, 20,000 random cycles at depths 3 and 4
     - ``CountMatches``, ``ReadyWhenNotFull``, ``ValidWhenNotEmpty``, ``TrackedInside``,
       ``TrackedLeavesInOrder``
   * - ``age_matrix``
     - ``formal/age_matrix/tb_ksc_age_matrix_formal.sv``, 20,000 random cycles
     - ``OrderIrreflexive``, ``OrderAntisymmetric``, ``OrderTotal``, ``OrderTransitive``, ``NewestYoungest``,
       ``OthersUnchanged``; in the RTL, ``Antisymmetric`` of ``ksc_age_matrix``
   * - ``collector``
     - bound into ``tb_ksc_collector``
     - ``AllocOnlyFree``, ``OneUnitPerIssue``, ``NoUnitWithoutIssue``; in the RTL, ``ReleaseOnlyBusy_A``
   * - ``collector_flow``
     - bound into ``tb_ksc_collector``, and into every top-level test through ``dv/tb/tb.f``
     - ``LeaveOnlyInside``, ``NoneLostWhenIdle``, ``KilledWhenFlushed``, ``TrappedLeavesEmpty``,
       ``DestInRegion``, ``ReadInRegion``, ``RegionFaultFollowsIssue``, ``NoRegionFaultOtherwise``
   * - ``writeback``
     - bound into ``tb_ksc_writeback`` without the region check, because that bench has no regions, and
       with the core's partition configuration into every top-level test through ``dv/tb/tb.f``
     - ``RetireOnlyPending``, ``NoneLostWhenIdle``, ``KilledWhenFlushed``, ``CreditWithRetire``,
       ``ReleaseWithRetire``, ``PredWriteWithCleanRetire``, ``ResultWriteInRegion``
   * - ``scheduler``
     - bound into ``tb_ksc_scheduler``
     - ``BudgetPerWindow``, ``InBudgetIssueUnderBudget``, ``OneIssuePerCycle``, ``WindowFromReset``,
       ``WindowCountsMatch``, ``WindowBudgetLatched``, ``InBudgetFlagSound``; in the RTL,
       ``OneGrantPerCycle`` and ``BudgetNotExceeded``
   * - ``mem_tags``
     - bound into ``tb_ksc_mem_pipe``
     - ``NoTagTakenTwice``, ``AcceptedTagPresented``, ``FreedOnceByResponse``, ``HeldCountsTags``,
       ``QuotaNeverExceeded``, ``NoTagBeforeIdle``, ``OnePresentedTag``, ``AnswerInResponseStage``,
       ``HeldFollowsTakesAndFrees``, ``TallyCountsTags``; in the RTL, ``TakeOnlyFree``, ``TakeFreeTag``,
       ``QuotaKept`` and ``HeldMatchesTags``
   * - ``mem_tags:credit``
     - bound into ``tb_ksc_mem_pipe``
     - ``CreditsNeverLost``, ``MemIssueWithinCredit``, ``FlushReturnsCredit``, ``PlaceFreeFollowsPlaces``; in
       the RTL, ``CreditConserved``, ``IssueHasCredit``, ``HandOffToFreeContext`` and ``PlaceFreeMatchesCount``

   * - ``divergence``
     - bound into ``tb_ksc_divergence`` at full size (``make formal-sim-div``)
     - ``ReconvergenceMask``; in the RTL, ``ReconvergedMask``, ``OneControlPerWarp`` and
       ``StagesDifferentWarps``

The bound runs use the unit testbenches unchanged, with a ``bind`` file added to the file list, so their
stimulus keeps to every unit contract. ``make formal-sim`` runs the unit testbenches only. The top-level
binds run with every top-level test of ``make test``.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Action
   * - ``make formal``
     - runs every simulator run, then every proof, and prints a table of proof, mode, depth, result and
       time; it fails when a run fails or a proof fails, times out or ends undecided
   * - ``make formal-sim``
     - runs the simulator runs only
   * - ``make formal-extra``
     - runs the bounded ``collector_flow`` tasks, which are not part of ``make formal``
   * - ``make formal-proofs``
     - runs the proofs only; ``FORMAL_TIMEOUT`` sets the limit per proof in seconds (600) and
       ``FORMAL_JOBS`` the number of proofs run at once (every core of the machine)

On two cores ``make formal`` took about six minutes before ``writeback`` was added, most of it in
``divergence:bmc`` and the memory tag proofs. ``writeback:prove`` took about a minute on an eight-core
machine shared with other runs, and the total on two cores has not been measured since.

Each proof writes its log to ``build/formal/<proof>/<task>.log`` and its SymbiYosys folder beside it. A
counterexample is in ``engine_0/trace.vcd`` of that folder. An induction failure (``UNKNOWN``) is not a
pass: the trace in ``engine_0/trace_induct.vcd`` starts from a state that may be unreachable, and it shows
which invariant is missing. The ``bmc`` tasks of ``collector`` and ``scheduler`` then look for a real
counterexample from reset (``python3 formal/run.py --build build/formal scheduler:bmc``).

Limits
------

* The RTL's own assertions are not part of the proofs, because Yosys does not take their implications.
  The proofs read the RTL with ``SYNTHESIS`` defined, which removes them.
* No progress or liveness property is proved: not that a FIFO entry or a tag is eventually freed, nor that
  a partition is eventually granted.
* The FIFO is proved at a data width of 2 only and the age matrix at ``N`` = 4 only. The scheduler's
  32-entry age matrix is proved antisymmetric as a supporting invariant, which is what the single grant needs.
* The collector ownership proof covers unit allocation and release only. ``collector_flow`` adds the
  hand-off bookkeeping and the region, but not operand data or hand-off order.
* "Exactly once" is proved as two safety properties per partition: an instruction never leaves (or
  retires) more often than it was issued (or arrived), and none is missing while the unit reports the
  partition idle. That an instruction eventually leaves is not proved. The counts do not tell apart two
  instructions of one partition, so a swap of two of them is not caught, and a flush that starts while an
  instruction waits is checked only in the cycle in which it leaves.
* ``collector_flow`` is bounded to 8 (hand-off) and 10 (region) cycles from reset and is not run by
  ``make formal``.
* The pipes between the collector and the writeback, the memory pipe and the divergence unit are in no
  proof, so the hand-off and the retire are proved separately. The memory pipe's and the divergence
  unit's retires, load writes and launch clears are not covered by the region proofs. The scheduler proof covers the budget and single grant only, not eligibility, the
  collector rule, the rank or the watchdogs.
* In the memory proof the held counts and the quota are bounded to 15 cycles from reset. It does not
  cover a quota that changes while tags are held, the data path or request contents, and the orphan marks
  are covered only as far as they free tags.
* The divergence proof is bounded to 14 cycles from reset, with two warps of four lanes, and covers the
  reconvergence property only. The rank pick, the queues and the command store are not part of it, and the
  assumption that a picked warp is not in the resolve stage is checked only by the RTL assertion
  ``StagesDifferentWarps`` in simulation.
* The credit proof assumes that the scheduler issues a memory instruction only with a credit, that a warp
  keeps its partition while it waits for operands, and that operands arrive only for an issued instruction.
  The scheduler's side is checked by its testbench (``make test-sched``), not proved.
* The FIFO shadow treats a push in a flush cycle as dropped with the rest, as ``ksc_fifo`` does, although
  ``push_ready_o`` may be high in that cycle.
