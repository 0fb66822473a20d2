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
     - ``ksc_collector``, full size (8 ordinary units and the reclaim unit, 4 partitions)
     - three tasks, k-induction: ``prove`` with k = 4, ``order`` and ``rank`` with k = 2
     - ``prove``: a unit is allocated only while free; each issue makes exactly one unit busy, owned by the
       issuing partition; no unit becomes busy without an issue; a unit is released only while busy; a
       reclaimed issue is allocated the reclaim unit and an in-budget issue an ordinary unit.
       ``order``: no unit is granted a bank read or hands off on any route while an older unit of its warp
       has a read that is unrequested or in flight. ``rank``: for every two busy units, the order used by
       the bank read arbiters and by every route (``beats``) is the inherited key, then age. The inherited
       key of a unit is ``rank_key`` of the rank one cycle before, with the reclaimed bit cleared when, one
       cycle before, a younger busy unit of its warp, or a younger memory unit of its partition while it
       is a memory unit too, was not reclaimed. Age is the issue order kept by the property module
   * - ``collector_flow``
     - ``ksc_collector``, both staging queues. ``region`` and ``handoff_bmc`` at full size (8 ordinary
       units and the reclaim unit, 4 partitions), ``handoff`` with ``Units`` = 4 and the reclaim unit
     - three tasks: ``region`` and ``handoff``, k-induction with k = 2; ``handoff_bmc``, BMC from reset,
       8 cycles
     - ``handoff``: per partition, every hand-off (half 0 on ``int_req_o`` or ``fma_req_o``, a drop on
       ``int_drop_o`` or ``fma_drop_o``, ``mem_in_o``, ``ctrl_in_o``) is of an instruction that was issued
       and has not left yet, and while ``part_busy_o[p]`` is low every issued instruction of *p* has left;
       a hand-off carries
       ``TRAP_KILLED`` or ``TRAP_FAULT`` when its partition's flush was set where the collector samples it (one cycle
       before the hand-off on ``mem_in_o`` and ``ctrl_in_o``, two before half 0 or a drop on the registered
       ports); a trapped hand-off carries an empty mask; every bank read is made for a partition that has
       an instruction in the collector; a reclaimed half 0 never leaves when its partition's flush was set
       two cycles before, in the cycle it started; a drop carries a reclaimed instruction with
       ``TRAP_KILLED`` or ``TRAP_FAULT`` of a partition whose flush, as the collector samples it, was set
       since the partition last held nothing. ``region``: every bank read lies in its partition's region;
       every hand-off without a trap that writes a register, both halves included, names a row in its
       partition's region; an issue that names a row outside its region pulses ``region_fault_o`` for its
       partition in the next cycle, and no other cycle has a region fault. Both: reclaimed instructions are
       held only in the reclaim unit and the reclaim places of the staging queues, and in-budget ones only
       in the other units and places; the reclaim place of a partition out of budget starts half 0 only
       while no ordinary place of its queue is valid and no in-budget instruction is pushed into the
       queue, and that of a partition in budget again only while every valid ordinary place holds an
       entry of a worse-ranked partition (a smaller ``rank_key``)
   * - ``writeback``
     - ``ksc_writeback``, full size (two pools of five ordinary entries, one reclaim entry and one drop
       entry)
     - prove, k-induction, k = 2
     - per partition, every retire is of a result whose half 0 arrived, or of a drop, that has not
       retired, and while ``part_busy_o[p]`` is low every arrived result and drop of *p* has retired or
       retires in that cycle;
       a retire has cause ``TRAP_KILLED`` or ``TRAP_FAULT`` when its partition was flushed in the cycle
       before, in which the registered retire was formed; no more results of a partition retire with
       ``TRAP_FAULT`` than arrived with it, and while ``part_busy_o[p]`` is low every one that arrived with
       it has retired with it; a pool credit of exactly one kind goes out with each retire of its pool,
       the ordinary kind exactly for a retire without ``reclaimed``; a drop credit goes out only for a
       drop of that pool and partition whose credit has not gone out, with cause ``TRAP_KILLED`` or
       ``TRAP_FAULT``, and while ``part_busy_o[p]`` is low no drop of *p* waits for its credit; a drop
       finds the drop entry of its pool free; the drop entry is never offered or granted a bank write;
       every occupied pool entry
       holds a result of its own kind (a reclaim or drop entry only one with ``meta.reclaimed``); each
       held count of the collector, the drop count included, matches the entries of that kind in use
       plus the credit on its way,
       and each bank's reclaim load place holds only a write with ``own_reclaimed``; a
       scoreboard release and a predicate write come only with a retire of the same slot on the same
       lane, the predicate write only without a trap; every bank write that was not granted to a clear
       or to load data comes with a retire without a trap that writes a register, in whose partition's
       region the row lies, and there are no more such writes than such retires
   * - ``scheduler``
     - ``ksc_scheduler``, full size (32 slots, 1,024-cycle window)
     - prove, k-induction, k = 3
     - at most one warp is granted per cycle; in every window, issues without ``reclaimed`` never exceed the
       window's budget, and every such issue leaves fewer than ``budget`` issues of its partition before it;
       a reclaimed grant comes only in a cycle in which no live in-budget partition has demand, while
       ``cu_reclaim_busy_i`` is low and ``issue_o`` is not reclaimed, and a reclaimed issue finds
       ``cu_reclaim_busy_i`` low; the rotating pointer of the rank moves only on in-budget grants; the INT
       and FMA pipe counts equal the in-budget issues less the in-budget retires of each pipe
   * - ``mem_tags``
     - ``ksc_mem_pipe`` (coalescer, table and sender). Ownership at full size (64 tags, 4 partitions),
       counts and quota with ``Tags`` = 8 and 4 partitions
     - prove, k-induction, k = 2, for both sizes
     - a tag is taken only when free; a request is accepted only with a presented tag; ``tag_free_o``
       follows each tag's life, so a tag is freed exactly once, by the response that arrives while it is
       outstanding or, for load data taken into the buffer, by its release from the buffer; ``tags_held_o``
       equals the number of presented, outstanding or buffered tags of the partition and never exceeds
       ``tag_quota``
   * - ``divergence``
     - ``ksc_divergence`` with ``Slots`` = 2 and ``Depth`` = 4 (stack and command storage of two warps,
       four stack entries each), two warps of four lanes
     - prove, k-induction, k = 2, and a cover run of 20 cycles
     - after a pop that lands on a reconvergence entry, the active mask equals the active mask at the
       ``SSY`` that pushed the entry, less the exited threads. The cover run reaches such a landing
       directly, after passing an empty entry, and on the bottom entry of a stack that was full
   * - ``mem_tags:credit``
     - ``ksc_mem_pipe``, full size (32 slots, 4 partitions)
     - prove, k-induction, k = 2
     - for every partition, the free places, the queued instructions and the instructions issued but not yet
       handed over add up to ``MemCredits``, and the queued places run in order from head to tail, through
       issues, hand-offs, takes and flushes; for every bank, the free ordinary load-write places and the
       writes sent to them and not yet returned add up to ``LdWrSlots``, the reclaim place is either free
       or holds one write, a write on its way finds a place of its kind, and every tag accepted by the
       memory holds a copy of its own reclaimed bit that agrees with the table and a copy of its bank's
       place of its kind that agrees with the bank
   * - ``mem_tags:counts2``
     - ``ksc_mem_pipe`` with ``SubCores`` = 2 (two trackers and two senders), ``Tags`` = 8, 4 partitions
     - prove, k-induction, k = 2
     - every property of ``mem_tags:counts``, with a release from each sub-core's sender in one cycle; and,
       per tag, the sub-core that took it: it stays the same while the tag is held, the table and the
       response stage hold it, load data is written only into that sub-core's buffer, the tag is released
       only by that sub-core's sender, and a store or error response is counted only by that sub-core's
       tracker
   * - ``mem_tags:credit2``
     - ``ksc_mem_pipe`` with ``SubCores`` = 2, full size
     - prove, k-induction, k = 2
     - the properties of ``mem_tags:credit`` for each of the eight pairs of sub-core and partition and for
       each bank of each sub-core; in addition a sender's pick is a buffered tag of its own sub-core, and
       each sender's copy of the place count of every accepted tag agrees with that sender's bank

The parameters of ``ksc_scheduler`` come from ``ksc_pkg`` and cannot be reduced, so it is proved at full
size. ``ksc_mem_pipe`` takes the number of tags as its parameter ``Tags`` (``NumMemTags`` = 64 by default),
which ``mem_tags:counts`` and ``mem_tags:counts2`` set to 8, and the number of sub-cores as ``SubCores``
(1 by default), which the tasks ending in 2 set to 2. Its other sizes come from ``ksc_pkg``. Logic that does not reach a property (operand data, load
data, trackers, watchdogs) is removed by Yosys before the proof. ``collector_flow`` and ``writeback`` use Bitwuzla, which
finished the writeback proof in about a minute where Yices took six, and first split wide registers into their bits (``splitcells``), because a packed entry that is read in part
otherwise keeps its data bits in the model.

``ksc_collector`` and its modules take the number of collector units (``Units``) and of partitions
(``Parts``) as parameters, with ``NumCu`` (8) and ``NumParts`` (4) as defaults, so the core is built as
before. The wrappers pass the values on from ``read_slang -G`` and assume that every issue names a
partition below ``Parts``. Every collector task runs at full size except ``collector_flow:handoff``,
which runs with four ordinary units, the reclaim unit and four partitions.

The collector proofs need the supporting invariants below. Each is proved in the tasks that use it and
runs in the simulator as a concurrent assertion of the property module, like the properties.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Invariant
     - Tasks
     - Holds in every cycle
   * - ``AgeIsIssueOrder``
     - ``order``, ``rank``
     - the collector's age matrix equals the issue order kept by the property module
   * - ``OwnerIsPartition``, ``OwnerMatchesUnit``
     - ``rank``, ``handoff``, ``region``
     - the registered owner of a busy unit is the partition of its instruction
   * - ``KeysFollowRank``
     - ``rank``
     - the own key of a busy unit is ``rank_key`` of the rank one cycle before, and its lent bit equals the
       one the property module works out
   * - ``AgeOrderTotal``
     - ``handoff``, ``region``
     - the age matrix orders the busy units strictly and totally, so every route with a request picks a
       unit
   * - ``PartitionInRange``
     - ``handoff``, ``region``
     - every held instruction names a partition below ``Parts``
   * - ``HeldMatchesInside``
     - ``handoff``
     - per partition, the count of issued instructions that have not left equals the instructions in the
       busy units, the control register, the staging entries, the output registers and the drop
       registers of the staging queues, an entry whose half 0 is in the output register counted once
   * - ``FlushCopiesAgree``
     - ``handoff``
     - the flush delayed by the property module equals the collector's registered flush, and the flush copy
       of every busy unit equals that of its partition
   * - ``ControlFreesUnit``
     - ``handoff``
     - while the control register holds an instruction, some unit is free
   * - ``StagingHalvesPaired``
     - ``handoff``, ``region``
     - the place index of a staging queue names one of its three places, and the queue forms half 1
       exactly while its output register holds half 0, of a valid entry of the same partition
   * - ``StagingHalfKilled``, ``StagingHalfMasked``
     - ``handoff``
     - a half 0 in an output register carries ``TRAP_KILLED`` or ``TRAP_FAULT`` when its partition's flush
       was set two cycles before, and a trapped half there has an empty mask
   * - ``KilledUnitSawFlush``
     - ``handoff``
     - every busy unit marked killed belongs to a partition whose flush was set since the partition last
       held nothing, the condition that ``DropOnlyKilledReclaimed`` checks on a drop
   * - ``HeldRowsInRegion``
     - ``region``
     - every row that a busy unit has still to read, and every destination row of an instruction without a
       trap in a unit, the control register, a staging entry or an output register, lies in its
       partition's region. A unit in the cycle after a failed region check is the exception
   * - ``RegionHeldInUse``
     - ``handoff``, ``region``
     - a partition that holds an instruction was in use in the cycle before, so the region assumption
       covers the start state of the induction. It reads the wrapper's own register and is checked in the
       proofs only

The hand-off induction does not close at full size. Before the invariants above, the k-induction tasks of
both properties gave no answer within ten minutes on the full collector, with Yices and with Bitwuzla, and
only bounded runs of 8 and 10 cycles were kept, outside ``make formal``. With the invariants,
``collector_flow:region`` passes at full size. ``collector_flow:handoff_full`` (eight units, four
partitions, k = 2) passed its base case within seconds, but the last step of its induction gave no
answer before the 900-second limit of ``formal/run.py`` stopped it, with Bitwuzla in a first run and with
Yices in a second. A third run with Bitwuzla (``--timeout 900``, beside two other tasks) passed its base
case in 2 seconds and timed out in the same step. ABC PDR on the same model did not converge within
600 seconds. With eight units and two partitions (``collector_flow:handoff_parts2``) it passed in 206,
161 and 226 seconds in three runs, too long for ``make formal``. With six units and four partitions the induction step gave no answer within about
100 seconds, when it was stopped. With four units and four partitions it passed in under a minute. These
runs were made before the reclaim unit was added. With four ordinary units, the reclaim unit and four
partitions it passes in about two minutes, so ``make formal`` runs it at that size.

In ``make formal`` the hand-off properties are therefore proved without a bound for four ordinary units
and the reclaim unit. The unit logic is the same for every unit, but a fault that needs more than four
busy ordinary units (such as a count that is too narrow) is outside that proof, and ``handoff_parts2`` covers eight units only with two
partitions. ``make formal`` also runs ``collector_flow:handoff_bmc``, which checks the
hand-off properties at full size from reset to 8 cycles. An instruction issued in the first cycle after
reset reaches the staging queue's output in about seven cycles, so this bounded run covers the first
instructions through every route, but not a full unit set or a long flush. The properties also run at full
size in the collector testbench and in every top-level test. ``collector_flow:region_bmc`` (10 cycles) is
in no target and serves to find a counterexample from reset when the region induction fails.

The collector tasks of ``make formal`` took the times below through ``formal/run.py`` (the runner of
``make formal``) in four runs on the shared eight-core machine. In the first two, two tasks were run at
once, and together they took 188 and 151 seconds of task time, about 100 seconds from start to end in
each run. The last two were whole runs of ``make formal`` with ``FORMAL_JOBS=3``, with the collector's
grant logic in ``ksc_cu_choose``, and the six tasks took 142 and 140 seconds of task time. These four
runs were made before the reclaim unit and the reclaim places were added. The last column gives the times
on the present RTL, with the reclaim unit and the drop ports: first a run of ``make formal-proofs`` with
``FORMAL_JOBS=2`` of the six tasks and ``writeback:prove`` at a load of seven to eleven, then, for the
three ``collector_flow`` tasks, an earlier run of ``formal/run.py --jobs 3``. The hand-off induction
with five units now takes about four times as long as it did with four.

.. list-table::
   :header-rows: 1

   * - Task
     - Size
     - Engine
     - Times before the reclaim unit
     - Times now
   * - ``collector:prove``
     - full
     - Yices, k = 4
     - 11 s, 11 s, 7 s, 8 s
     - 9 s
   * - ``collector:order``
     - full
     - Yices, k = 2
     - 11 s, 9 s, 7 s, 8 s
     - 10 s
   * - ``collector:rank``
     - full
     - Yices, k = 2
     - 15 s, 12 s, 9 s, 9 s
     - 11 s
   * - ``collector_flow:region``
     - full
     - Bitwuzla, k = 2
     - 43 s, 35 s, 35 s, 34 s
     - 39 s, 30 s
   * - ``collector_flow:handoff``
     - four ordinary units
     - Bitwuzla, k = 2
     - 45 s, 35 s, 33 s, 30 s
     - 132 s, 120 s
   * - ``collector_flow:handoff_bmc``
     - full, 8 cycles
     - Bitwuzla
     - 64 s, 51 s, 51 s, 51 s
     - 94 s, 84 s

Every property of the collector proofs that is new or now proved without a bound was shown to fail on a
deliberate test bug. Each bug below is applied by ``make formal-bugs-cu`` (``formal/test_bugs.py`` with the
table ``formal/collector/bugs.py``) to its own copy of the tree, never to the product, and the copy runs the
proof task of the property, its bounded task and ``make formal-sim-cu``. A bug counts as caught only when
its own property fails, in the bounded task from reset or in the proof task.

Every task of ``collector``, ``collector_flow`` and ``writeback`` runs smtbmc with ``--keep-going``. A
failing bounded task then goes on past its first counterexample and reports every assertion that fails
within its depth, each at the first step at which it fails, with one trace per counterexample
(``engine_0/trace0.vcd``, ``trace1.vcd`` and so on). Without it, BMC stops at the first failing step and
names only the assertions that fail in the one trace the solver returns, so a supporting invariant that
fails in the same step can hide the property. On FC8, for example, the first trace of ``region_bmc``
at step 4 has the reclaim unit hand a memory instruction with a source row outside the region and no
register write to ``mem_in_o``, which fails ``HeldRowsInRegion`` alone, and the next trace fails
``DestInRegion`` at the same step. Which trace comes first is up to the solver and changes with the
model, not with the design's behaviour. A proof that passes is not affected.

On every bug but FC10 the proof task ends ``UNKNOWN``, because its two-cycle base case is too short to
reach the bug, and its induction fails on the property or on one of its supporting invariants. On FC10 the
four-cycle base case of ``collector:prove`` fails. The step column gives the first failing step of the
named property in the bounded task, and the other properties that failed there are listed after it. The
proofs check ``RegionFaultFollowsIssue`` and ``NoRegionFaultOtherwise`` as one assertion, so FC9 stands
for both, and the supporting invariants have no bugs of their own, although several of them fail with the
bugs below. The simulator column lists the bound properties that failed in ``make formal-sim-cu``. The
outcomes below are of the last run of ``make formal-bugs-cu`` (``FORMAL_JOBS=3``, 819 seconds at a load of
seven to eleven), which caught all 17 bugs. FC14 passes ``make formal-sim-cu``, so the collector
testbench does not reach the case it plants.
The collector testbench (``make test-cu``) was not run on the bugs.

.. list-table:: Deliberate test bugs of the collector proofs (``make formal-bugs-cu``)
   :header-rows: 1
   :widths: 6 20 32 22 20

   * - Bug
     - Property
     - Deliberate test bug, in the copy
     - Bounded task, first failing step of the property
     - ``make formal-sim-cu``
   * - FC1
     - ``ReadInRegion``
     - a unit whose region check failed is not held back from its first read
     - ``region_bmc``, step 3
     - ``ReadInRegion``
   * - FC2
     - ``NoneLostWhenIdle``
     - the control register does not mark its partition busy
     - ``handoff_bmc``, step 5 (with ``RegionHeldInUse``)
     - ``NoneLostWhenIdle``
   * - FC3
     - ``IssueOrderInWarp``
     - a unit behind an older unit of its warp is not held back from its reads
     - ``order_bmc``, step 4
     - ``IssueOrderInWarp``
   * - FC4
     - ``RankInherited``
     - an older unit takes the class of the younger reclaimed units instead of the in-budget ones
     - ``rank_bmc``, step 5 (with ``KeysFollowRank``)
     - ``KeysFollowRank``, ``RankInherited``
   * - FC5
     - ``KilledWhenFlushed``
     - the control register does not apply the flush on its way out
     - ``handoff_bmc``, step 5
     - ``KilledWhenFlushed``
   * - FC6
     - ``TrappedLeavesEmpty``
     - a trapped memory hand-off keeps its execution mask
     - ``handoff_bmc``, step 4
     - ``TrappedLeavesEmpty``
   * - FC7
     - ``LeaveOnlyInside``
     - ``ctrl_in_o`` names the next partition
     - ``handoff_bmc``, step 5 (with six more)
     - ``LeaveOnlyInside`` and four more
   * - FC8
     - ``DestInRegion``
     - a failed region check does not set ``TRAP_FAULT``
     - ``region_bmc``, step 4 (with ``HeldRowsInRegion``)
     - ``DestInRegion``, ``HeldRowsInRegion``
   * - FC9
     - ``RegionFaultFollowsIssue``
     - ``region_fault_o`` is raised only for a source row outside the region
     - ``region_bmc``, step 3
     - ``RegionFaultFollowsIssue``
   * - FC10
     - ``UnitOfOwnClass``
     - an issue takes the lowest free unit of either class
     - ``bmc``, step 2
     - ``UnitOfOwnClass``, ``HeldInOwnClass``
   * - FC11
     - ``HeldInOwnClass``
     - every push into a staging queue goes to an ordinary place
     - ``handoff_bmc``, step 5 (with ``HeldMatchesInside``, ``NoneLostWhenIdle``, ``ReclaimNeverFlushed``)
     - ``HeldInOwnClass``, ``HeldMatchesInside``, ``NoneLostWhenIdle``
   * - FC12
     - ``ReclaimStartsAlone``
     - a reclaim place out of budget starts half 0 in a cycle with an in-budget push
     - ``handoff_bmc``, step 5
     - ``ReclaimStartsAlone``
   * - FC13
     - ``ReclaimAgainRanked``
     - a reclaim place in budget again also passes an ordinary entry of an equally ranked partition
     - ``handoff_bmc``, step 6
     - ``ReclaimAgainRanked``
   * - FC14
     - ``ReclaimNeverFlushed``
     - a reclaim place out of budget starts half 0 while its partition is flushed
     - ``handoff_bmc``, step 6 (with five more)
     - passed
   * - FC15
     - ``DropOnlyKilledReclaimed``
     - every reclaimed unit, killed or not, is pushed to the drop register
     - ``handoff_bmc``, step 5
     - ``DropOnlyKilledReclaimed``
   * - FC16
     - ``LeaveOnlyInside``
     - a reclaim place stays valid when it sends its entry to the drop register
     - ``handoff_bmc``, step 7 (with ``HeldMatchesInside``)
     - ``HeldMatchesInside``, ``LeaveOnlyInside``
   * - FC17
     - ``NoneLostWhenIdle``
     - a drop register does not mark its partition busy
     - ``handoff_bmc``, step 5
     - ``NoneLostWhenIdle``

The properties of the writeback's drop entry have deliberate test bugs of their own, in
``formal/writeback/bugs.py``, which ``make formal-bugs-wb`` runs in the same way with ``writeback:prove``,
``writeback:bugs_bmc`` (BMC from reset, 8 cycles, the bounded task of these bugs alone) and
``make formal-sim-wb``. The invariants of the wrapper are asserted in a few groups (``PendingInPools``,
``LoadPlacesCounted``, ``CreditsMatchEntries``, ``EntriesConsistent``, ``HeldRowsInRegion``), because a
bounded run that keeps going solves once for every assertion that fails, and with one assertion per
entry and bank every failing entry cost a solve of about 40 seconds. Even with the groups, the bounded run of
FW2 on the 12 cycles of ``writeback:bmc`` did not end within the 1,500 seconds of ``FORMAL_TIMEOUT``,
which is why these bugs use ``bugs_bmc``. The outcomes below are of the last run of
``make formal-bugs-wb`` (``FORMAL_JOBS=3``, 370 seconds at a load of about six), which caught all three.
The proof task of each ends ``UNKNOWN`` on supporting invariants, and its induction does not fail on the
bug's own property.

.. list-table:: Deliberate test bugs of the writeback proof (``make formal-bugs-wb``)
   :header-rows: 1
   :widths: 6 20 32 22 20

   * - Bug
     - Property
     - Deliberate test bug, in the copy
     - Bounded task, first failing step of the property
     - ``make formal-sim-wb``
   * - FW1
     - ``DropEntryFree``
     - the drop credit goes out when the drop arrives, not when its entry drains
     - ``bugs_bmc``, step 4 (with seven more)
     - ``CreditWithRetire``, ``DropCreditPerDrop`` and three more
   * - FW2
     - ``DropCreditPerDrop``
     - the drain of a reclaim entry also returns a drop credit
     - ``bugs_bmc``, step 6 (with ``CreditWithRetire``, ``CreditsMatchEntries``, ``DropEntryFree``)
     - ``CreditWithRetire``, ``DropCreditPerDrop`` and three more
   * - FW3
     - ``DropWritesNoBank``
     - the drop entry stores its instruction without the trap
     - ``bugs_bmc``, step 4 (with seven more)
     - ``DropCreditPerDrop``, ``FaultOnlyWhenArrived``, ``FaultKeptOverKill``

The memory tag proof has seven tasks, and ``make formal`` runs five of them. ``mem_tags:owner`` proves the
ownership properties (taken only when free, accepted only while presented, freed once by its response) at
full size. ``mem_tags:counts`` proves every property of the tag proof, the ownership, the held counts and the
quota included, on the pipe with ``Tags`` = 8 and four partitions. ``mem_tags:credit`` proves the memory
credits and the bank places at full size. ``mem_tags:counts2`` and ``mem_tags:credit2`` prove the same on
the pipe with two sub-cores, with the properties of each tag's sub-core added, ``counts2`` with ``Tags`` =
8 and ``credit2`` at full size. All five use k-induction with k = 2, so the properties hold in every
reachable state of their model. ``mem_tags:owner2`` proves the ownership properties and the sub-core
properties of ``counts2`` at full size with two sub-cores (k-induction, k = 2). It passed in 300 and 306
seconds in two runs beside other proofs at a load of fifteen to twenty-five, too long for ``make formal``,
and you can run it with ``python3 formal/run.py --build build/formal mem_tags:owner2``. ``mem_tags:bmc`` checks every property at full size from reset to a
depth of 16 cycles. It passed in 871.6 seconds with Yices (run by ``formal/run.py`` alone, on the shared
machine) and in 890.5 seconds in a later run beside two collector tasks, which is too long for
``make formal``, and you can run it with
``python3 formal/run.py --build build/formal mem_tags:bmc``.

To count the held tags, the property module keeps a ghost count per partition, raised at a take and lowered
when the tag is free again (two cycles after the answering response, or at the release of buffered load
data). It also keeps the same count for the tags up to each tag number, the prefix counts. The induction
step then compares each prefix count with the one below it plus a single tag, and never a sum over many
tags, which took the solvers too long. With the prefix counts, the tally of the shadow tags alone (on
the property module with free inputs) passed in 20 seconds, where it gave no answer within two minutes
without them. In ``mem_tags:counts`` and ``mem_tags:counts2`` the instruction into the coalescer with its sub-core, the
free signal of each context toward the queues and the addresses and store data of the contexts are cut as
well (see Environment), which removes the queues and the trackers from the model.

The queue pick has a tie record per partition and one for ties between partitions. Its tie assertions
(``OwnTieAlternates``, ``PartTieAlternates``) are checked in simulation only, because the proofs read the RTL
with ``SYNTHESIS`` defined and bind only the property modules. ``mem_tags:credit``, ``mem_tags:credit2``,
``mem_tags:owner`` and ``mem_tags:owner2``, whose models hold the queues, passed again on the queue with
these records (``python3 formal/run.py --build <folder> --timeout 1800 --jobs 4 mem_tags:credit2
mem_tags:credit mem_tags:owner2 mem_tags:owner``, in 105, 225, 168 and 322 seconds beside each other at a
load of about twenty). ``mem_tags:counts``, ``mem_tags:counts2`` and ``mem_tags:bmc`` were not run on it.
The first two cut the queues from their model, and ``mem_tags:bmc`` takes about fifteen minutes.

Each load-data buffer keeps its own buffered flags for its search, set by the write of a tag's data and
cleared by its release (Memory pipe, Responses and the load-data buffer). These flags are state of their
own, so the tag and credit property modules assert that each sender's flags equal the tags buffered for its
sub-core (``BufferedCopyFollowsShadow`` against the shadow, ``BufferedCopyFollows`` against the table).
Without them the induction of ``mem_tags:counts`` and ``mem_tags:counts2`` failed on a release of a tag that
was not buffered. The credit module also asserts that an owned response in the response register names its
tag's sub-core (``ResponseSubCoreHeld``), without which the induction of ``mem_tags:credit2`` failed on
load data written to the buffer of the other sub-core. On that RTL, ``make formal-proofs
FORMAL_PROOFS="mem_tags:counts2 mem_tags:credit2 mem_tags:counts mem_tags:owner mem_tags:credit"
FORMAL_JOBS=1`` passed all five, in 341, 478, 150, 349 and 233 seconds on one job at a load of about
fourteen. ``mem_tags:owner2`` and ``mem_tags:bmc`` were not run on it.

Each sender keeps one reclaim place per bank beside the ordinary places, and searches in-budget and
reclaimed loads apart by a registered copy of each tag's own reclaimed bit. The credit module checks that
each reclaim place is either free or holds the record of one write (``ReclaimPlaceNeverLost``), that a
reclaimed write on its way finds its bank's reclaim place (``ReclaimSendFindsPlace``), that each tag's
place copy follows the place of its own kind, and that every sender's copy of an accepted tag's reclaimed
bit equals the table's (``OwnCopyFollows``). Without the last, the induction of ``mem_tags:credit2`` failed
on a reclaimed write sent to a bank whose reclaim place was taken. On this RTL, ``make formal-proofs
FORMAL_PROOFS="mem_tags:credit2 mem_tags:counts2 mem_tags:credit mem_tags:counts mem_tags:owner"
FORMAL_JOBS=2 FORMAL_TIMEOUT=1800`` passed all five, in 554, 82, 709, 47 and 168 seconds. Because ``mem_tags:credit`` took longer than 600 seconds, the
default ``FORMAL_TIMEOUT`` is now 1,500 seconds. ``mem_tags:owner2`` and ``mem_tags:bmc`` were not run on this RTL.

The following attempts did not close, and the proof of the counts stays at eight tags:

* one sum over all 64 tags, and groups of eight or two tags per ghost count, at full size with the
  ownership assumed (gave no answer within 400 seconds with Yices, Boolector or Bitwuzla, and ABC PDR did
  not converge);
* every property at eight tags without prefix counts, by k-induction with Yices (no answer after seven
  minutes on the whole pipe, and after ten with the cuts above) and with ABC PDR (still refining after
  four minutes);
* every property at full size with the prefix counts and the cuts above, by k-induction with Yices (no
  answer after 15 minutes).

Deliberate test bugs of the memory proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table lists deliberate test bugs, one for each property that the counts proof added or changed. They
are never switches in the product: ``make formal-bugs-mem`` (``formal/mem_tags/test_bugs.py``) copies
``rtl/`` and ``formal/mem_tags/`` into ``build/formal/bugs/mem_tags/``, applies one bug to the copy and runs
its task as a bounded check from reset to 20 cycles with ``Tags`` = 8 and every property asserted. A bug
counts as caught only when the check fails on the assertion of its property. For ``QuotaNeverExceeded``
the copy also drops ``ClaimWithinQuota``, which otherwise fails one step earlier on the same bug.
B13 to B17 are bugs of properties of the credit proof and run ``mem_tags:credit`` in the same way. In the
last run of ``make formal-bugs`` with ``FORMAL_JOBS=3``, every bug was caught at the step shown, in 32 to
167 seconds per bug. B19 to B25 are bugs of the two-sub-core properties and run ``mem_tags:counts2`` and
``mem_tags:credit2`` in the same way, with ``Tags`` = 8 and ``SubCores`` = 2. They, and B03 and B07, whose
text changed with the second release, were run by ``formal/mem_tags/test_bugs.py --jobs 3 B03 B07 B19 B20
B21 B22 B23 B24`` at a load of about fifteen, and each was caught at the step shown, in 86 to 388 seconds
per bug. B15, B20, B22 and B24 name lines that changed when the senders took their own buffered flags, and
were run again by ``formal/mem_tags/test_bugs.py --jobs 1`` at a load of about fourteen. Each was caught at
the step shown, in 524, 115, 112 and 620 seconds. B16 and B17 name lines that changed when the sender took its
reclaim places, and B26 was added with them. ``formal/mem_tags/test_bugs.py --jobs 2 B16 B17 B26`` caught
each at the step shown, in 166, 147 and 131 seconds. B20 was first written as a sender that never clears a
released tag, and that check failed at step 12 on ``ReleasedOnlyBuffered`` instead of its own property. That
bug is kept as B25, whose property it is, and the outcome of B25 is that run, made under the name B20. The
other rows were not run again on this RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 24 50 20

   * - Bug
     - Property
     - Deliberate test bug, in the copy
     - Outcome
   * - B01
     - ``PresentedTagShadowed``
     - the request register takes the tag number plus ``Tags``
     - caught, step 6
   * - B02
     - ``ShadowStateLegal``
     - the shadow marks a taken tag with an unused state (in the property module)
     - caught, step 6
   * - B03
     - ``TableFollowsShadow``
     - the table leaves a released tag buffered
     - caught, step 11
   * - B04
     - ``ResponseStageFollowsShadow``
     - a second response right behind the first with the same tag is taken as owned
     - caught, step 9
   * - B05
     - ``ReturnedOnlyAnswered``
     - the answer register misses answers of odd tags (in the property module)
     - caught, step 9
   * - B06
     - ``AnswerLeavesReturned``
     - the shadow keeps an answered tag outstanding (in the property module)
     - caught, step 8
   * - B07
     - ``TallyCountsTags``
     - the ghost count lowers a release on the partition of the take in the same cycle (in the property
       module)
     - caught, step 11
   * - B18
     - ``PrefixCountsTags``
     - a take is counted only in the prefix counts above its own tag (in the property module)
     - caught, step 6
   * - B08
     - ``HeldFollowsTakesAndFrees``
     - the table counts store takes only
     - caught, step 6
   * - B09
     - ``HeldCountsTags``
     - the table also counts a buffered load as freed by its response
     - caught, step 9
   * - B10
     - ``QuotaNeverExceeded``
     - stage A picks a context while its claimed tags equal its quota
     - caught, step 6
   * - B11
     - ``ClaimWithinQuota``
     - the quota check of stage A misses the line at the head of stage B
     - caught, step 6
   * - B12
     - ``QuotaCopyLoaded``
     - every partition's quota copy is loaded from partition 0
     - caught, step 3
   * - B13
     - ``RequestTagPresented``
     - the table marks a taken tag outstanding at once
     - caught, step 9
   * - B14
     - ``ResponseTagOutstanding``
     - a response to any tag that is not free is taken as owned
     - caught, step 10
   * - B15
     - ``PickedTagBuffered``
     - the sender's search no longer leaves out the tag picked in the cycle before
     - caught, step 14
   * - B16
     - ``PlaceFreeFollowsPlaces``
     - each tag's two-place copy is loaded from the one-place check of its bank
     - caught, step 14
   * - B17
     - ``PickedTagOneHot``
     - a pick from the ready loads of any class is held with the bits of the search of the best class
     - caught, step 13
   * - B26
     - ``ReclaimPlaceNeverLost``
     - a reclaimed load write never takes its bank's reclaim place
     - caught, step 14
   * - B19
     - ``BufferedToOwnSubCore``
     - load data is written into the buffer of the other sub-core
     - caught, step 8
   * - B20
     - ``ReleasedByOwnSubCore``
     - both senders take every write of load data, so each sees the buffered tags of both sub-cores (the copy
       also drops ``BufferedCopyFollowsShadow``, which otherwise fails first)
     - caught, step 10
   * - B21
     - ``DoneToOwnSubCore``
     - a store or error response is counted in the trackers of both sub-cores
     - caught, step 8
   * - B22
     - ``SubCoreKeptWhileHeld``
     - the table flips a tag's sub-core when the memory accepts its request
     - caught, step 7
   * - B23
     - ``CreditsNeverLost``
     - a take from a queue returns the place in both sub-cores
     - caught, step 5 (``credit2``)
   * - B24
     - ``PickedTagBuffered``
     - each sender keeps a released tag in its own buffered flags (the copy also drops
       ``BufferedCopyFollows``, which otherwise fails first)
     - caught, step 15 (``credit2``)
   * - B25
     - ``ReleasedOnlyBuffered``
     - each sender keeps a released tag in its own buffered flags (the copy also drops
       ``BufferedCopyFollowsShadow``, which otherwise fails first)
     - caught, step 12

The divergence proof runs the unit with ``Slots`` at 2 and ``Depth`` at 4, which size the stack RAM and the
command store for two warps of four stack entries each (eight entries, so the RAM is built from flops),
and drives two warps whose launch masks use four lanes. ``Depth`` is a parameter of ``ksc_divergence`` and
``ksc_div_warps`` with ``StackDepth`` (16) as its default, so the core is built as before. The registers of
the other 30 warps stay in the model, but no launch, pick or update reaches them. The intake's pick and
command outputs are cut and driven freely, so either warp can be picked with any control instruction in
any cycle, as long as it is not in the resolve stage. A warp can therefore run an instruction every two
cycles.

``divergence:prove`` proves the property without a bound, by k-induction with k = 2 and Yices. The
property module keeps a shadow stack per warp, which records the active mask and the kind of every push
at the warp's depth, and reads the words of the stack RAM through the bind. The induction needs the
invariants below, which are proved with the property. Because a clocked assertion checks the values of
the cycle before, k = 2 is the smallest depth at which they close, and the induction fails with k = 1.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Invariant
     - Holds in every cycle
   * - ``StackMatchesShadow``
     - every entry below the warp's depth, and an entry pushed in the cycle before, has the kind of its
       push, and a reconvergence entry holds the mask of the shadow
   * - ``DepthBounded``
     - no warp's depth exceeds ``Depth``
   * - ``StageDepthFollows``
     - the depth carried by the instruction in the resolve stage equals its warp's depth, plus one if it
       pushed
   * - ``PushStaged``
     - after a push, the resolve stage holds an instruction that updates the warp, is no pop, and pushed
       below ``Depth``
   * - ``PopBelowTop``
     - a pop in the resolve stage reads an entry below its warp's depth and carries no update of its own
   * - ``WalkBelowTop``
     - the next pointer of a warp that walks down the stack lies at least two entries below its depth
   * - ``WalkNotStaged``
     - a warp that walks has no instruction in the resolve stage

``divergence:reach`` shows that a pop lands on a reconvergence entry at cycle 6, that a pop which passes an
empty entry first lands on one at cycle 12, and that a warp whose stack was full pops back to the
reconvergence entry at the bottom at cycle 18, so the assumptions leave the nest of four entries
reachable. In the trace of that last cover, the warp's depth reaches 4 at cycle 10. The bounded task
``divergence:bmc`` (14 cycles) is not part of ``make formal``. You can run it to find a counterexample
from reset when the induction fails.

Through ``formal/run.py`` (the runner of ``make formal``), with both tasks run at once on the shared
eight-core machine, ``divergence:prove`` passed in 5 to 8 seconds and ``divergence:reach`` in 98 to 101
seconds in three runs. In two later runs of ``make formal`` with ``FORMAL_JOBS=3`` they passed in 3.7 and
4.5 seconds and in 88.1 and 76.5 seconds. ``divergence:bmc`` passed in 87 and 119 seconds. Bitwuzla and Boolector took 70 to 80 seconds for the cover run, run side by side
outside ``make formal``, which is no clear gain over Yices.

Every property of the divergence proof was shown to fail on a deliberate test bug. Each bug below is
applied by ``make formal-bugs-div`` (``formal/test_bugs.py`` with the table ``formal/divergence/bugs.py``) to its own copy of the tree, never to the product, and the
copy runs ``divergence:prove``, ``divergence:bmc`` and ``make formal-sim-div``, in 11 to 65 seconds per
bug. On every bug the induction fails on the named property, while its two-cycle base case passes, and
``divergence:bmc`` gives a counterexample from reset at the step shown. The results were the same in three
runs, the last of them ``make formal-bugs`` with ``FORMAL_JOBS=3``. The simulator run lists the bound
properties that failed, first one first.

.. list-table:: Deliberate test bugs of the divergence proof (``make formal-bugs-div``)
   :header-rows: 1
   :widths: 6 20 30 18 26

   * - Bug
     - Property
     - Change
     - ``divergence:bmc``
     - ``make formal-sim-div``
   * - FD1
     - ``ReconvergenceMask``
     - a landing pop restores the stored mask without removing the exited threads
     - fails at step 8
     - ``ReconvergenceMask``
   * - FD2
     - ``DepthBounded``
     - a launch sets the depth to ``Depth`` + 1
     - fails at step 3
     - ``DepthBounded``, ``PushStaged``, ``StageDepthFollows``, ``StackMatchesShadow``
   * - FD3
     - ``StageDepthFollows``
     - an ``EXIT`` of part of the threads raises the depth by one
     - fails at step 4
     - ``StageDepthFollows``, ``StackMatchesShadow``
   * - FD4
     - ``PushStaged``
     - ``SSY`` on a full stack pushes instead of trapping
     - fails at step 11
     - ``PushStaged``, ``DepthBounded``
   * - FD5
     - ``PopBelowTop``
     - the first pop reads at the depth instead of one below
     - fails at step 5
     - ``PopBelowTop``, ``WalkBelowTop``
   * - FD6
     - ``WalkBelowTop``
     - a walk keeps its pointer instead of stepping down
     - fails at step 8
     - ``WalkBelowTop``
   * - FD7
     - ``WalkNotStaged``
     - a new pick of a walking warp does not end its walk
     - fails at step 9
     - ``WalkNotStaged``, ``WalkBelowTop``, ``PopBelowTop``
   * - FD8
     - ``StackMatchesShadow``
     - ``SSY`` pushes the launch mask instead of the active mask
     - fails at step 6
     - ``StackMatchesShadow``, ``ReconvergenceMask``

The properties run in the simulator over the whole unit testbench at full size.

Environment
-----------

Every wrapper holds reset low in the first cycle and high after it. The other assumptions are the
contracts of the neighbouring units.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
   * - ``collector``
     - an in-budget issue only while some ordinary unit is free and a reclaimed issue only while the
       reclaim unit is free, as the scheduler guarantees; ``issue_i.part`` below ``Parts``, which holds for
       every value at full size
   * - ``collector_flow``
     - an issue only while a unit of its class is free; ``issue_i.part`` below ``Parts``; the region of a
       partition changes only after a cycle in which its ``part_busy_o`` was low and it made no issue,
       because ``REGION`` can be written only while the partition is DISABLED
   * - ``writeback``
     - on each pipe, half 1 comes in the cycle after half 0 with the same ``meta`` and at no other time;
       half 0 of a result without ``meta.reclaimed`` comes only while fewer than five such results of that
       pool are held, and of a reclaimed result only while none is held, as the collector's two credit
       counts ensure; a load write comes only while its bank has a place of its kind, two ordinary and
       one for ``own_reclaimed``, as the memory pipe's credits ensure; a drop comes only while none of that
       pool is held, with ``meta.reclaimed`` and ``TRAP_KILLED`` or ``TRAP_FAULT``, as the collector's drop
       credit and ``DropOnlyKilledReclaimed`` ensure; a result without a trap that writes a register names a row in its partition's
       region, which ``collector_flow`` proves for the collector's hand-off; the region of a partition
       changes only after a cycle in which it had no result in the pools and none arrived
   * - ``mem_tags``
     - ``tag_quota`` of every partition is constant after reset, because quotas change only while a
       partition is disabled
   * - ``mem_tags``
     - in each sub-core, a memory issue only while ``mem_credit_o`` of its partition is not zero;
       ``mem_in_i`` only while its partition has an issued instruction not yet handed over;
       ``ld_wr_free_i[k]`` only while bank *k* has a load write sent to an ordinary place and not yet
       returned, and ``ld_wr_reclaim_free_i[k]`` only while its reclaim place holds a write, as the writeback
       arbiter returns only places it holds
   * - ``scheduler``
     - a valid head stays valid with the same pipe until its warp issues, its control instruction resolves
       or its slot is launched; ``ctrl_done_i`` only for a warp with a control instruction pending; a launch
       only into a slot whose ``warp_ready_i`` is low; an in-budget INT or FMA retire only while its pipe
       count is above zero; ``cu_reclaim_busy_i`` rises only in the cycle after a reclaimed issue, as the
       collector registers it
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
(``gen_misaligned``) of the coalescer are cut and driven with free values in every cycle. In
``mem_tags:counts`` and ``mem_tags:counts2``, the instruction from the queues into the coalescer (``inst``,
``inst_valid``, ``inst_entry``, ``inst_subcore``), the free signal of each context toward the queues
(``ctx_free``) and the addresses and store data of the contexts (``addr_q``, ``data_q``) are cut too, so any
instruction of either sub-core can enter any context in any cycle. In ``divergence``, the pick and command of the intake are cut as described above.

In the divergence proof the stack RAM has no writer but the unit, so the property module ties its marks of
planted entries to zero. In the simulator, the unit testbench plants corrupt entries by forcing the RAM's
write port, and ``StackMatchesShadow`` leaves such an entry out until the unit pushes it again.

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
     - bound into ``tb_ksc_collector`` (``make formal-sim-cu``), and into every top-level test through
       ``dv/tb/tb.f``
     - ``AllocOnlyFree``, ``OneUnitPerIssue``, ``NoUnitWithoutIssue``, ``UnitOfOwnClass``,
       ``IssueOrderInWarp``, ``RankInherited``, ``AgeIsIssueOrder``, ``OwnerIsPartition``,
       ``KeysFollowRank``; in the RTL, ``ReleaseOnlyBusy_A``, ``IssueTakesOwnClass_A`` and
       ``UnitHoldsOwnClass_A``
   * - ``collector_flow``
     - bound into ``tb_ksc_collector``, and into every top-level test through ``dv/tb/tb.f``
     - ``LeaveOnlyInside``, ``NoneLostWhenIdle``, ``KilledWhenFlushed``, ``TrappedLeavesEmpty``,
       ``DestInRegion``, ``ReadInRegion``, ``RegionFaultFollowsIssue``, ``NoRegionFaultOtherwise``,
       ``HeldMatchesInside``, ``OwnerMatchesUnit``, ``AgeOrderTotal``, ``PartitionInRange``,
       ``FlushCopiesAgree``, ``ControlFreesUnit``, ``StagingHalvesPaired``, ``StagingHalfKilled``,
       ``StagingHalfMasked``, ``HeldRowsInRegion``, ``HeldInOwnClass``, ``ReclaimStartsAlone``,
       ``ReclaimAgainRanked``, ``ReclaimNeverFlushed``, ``DropOnlyKilledReclaimed``,
       ``KilledUnitSawFlush``; in the RTL, ``PlaceHoldsOwnClass_A``, ``ReclaimStartsAlone_A``,
       ``ReclaimAgainBelowOwn_A``, ``ReclaimNeverFlushed_A``, ``OrdinaryNeverWaits_A``, the drop checks
       and the credit range checks of ``ksc_cu_staging``
   * - ``writeback``
     - bound into ``tb_ksc_writeback`` without the region check, because that bench has no regions, and
       with the core's partition configuration into every top-level test through ``dv/tb/tb.f``
     - ``RetireOnlyPending``, ``NoneLostWhenIdle``, ``KilledWhenFlushed``, ``FaultOnlyWhenArrived``,
       ``FaultKeptOverKill``, ``CreditWithRetire``, ``DropCreditPerDrop``, ``ReleaseWithRetire``,
       ``PredWriteWithCleanRetire``, ``ResultWriteInRegion``. ``DropEntryFree``, ``DropWritesNoBank`` and
       the held counts read the pools' state and are checked in the proof only
   * - ``scheduler``
     - bound into ``tb_ksc_scheduler``
     - ``BudgetPerWindow``, ``InBudgetIssueUnderBudget``, ``OneIssuePerCycle``, ``WindowFromReset``,
       ``WindowCountsMatch``, ``WindowBudgetLatched``, ``InBudgetFlagSound``, ``IssueWindowFromReset``,
       ``MemIssueFindsPlace``, ``ReclaimOnlyInIdleSlot``, ``ReclaimUnitFree``, ``RotationOnInBudgetGrants``,
       ``InBudgetFlightCounts``; in the RTL, ``OneGrantPerCycle``, ``BudgetNotExceeded``,
       ``ReclaimGrantUnitFree``, ``ReclaimedIssueHasReclaimUnit`` and ``RotationOnInBudgetGrant``
   * - ``mem_tags``
     - bound into ``tb_ksc_mem_pipe`` at ``SubCores`` = 1 and 2 (``make formal-sim-mem-1`` and
       ``make formal-sim-mem-2``, with the bind files ``ksc_mem_tags_bind.sv`` and ``ksc_mem_tags_bind2.sv``)
     - ``NoTagTakenTwice``, ``AcceptedTagPresented``, ``BufferedOnlyAnswered``, ``ReleasedOnlyBuffered``,
       ``BufferedToOwnSubCore``, ``ReleasedByOwnSubCore``, ``DoneToOwnSubCore``, ``SubCoreKeptWhileHeld``,
       ``FreedOnceByResponse``, ``HeldCountsTags``, ``QuotaNeverExceeded``, ``NoTagBeforeIdle``,
       ``OnePresentedTag``, ``AnswerInResponseStage``, ``HeldFollowsTakesAndFrees``, ``TallyCountsTags``,
       ``PrefixCountsTags``, ``PresentedTagShadowed``, ``PickedTagOneHot``, ``ShadowStateLegal``,
       ``TableFollowsShadow``, ``ResponseStageFollowsShadow``, ``ReturnedOnlyAnswered``,
       ``AnswerLeavesReturned``, ``ClaimWithinQuota``, ``QuotaCopyLoaded``, ``BufferedCopyFollowsShadow``; in
       the RTL, ``TakeOnlyFree``, ``TakeFreeTag``, ``QuotaKept``, ``HeldMatchesTags``, ``PickHotMatchesTag``,
       ``TagSubCoreHeld``, ``ReleaseOnlyBuffered``, ``ReleasesDiffer`` and ``BufferedCopyMatches``
   * - ``mem_tags:credit``
     - bound into ``tb_ksc_mem_pipe`` at ``SubCores`` = 1 and 2 (``ksc_mem_credit_bind.sv`` and
       ``ksc_mem_credit_bind2.sv``), per sub-core and partition and per bank of each sub-core
     - ``CreditsNeverLost``, ``QueueInOrder``, ``MemIssueWithinCredit``, ``FlushEmptiesQueue``,
       ``BankPlacesNeverLost``, ``RecordsInOrder``, ``SendFindsPlace``, ``PlaceFreeFollowsPlaces``,
       ``ReclaimSendFindsPlace``, ``ReclaimPlaceNeverLost``, ``OwnCopyFollows``,
       ``RequestTagPresented``, ``ResponseTagOutstanding``, ``ResponseSubCoreHeld``, ``PickedTagBuffered``,
       ``PickedTagOneHot``, ``BufferedCopyFollows``; in the RTL, ``CreditConserved``, ``IssueHasCredit``,
       ``InToIdleContext``, ``PlaceFreeMatchesCount`` and ``ReclaimPlaceMatches``

   * - ``divergence``
     - bound into ``tb_ksc_divergence`` at full size (``make formal-sim-div``), where the stack is read
       from its four 128-word macros
     - ``ReconvergenceMask``, ``StackMatchesShadow``, ``DepthBounded``, ``StageDepthFollows``,
       ``PushStaged``, ``PopBelowTop``, ``WalkBelowTop``, ``WalkNotStaged``; in the RTL,
       ``ReconvergedMask``, ``OneControlPerWarp``, ``StagesDifferentWarps``, ``ReclaimedAfterInBudget``
       and ``PickWhenWorkWaits``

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
     - runs every simulator run and every proof side by side, and prints a table of proof, mode, depth,
       result and time; it fails when a run fails or a proof fails, times out or ends undecided
   * - ``make formal-sim``
     - runs the simulator runs only
   * - ``make formal-bugs``
     - runs every proof's deliberate test bugs, each in a copy of the tree, and fails when a bug is not
       caught by its property (``make formal-bugs-cu``, ``make formal-bugs-div``, ``make formal-bugs-wb``
       and ``make formal-bugs-mem`` run one table each); it is not run in CI
   * - ``make formal-proofs``
     - runs the proofs only; ``FORMAL_TIMEOUT`` sets the limit per proof in seconds (1,500) and
       ``FORMAL_JOBS`` the number of proofs run at once (every core of the machine)

``make formal`` with ``FORMAL_JOBS=3`` took 241 and 236 seconds from start to end in two runs on the
shared eight-core machine, at a load of up to about eight, and the simulator runs took about 20 seconds
of that. Every one of the 17 tasks passed in both runs. The longest were ``mem_tags:owner`` (160.0 and
162.8 seconds), ``writeback:prove`` (114.5 and 86.6 seconds), ``mem_tags:credit`` (94.7 and 107.7
seconds), ``divergence:reach`` (88.1 and 76.5 seconds) and ``mem_tags:counts`` (64.6 and 82.3 seconds).
The six collector tasks took 140 to 188 seconds of task time together in four runs (see the collector
times above). ``make formal-bugs`` with ``FORMAL_JOBS=3`` took 755 seconds at a load of ten to fourteen
and caught all 35 bugs (9 of the collector, 8 of the divergence unit and 18 of the memory pipe). The
whole target has not been run since the collector table grew to 17 bugs and the writeback table was
added, and the runs of ``make formal-bugs-cu`` and ``make formal-bugs-wb`` are given with their tables.

These figures are of the 17 tasks before the two-sub-core tasks were added, and the whole target has not
been run since. With the drop entries, ``writeback:prove`` passed in 168.4 seconds through ``formal/run.py``
alone. The six memory tasks were run by ``formal/run.py --jobs 3`` on the final RTL at a load of
eighteen to twenty-seven, beside other work on the machine, and all passed: ``mem_tags:credit2`` in 181.8
seconds, ``mem_tags:owner`` in 156.6, ``mem_tags:credit`` in 99.1, ``mem_tags:counts2`` in 89.5,
``mem_tags:counts`` in 77.3 and ``mem_tags:owner2`` in 305.9.

On two cores ``make formal`` took about six minutes before ``writeback`` was added, and the total on two
cores has not been measured since. In an earlier run of the three memory tasks at once by
``formal/run.py --jobs 3`` at a load of about ten, they passed in 182.9 seconds (``mem_tags:owner``),
143.4 seconds (``mem_tags:credit``) and 105.4 seconds (``mem_tags:counts``). At a load of about
seventeen the same runs of ``mem_tags:owner`` and ``mem_tags:credit`` took 580.5 and 465.1 seconds, half
or more of it in the front end.

Each proof writes its log to ``build/formal/<proof>/<task>.log`` and its SymbiYosys folder beside it. A
counterexample is in ``engine_0/trace.vcd`` of that folder, or in ``engine_0/trace0.vcd`` onward for the
tasks that keep going past a failure. An induction failure (``UNKNOWN``) is not a
pass: the trace in ``engine_0/trace_induct.vcd`` starts from a state that may be unreachable, and it shows
which invariant is missing. The ``bmc`` tasks of ``collector``, ``scheduler`` and ``divergence``, and
``order_bmc``, ``rank_bmc``, ``handoff_bmc`` and ``region_bmc`` of the collector, then look for a real
counterexample from reset (``python3 formal/run.py --build build/formal scheduler:bmc``).

Limits
------

* The RTL's own assertions are not part of the proofs, because Yosys does not take their implications.
  The proofs read the RTL with ``SYNTHESIS`` defined, which removes them.
* No progress or liveness property is proved: not that a FIFO entry or a tag is eventually freed, nor that
  a partition is eventually granted.
* The FIFO is proved at a data width of 2 only and the age matrix at ``N`` = 4 only. The scheduler's
  32-entry age matrix is proved antisymmetric as a supporting invariant, which is what the single grant needs.
* The collector ownership proof covers unit allocation and release only. ``collector:order`` and
  ``collector:rank`` add the order within a warp and the order that the arbiters use, and
  ``collector_flow`` the hand-off bookkeeping and the region. Operand data, the grant that each arbiter
  derives from its order, and the memory order within a partition (the RTL assertion
  ``MemInIssueOrder_A``, in simulation) are in no proof.
* "Exactly once" is proved as two safety properties per partition: an instruction never leaves (or
  retires) more often than it was issued (or arrived), and none is missing while the unit reports the
  partition idle. That an instruction eventually leaves is not proved. The counts do not tell apart two
  instructions of one partition, so a swap of two of them is not caught, and a flush that starts while an
  instruction waits is checked only in the cycle in which it leaves.
* The collector hand-off properties are proved without a bound for four ordinary units and the reclaim
  unit only, and at full size to 8 cycles from reset.
* The pipes between the collector and the writeback, the memory pipe and the divergence unit are in no
  proof, so the hand-off and the retire are proved separately. The memory pipe's and the divergence
  unit's retires, load writes and launch clears are not covered by the region proofs. The scheduler proof covers the budget, the single grant, the reclaim rules (idle slot, reclaim unit,
  rotating pointer) and the in-budget pipe counts, not the rest of eligibility, the ordinary collector
  rule, the rest of the rank or the watchdogs. The divergence proof cuts the intake's pick, so the order
  of in-budget and reclaimed picks is checked only by the RTL assertions in the simulator.
* In the memory proof the held counts and the quota are proved without a bound for eight tags only, and
  at the full 64 tags only to 16 cycles from reset by ``mem_tags:bmc``, which ``make formal`` does not run.
  Only the widths of the tag numbers and the length of the tag vectors change with ``Tags``, and at full
  size the same properties run in the simulator. The proof does not cover a quota that changes while tags
  are held, the data path or request contents, and the orphan marks are covered only as far as they free
  tags.
* With two sub-cores the held counts are proved for eight tags only (``mem_tags:counts2``), and the
  ownership at full size only by ``mem_tags:owner2``, which ``make formal`` does not run. The queue pick
  between the sub-cores (rank and tie rule) and the routing of the coalescer's events to the trackers are
  in no proof, and are checked by the two-sub-core run of ``make test-mem``.
* The divergence proof is unbounded, but only for ``Slots`` = 2 and ``Depth`` = 4 with two warps of four
  lanes. That it holds for 32 warps of 16 entries and 32 lanes is not proved. Only the widths of the
  stack index change with ``Depth`` and every warp has the same logic, and at full size the same
  properties run in the simulator only. A nest of 16 entries is reached by the unit testbench, not by the
  cover run.
* The divergence proof covers the reconvergence property and its supporting invariants only. The rank
  pick, the queues, the command store, the parity and subset checks and the barriers are not part of it,
  and the assumption that a picked warp is not in the resolve stage is checked only by the RTL assertion
  ``StagesDifferentWarps`` in simulation.
* The credit proof assumes that the scheduler issues a memory instruction only with a credit, that a warp
  keeps its partition while it waits for operands, and that operands arrive only for an issued instruction.
  The scheduler's side is checked by its testbench (``make test-sched``), not proved.
* The FIFO shadow treats a push in a flush cycle as dropped with the rest, as ``ksc_fifo`` does, although
  ``push_ready_o`` may be high in that cycle.
