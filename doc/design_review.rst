Design review
=============

Each finding below came with a failing case. The tables give the case, its severity, the fix taken in
the design and the tests that aim at it. Where only a unit testbench is named, no top-level test aims at
the case.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The pop subset check compared the arriving mask with the entry below, which can be a sibling path.
       A nested ``SSY`` on the taken side of a divergent branch then halted a healthy partition.
     - high
     - Each child mask is checked against its parent: both branch masks within the active mask, the
       arriving mask within the restored one at a reconvergence pop, the two disjoint at a divergence pop,
       every restored mask within the launch mask.
     - ``make test-div`` (nested if/else on both sides 16 deep with single-thread masks raises no fault;
       corrupt stack masks are caught), ``make test-top-random_diverge``
   * - DR-02
     - A read-less younger instruction (``MOV R2, #0``) of the same warp could hand off before an older
       ``FFMA`` that reads R2 and waits on a busy bank, and overwrite R2 first.
     - high
     - No collector unit hands off while an older unit of the same warp still has reads outstanding.
     - ``make test-cu`` (directed case with a held bank), ``make test-top-war_readless`` (160 pairs under
       bank flooding, results against the model)
   * - DR-03
     - Plain round robin at the pipes and banks gave partition 0 a quarter of a pipe whatever its budget.
     - high
     - One partition rank (level, then behind pace, then rotating) used by every shared arbiter, in-budget
       requests before reclaimed ones.
     - ``make test-sched`` (rank checked against a model every cycle), ``make test-top-isolation``,
       ``test-top-isolation_fma``, ``test-top-isolation_samebank``, ``test-top-isolation_equal``
   * - DR-04
     - The two-stage scheduler works from state one cycle old, so a warp could issue twice, skip a hazard,
       overrun its budget by one or take one free collector unit twice.
     - high
     - The grant of a cycle and the issue packet in flight are masked out of stage 1, and grants not yet
       visible are counted against budgets and free units.
     - ``make test-sched`` (dependent chains, budget running out on cycles 1,022 and 1,023, collector
       limits) and the scheduler's assertions
   * - DR-05
     - Eight collector units could not sustain 0.8 instructions per cycle when pipe queueing held units.
     - medium
     - A two-entry staging queue per pipe frees a unit at hand-off.
     - ``make test-top-throughput`` (0.880 instructions per cycle)
   * - DR-06
     - A killed partition's collector unit was freed with a bank read in flight, so another partition
       could receive its data or its double-bit error.
     - high
     - A killed unit is kept until every granted read has returned, and read returns carry the unit's
       allocation number.
     - ``make test-cu`` (flush with reads in flight), ``make test-top-kill_collector`` (eight kills while
       two other partitions run bit-exact)
   * - DR-07
     - A tag taken before the request handshake was orphaned with no request in flight, so a kill never
       ended.
     - high
     - A tag is outstanding from acceptance, a presented request stays valid until accepted, and a tag
       never presented returns to the quota.
     - ``make test-mem`` (kill while a request is presented and ``mem_req_ready_i`` is low),
       ``make test-top-kill_memory``
   * - DR-08
     - A late fetch response for a finished warp was decoded as the code of the next warp in its slot.
     - high
     - A busy bit per fetch tag, per-warp epochs, and no relaunch while the slot has a busy fetch tag.
     - ``make test-fetch`` (exit and relaunch with a slow response outstanding), ``make test-slot``,
       ``make test-top-kill_fetch``
   * - DR-09
     - With ``done_ready_i`` low and short kernels, reused slots could overflow the completion queue.
     - medium
     - A slot is reused only after its completion has been accepted.
     - ``make test-slot`` (3,000-cycle completion stall with 60 launches), ``make test-top-done_stall``
   * - DR-10
     - A warp that trapped never arrived at its barrier, so the rest of its CTA waited forever.
     - medium
     - A trapped or killed warp counts as finished for its barrier.
     - ``make test-div`` (barrier completed by a flush), ``make test-top-barrier_trap``
   * - DR-11
     - A collector minimum of 2 left partition 0 no slack, and a missed turn was lost.
     - high
     - Rank-based arbitration with pace recovery, and partition 0's minimum sized to its issue rate.
     - ``make test-top-isolation`` (partition 0 at level 3 with a minimum of 3: 256 issues in every
       window)
   * - DR-12
     - Fault latency was counted from detection, injection waited for a later write, and mask parity
       could not be injected.
     - high
     - Immediate injection through the scrub path with an optional verify read, and mask-parity injection
       on an active mask or a stack entry.
     - ``make test-top-inject`` (verified double-bit injection reported 9 cycles after the APB write),
       ``make test-top-dead_row`` (scrub double error on a just-killed partition; mask parity reported in
       4 cycles), ``make test-rf``, ``make test-div``
   * - DR-13
     - With FIFO result queues, results aimed at one busy bank stopped every dispatch, partition 0's too.
     - medium
     - Result pools that drain in any order, one masked row write per instruction, the common rank at
       each bank write port.
     - ``make test-wb``, ``make test-top-isolation_onebank``
   * - DR-14
     - The memory credit was not charged for a grant still in flight, so a memory instruction could be
       issued into a queue with no free place, and its queue write found the queue full.
     - high
     - Each partition has three queue places. The scheduler's first stage charges the grants and issues
       that the registered credit does not show yet, so an issue always finds its place.
     - ``make test-top-mem_credit_b2b`` (back-to-back loads of eight warps, one place freed at a time
       at every position: 1,274 loads bit-exact)
   * - DR-15
     - Credits were lost on a kill, so after the partition was enabled again every warp stopped at its
       first load.
     - high
     - A flush drops the partition's queued instructions and every one that arrives during the flush,
       returning each place, and the partition stays KILLING or HALTING until all its places are back.
     - ``make test-top-kill_queued`` (two kills and two halts with the request port held, 4 to 6 memory
       instructions retired killed in each, then loads run to completion), the deep random test (kills
       with the request port held)
   * - DR-16
     - An in-order memory queue with a reclaimed instruction at its head, or an older collector unit
       holding a reclaimed instruction, kept in-budget work of the same partition behind it below other
       partitions' in-budget work.
     - high
     - Each memory queue is ranked by the best class it holds, and an older collector unit takes the best
       class of the younger units of its warp waiting behind it.
     - ``make test-top-isolation_reclaim_mem`` (partition 0 with slack reclaim against memory and
       same-bank floods: 436 or more issues in every window)
   * - DR-17
     - One full load-write queue, waiting for a busy bank, held the response port for every partition.
     - high
     - Every response is taken into a load-data buffer of one entry per tag, ``mem_rsp_ready_o`` is high
       in every cycle after reset, and load writes go to the writeback on two places per bank, each
       ranked by the best waiting load of its bank.
     - ``make test-top-isolation_bank_load`` (bank 0 kept busy while partition 2's loads return to it:
       partition 0 at 256 in every window, ratio 1.000, partition 2's loads retired within a window of
       their issue once the load-write sender kept its class through cycles without a ready load), the
       response-port assertion of every top-level test
   * - DR-18
     - A verified injection could miss its 16 cycles under load. The injection read waited for the
       bank's reserved slot and the verify read for the next one, so with no idle reads the report
       landed 20 to 35 cycles after the APB write. A flipped stack entry was reported only at its next
       pop.
     - high
     - An injection takes its bank's read ahead of collector reads, which slip by a cycle, and the row is
       read again in the cycle after the write-back, so a verified double-bit error reaches ``FAULT`` and
       ``irq_o`` within 14 cycles of the APB write. A stack-entry injection is read back at once through
       the stack's read port and reported within 5 cycles.
     - ``make test-top-inject_load`` (64 double-bit injections at every slot phase with the bank's read
       port busy: 10 cycles, 14 behind two queued injections; active mask 4, stack entry 5),
       ``make test-rf`` (reads displaced by an injection, verify report 8 cycles after the pulse),
       ``make test-div`` (stack read-back reported 3 cycles after the injection)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - Low-ranked results could fill a shared result pool and stop partition 0 behind them, although it
       ranks highest.
     - high
     - A pool entry, and load data holding the response port, take the rank of the highest-ranked
       partition waiting behind them. A full pool competes at the top rank. A better-ranked staging entry
       may pass a worse-ranked one.
     - ``make test-top-isolation_case1`` (256 issues in every window), ``make test-wb``, ``make test-cu``
   * - SR-2
     - A response to a request made before a reset of the core alone was taken as the answer to a new
       request with the same tag.
     - high
     - New inputs ``icache_idle_i`` and ``mem_idle_i``. After reset no request is sent and every response
       is accepted and dropped until the idle input has been seen high.
     - ``make test-top-stale_reset``, ``make test-fetch``, ``make test-mem``
   * - SR-3
     - A double-bit error in an unused row halted its partition again after every recovery.
     - medium
     - Every enable clears all rows of the partition's region before launches are taken.
     - ``make test-top-latent_error`` (no second halt over more than a scrub pass), ``make test-slot``
   * - SR-4
     - REJECTED and KILLED launches freed their queue entries at once, so they could overflow the
       completion queue and lose another partition's completion.
     - high
     - A launch-queue entry is held until its completion has been accepted.
     - ``make test-top-done_stall``, ``make test-slot`` (no-overwrite assertion)
   * - SR-5
     - A drain never ended when a CTA was only partly launched, because its barrier could not open.
     - medium
     - While draining, launches of CTAs that already have a launched warp are still taken, and all
       others complete as REJECTED.
     - ``make test-top-drain_cta``, ``make test-slot``
   * - SR-6
     - Error injection waited for a reserved slot and missed its 16-cycle limit, and its write-back could
       undo a live write.
     - high
     - Injection starts at once and holds off all other accesses to its bank until its write-back and
       verify read.
     - ``make test-top-inject`` (9 cycles; 80 single-bit injections into rows being written leave the
       results bit-exact), ``make test-rf``

Review of the second sub-core
-----------------------------

The second sub-core was reviewed as the first plan was, by a reviewer who had only the requirements, the
plan and the Interface document. DR-14 to DR-18 apply to it in full and are covered for two sub-cores by
the tests named below them and by their runs at two sub-cores. These are the review's own findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-19
     - The distributor's record of a CTA in progress outlived a drain. A first warp placed on sub-core 1
       during a drain was rejected there, its record kept expecting three warps, and after re-enable a new
       CTA with that index was split over both sub-cores, whose halves waited at the barrier for ever.
     - high
     - A first warp during a drain completes REJECTED from the distributor and makes no record, and a
       partition's records are cleared when it is killed, halts or becomes DISABLED.
     - ``make test-top-review_sc_drain_reuse``, ``make test-top-review_sc_drain_orphan``, ``make test-launch``
   * - DR-20
     - Placement by owned slots put a CTA on a sub-core without room. Three interleaved CTAs of five warps
       filled sub-core 0 with parts of two CTAs that waited at their barriers for warps queued behind them.
     - high
     - A first warp is placed only on a sub-core with at least its CTA's count of free slots, counting
       warps still to come and launches on their way, and otherwise waits. The launcher must launch a CTA's
       warps one after another (Interface, Launch distribution).
     - ``make test-top-review_sc_placement``, ``make test-launch``
   * - DR-21
     - A CTA index reused while the previous CTA with that index was still resident joined its barrier
       entry, so the barrier opened early.
     - high
     - None in the design. As with one sub-core, the launcher must not reuse a CTA index before every warp
       of the previous CTA has completed. The rule is given in Interface, Launch distribution, and the
       testbench's launchers keep to it.
     - ``make test-top-review_sc_cta_reuse``
   * - DR-22
     - One load-data buffer with one read port cannot write load data to both sub-cores in one cycle, so
       one sub-core's bank conflicts delayed the other's loads.
     - medium
     - Each sub-core has a load-data buffer of its own, written from the response port (Memory pipe).
     - ``make test-mem``, ``make test-top-review_sc_load_buffer``
   * - DR-23
     - One tie history between the sub-cores for all partitions let two partitions taking turns each starve
       one of their own sub-cores' memory queues.
     - medium
     - A tie between the two queues of one partition is broken by a last-winner bit of that partition.
     - ``make test-mem``, ``make test-top-review_sc_mem_tie``
   * - DR-24
     - A kill after a REJECTED completion from the distributor, still waiting under ``done_ready_i`` low,
       would have given the launch a second completion or changed the offered one.
     - low
     - A kill completes KILLED only the distributor entries that have no completion yet.
     - ``make test-top-review_sc_reject_kill``, ``make test-top-review_sc_reject_halt``, ``make test-launch``

Review of the packed FP16 and dot-product instructions
------------------------------------------------------

A reviewer who had only the requirements and the plan worked cases through the new instructions. All three
findings concern ``FDOT2``. ``make test-fma`` applies the FMA pipe's vectors, whose ``FDOT2`` expectations
are exact rational sums with the specials of the Instruction set settled first, and ``make
test-top-isa_edges`` works out its own expected values from the Instruction set at the top level.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-25
     - An addend ``c`` cut down to a sticky bit when the products cancel or are small. a = 0x3C003C00,
       b = 0xBC003C00, c = 0x00000001 must give c, which a sum field ending at 2\ :sup:`-48` turns into
       +0. a = b = 0x00000001 with c = 0x21800000 must give 0x27800800, not 0x27800000, and a field
       placed at the products as for ``FFMA`` gives the wrong result for a = 0x3C003C01,
       b = 0xBC023C01, c = 0x2B800000, which must give 0x35800008.
     - high
     - ``c`` is kept exactly down to 2\ :sup:`-74`, and it is passed through when the products sum to
       exactly zero. The wider sum field must meet 2.5 ns within the five stages.
     - ``make test-fma`` (the three vectors and random cancelling products with a small ``c``, in every
       rounding mode and negation), ``make test-top-isa_edges`` (the three vectors in every rounding mode
       and negation, and a set of exactly and nearly cancelling products beside small and subnormal
       ``c``), ``make synth-unit UNIT=ksc_fma_lane`` for the timing
   * - DR-26
     - A product sum of 80 bits overflows. a = b = 0x7BFF7BFF, c = 0 gives
       2\ :sup:`33` - 2\ :sup:`23` + 2\ :sup:`11` (0x4FFFC004), which needs bit 2\ :sup:`32`, and
       products of opposite signs need a sign bit as well.
     - low
     - The product sum is an 82-bit two's complement field from 2\ :sup:`-48` to 2\ :sup:`33`.
     - ``make test-fma`` (this vector and the largest products of both signs), ``make test-top-isa_edges``
       (the same vector, the largest products negative and of opposite signs, and with ``c`` at the
       largest finite value, in every rounding mode and negation)
   * - DR-27
     - An exact rational sum has no signed zero, infinity or NaN. a = 0x80008000, b = 0x3C003C00,
       c = 0x80000000 must give -0 (0x80000000), where the rational sum rounds to +0, and infinity times
       zero has no rational value at all. A generator built on the rational sum alone fails a correct
       design, or ends up patched from the RTL.
     - low
     - The vector generator settles the zero, infinity and NaN rows of the ``FDOT2`` table before the
       rational sum, and directed vectors cover each row.
     - ``make test-fma`` (directed vectors for each special row in every rounding mode),
       ``make test-top-isa_edges`` (its own arithmetic applies the table's rows in order: NaN operands,
       infinity times zero, infinities of opposite sign, infinities of one sign, the pass-through of
       ``c`` and the three zero rows, in every rounding mode and negation)

Later findings
--------------

These failing cases were found in the RTL. They are kept here with the same columns.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LF-1
     - The divergence unit sent one fault event per cycle to the safety manager: an execution fault first,
       else a bad stack entry, else the lowest warp slot with a new mask-parity error. An upset of the
       mask registers of many warps at once reported the partition whose warps sit in the highest slots
       after all the others, and a verified stack-entry report waited behind a stream of execution
       faults. A report path shared by partitions lets one partition delay another's containment.
     - high
     - The unit reports on one lane per partition and one execution lane, and the safety manager takes
       every lane in every cycle. That no other fault source shares its report path between partitions is
       a design argument, made source by source in the table of the Interface document, Fault reports,
       which also gives the bound of each source.
     - ``make test-div`` (faults of every kind from all four partitions in one cycle, and streams from
       three partitions when a fourth partition's fault arises: every first report 1 cycle after
       detection), ``make test-safety``, ``make test-top-fault_burst``, ``make test-top-fault_burst_swap``,
       ``make test-top-fault_burst_rf``, ``make test-top-fault_burst_all``,
       ``make test-top-fault_burst_pops``
   * - LF-2
     - Slack reclaim was granted in every cycle in which no in-budget partition had a stage-2 candidate.
       A reclaimed instruction then held its collector unit, a staging place, dispatch cycles of a busy
       pipe and a pool entry, so the in-budget partitions' instructions waited behind it and more cycles
       looked idle. With ``BUDGET`` 400, 400 and 32 and partition 2 reclaiming at level 3, partition 1 issued
       360 to 369 of its 400 in every window. With partitions 1 to 3 reclaiming beside the isolation load,
       partition 0 issued 240 in two windows.
     - high
     - A reclaimed grant is made only in a cycle in which no in-budget partition has work able to issue, and
       reclaimed work takes no collector unit or pipe room that an in-budget partition with work could use.
     - ``make test-top-reclaim_keep`` (partitions 0 and 1 at their budgets of 400 in every window with
       partition 2 reclaiming, with two sub-cores and with one), ``make test-top-isolation_reclaim``
       (partition 0 at 250 or more in every window and within 2% of its solo run, against partitions 1 to 3
       reclaiming), ``make test-sched``
   * - LF-3
     - An unmet collector minimum was counted for every RUNNING or DRAINING partition, whether or not it
       had work. With ``CU_MIN`` 3, 3, 2 and 0 (an accepted sum of 8) and partitions 0 to 2 enabled but
       given no launch, the one warp of partition 3 never got a unit and never completed.
     - high
     - A minimum reserves units only for a partition with work able to issue, and a partition with work
       still gets its own minimum.
     - ``make test-top-cu_min_idle`` (the warp runs and completes), ``make test-sched``
   * - LF-4
     - The flush of a halt replaced every trap cause with killed, in the staging queue, in the collector's
       hand-off of a killed unit, in the writeback's retire of a flushed pool entry and in the memory
       tracker's retire of a killed entry. An ``IADD`` that read a double-bit error halted its partition
       with ``ecc_double`` but retired with cause 8 (killed), not 9 (fault).
     - medium
     - The flush keeps cause fault, and the partition's other flushed instructions retire killed.
     - ``make test-top-fault_cause`` (the ``IADD`` that read the error retires with cause 9 and the other
       instructions in flight with cause 8), ``make test-cu``, ``make test-wb``, ``make test-mem``
   * - LF-5
     - After LF-2, a reclaimed instruction still held what it took after its grant: a staging place, the
       two dispatch cycles of its pipe, a pool entry, a load place, the memory pipe's two-cycle intake, and
       rotation and tie state that in-budget choices read. With ``BUDGET`` 1,024 for partition 0 and 0 for
       partition 1 (eight warps each per sub-core, dependent ``FFMA`` chains beside independent ``IMAD``
       and ``FFMA``), partition 0 issued 1,403 and 1,400 in three windows with partition 1's slack reclaim
       off and 1,362 and 1,363 with it on. Dependent ``IADD``, ``FADD`` and ``LDG`` chains lost 1 to 2%.
     - high
     - Reclaimed work is collected in a reclaim unit, waits in a reclaim place of each staging queue, fills
       a reclaim entry of each result pool and a reclaim load place of each bank, all of which in-budget
       work never uses. It ranks below in-budget work in every choice made cycle by cycle, starts a
       dispatch or a memory intake only when no in-budget request can arrive during the hold, and moves no
       rotating pointer or tie record. A partition with budget 0 leaves every other partition's retire
       trace unchanged, cycle for cycle.
     - ``make test-top-reclaim_exact_ffma`` (two sub-cores, and ``make test-top-s1-reclaim_exact_ffma``
       with ``_142``, ``_143`` and ``_146`` on one), ``make test-top-reclaim_exact_iadd``,
       ``_fadd``, ``_mix`` and ``_ldg`` (partition 0's retire trace equal record for record with partition
       1's slack reclaim off and on), ``make test-cu-reclaim``, ``make test-wb-reclaim`` (lockstep units
       with and without reclaimed work), ``make test-sched``, ``make test-fetch``, ``make test-div``,
       ``make test-mem``
   * - LF-6
     - The memory tracker took a hand-off only while its partition was not flushed and retired every entry
       of a flushed partition at once. A store whose ``R5`` read met an injected double-bit error, while its
       ``R3`` read waited behind partition 0's reads of the same bank, halted its partition with
       ``ecc_double`` but retired with cause 8 (killed), and no retire had cause 9.
     - medium
     - The tracker takes every hand-off, flushed or not, and retires an entry of a flushed partition only
       once its operands have arrived, with cause fault when they carry it.
     - ``make test-top-fault_cause_store`` (the ``STG`` retires with cause 9), ``make test-mem``
