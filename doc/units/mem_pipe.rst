Memory pipe
===========

The memory pipe (``ksc_mem_pipe``) executes ``LDG``, ``STG``, ``LDS`` and ``STS`` for one or two
sub-cores. A memory instruction waits for its turn in the instruction queue of its sub-core and partition,
passes through 16 shared address adders into the partition's coalescing context, and leaves as one request
per 128-byte line. Each line holds one of 64 tags, within the partition's tag quota, until its response
has been handled. Load data waits in the load-data buffer of the instruction's sub-core until that
sub-core's writeback arbiter has a place for it at the destination bank, and the instruction retires on
its sub-core's memory retire lane once every line is written or answered.

The adders, the coalescing contexts (one per partition), the request port, the 64 tags and the quotas are
shared by the sub-cores. The queues and credits, the trackers and the load-data buffers are kept per
sub-core. Each tag records the sub-core that took it, and its slot and tracker entry are those of that
sub-core.

``ksc_mem_pipe`` only connects its sub-modules and holds no logic of its own, so each sub-module can be
synthesized and laid out on its own. The file list is ``rtl/mem/mem.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ksc_mem_tracker``
     - one per sub-core: tracker entries per warp, the retire pick, ``retire_o``, ``sb_clr_o``,
       ``trk_avail_o``, ``store_pending_o`` and ``part_busy_o``. The tracker of sub-core 0 also takes the
       busy flags of the other sub-modules and of the tracker of sub-core 1
   * - ``ksc_mem_queue``
     - the instruction queues of every sub-core and partition (one row of registers each), the memory
       credits and the pick into the adders
   * - ``ksc_mem_coalescer``
     - the adders, one coalescing context per partition, stages A and B and the request register
   * - ``ksc_mem_table``
     - tag states and quotas, the response register, the lane-offset RAM, unpacking and ``unowned_o``
   * - ``ksc_mem_ldbuf``
     - one per sub-core: the load-data buffer, the load-write sender, the bank places and the lent ranks
       of that sub-core's banks
   * - ``ksc_mem_first``
     - the lowest set bit of a vector in a balanced tree, as an index and as one bit per position, inside
       the tracker and the sender

The synthesis and layout figures of the sub-modules are given in Implementation, Results.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Use
   * - ``Tags``
     - ``NumMemTags`` (64)
     - number of tags in the tag table, the load-data buffers and the senders' search. Tag numbers keep
       their ``MemTagW`` bits on the ports, and a response with a tag number of ``Tags`` or above is
       unowned
   * - ``SubCores``
     - 1
     - number of sub-cores (1 or 2). With 1 the pipe behaves as the pipe of a single sub-core, and the
       sub-core fields of its state are the constant 0

The core sets ``SubCores`` and uses the default ``Tags``. The proofs of the held-tag counts in
``make formal`` run the pipe with ``Tags`` = 8 (see Formal proofs).

Ports
-----

S is ``SubCores``. A port of S elements is indexed by the sub-core, and element s serves sub-core s.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``mem_req_valid_o``, ``mem_req_o``, ``mem_req_ready_i``
     - out, out, in
     - line requests, registered and held until accepted
   * - ``mem_rsp_valid_i``, ``mem_rsp_i``, ``mem_rsp_ready_o``
     - in, in, out
     - line responses in any order. Ready is 1 in every cycle
   * - ``mem_idle_i``
     - in
     - no response of an earlier run is left
   * - ``part_cfg_i``
     - in
     - tag quotas
   * - ``rank_i[s]``, ``slot_info_i[s]``
     - in
     - partition rank of sub-core s, launch IDs of its slots for the retire
   * - ``issue_i[s]``
     - in
     - takes a credit and a tracker entry of sub-core s for every memory instruction it issues
   * - ``trk_avail_o[s]``, ``store_pending_o[s]``
     - out
     - per warp of sub-core s: a free tracker entry, a store in flight
   * - ``mem_in_i[s]``
     - in
     - addresses, store data, mask and meta of a memory instruction from the collector of sub-core s,
       without a ready
   * - ``mem_credit_o[s]``
     - out
     - free queue places of sub-core s per partition, toward its scheduler
   * - ``ld_wr_o[s]``
     - out
     - at most one load write per cycle toward the writeback arbiter of sub-core s.
       ``own_reclaimed`` sends it to the bank's reclaim place
   * - ``ld_wr_free_i[s]``
     - in
     - per bank of sub-core s, a one-cycle pulse for every ordinary load-write place that its writeback
       arbiter returns
   * - ``ld_wr_reclaim_free_i[s]``
     - in
     - per bank of sub-core s, a one-cycle pulse when its writeback arbiter returns the bank's reclaim place
   * - ``ld_lend_o[s]``
     - out
     - per bank of sub-core s, the best rank among the in-budget loads of sub-core s that still wait for
       that bank
   * - ``sb_clr_o[s]``, ``retire_o[s]``
     - out
     - scoreboard release and memory retire lane of sub-core s
   * - ``part_flush_i``, ``part_busy_o``, ``tags_held_o``
     - in, out, out
     - kill and fault flush of both sub-cores, partition state, tags held per partition (both sub-cores)
   * - ``unowned_o``
     - out
     - response with a tag that is not outstanding

Every output leaves a register except ``mem_rsp_ready_o``, which is the constant 1, and ``part_busy_o``,
which is formed from registers of the sub-modules only (through the tracker of sub-core 1 into that of
sub-core 0). Every input ends in a register of the unit before it
reaches an output (``mem_in_i`` in the queue RAM and the pick, ``ld_wr_free_i`` and ``ld_wr_reclaim_free_i``
in the bank places, ``mem_req_ready_i`` in
the request register and the tag table, ``part_flush_i`` and ``rank_i`` in the state they gate), so no path
runs from an input port to an output port.

Instruction queues and credits
------------------------------

Each sub-core has, for each partition, ``MemCredits`` = 3 places in a queue of whole memory instructions
ahead of the partition's coalescing context, so the pipe holds 4 queues with one sub-core and 8 with two.
``mem_credit_o[s][p]`` is a register that gives the free places of partition *p* in sub-core *s*. A place
is taken in the issue cycle of a memory instruction (``issue_i[s]`` with ``inst.pipe`` = ``PIPE_MEM``) and
shows on ``mem_credit_o[s]`` one cycle later. The place is returned in the cycle in which the instruction
leaves the queue for its context, and it shows one cycle later. Each scheduler counts the grants and
issues that its credit does not show yet.

Each collector hands each memory instruction over on ``mem_in_i[s]`` exactly once, killed ones included,
in issue order per partition and at most one per cycle, so two instructions can arrive in one cycle, one
from each sub-core. ``mem_in_i`` has no ready, because an instruction in a collector unit holds a place, so
its queue always has room. The queues are one bank of ``SubCores`` × ``NumParts`` × ``MemCredits``
registers, each holding the ``mem_in_t`` payload with the tracker entry of the instruction beside it, and
the picked place is read into a register together with its sub-core.

The pipe takes an instruction from one of its queues every two cycles at most, because the 16 adders serve
one instruction for two cycles. A queue can be taken when it holds an instruction, its partition was not
flushed in the cycle before, and its partition's context is free in the next cycle. The queues of one
partition in the two sub-cores share that context. The context is free in three cases:

* it is idle;
* its whole instruction falls in one 128-byte line and it is the only context that stage A can serve in this
  cycle, so that stage A is certain to gather that line now;
* its instruction is in its high half at the adders, the active lanes share one line by their raw addresses
  (equal line bits and an equal carry out of the line offset when ``imm`` is added), no other context has
  lines to gather, stage B has room and the partition is below its tag quota. Stage A then has no other
  choice in the next cycle, so the line is gathered in the cycle in which the next instruction's low half
  enters the context.

The one-line note of the second case is exact, and it does not use the adders. A lane's line is its own line
plus the line of ``imm`` plus the carry out of the line offset, and ``imm`` is the same for every lane, so the
lines of two lanes are equal exactly when their own lines plus their carries are. The pipe forms these keys
for the low half from the instruction port and for the high half from the registers that the low half loads,
and compares the keys of both halves at the end of the high half.

The raw-address check is taken in the cycle of the low half, so it adds nothing to the adder path. It misses
lanes whose lines only meet after the add, and such an instruction waits for the second case.

For a context that holds an in-budget instruction, the other contexts of the last two cases are only those
holding in-budget instructions, because stage A ranks every in-budget context above every reclaimed one. A
reclaimed context therefore never keeps an in-budget context busy. While an in-budget context reports itself
free by the third case, stage A passes over reclaimed contexts, so that stage B still has room for the
in-budget line in the next cycle whatever the request port does.

A queue whose instructions are all reclaimed (a reclaimed queue) is eligible only when, in addition, no
queue can be taken in the next cycle for an in-budget instruction. A take holds the adders for the next
cycle, so a reclaimed take in cycle *k* would otherwise delay an in-budget queue that becomes eligible in
*k* + 1. A queue counts as takeable in *k* + 1 for in-budget work when both hold:

* it holds an in-budget instruction, or ``mem_in_i`` of its sub-core hands one over in *k*;
* the coalescer reports that its partition's context may be free in *k* + 1 (``ctx_free_next_o``).

An issue only takes a credit, and its instruction reaches the queue at its hand-off, so issues need no
look-ahead. A flush in *k* makes the partition's queues ineligible in *k* + 1 and is left out.

The coalescer forms ``ctx_free_next_o`` from its own registers alone, so no path runs from an input of the
coalescer to that output. The context may be free in *k* + 1 when any of these holds in *k*:

* it is idle, or it finishes its instruction at the adders without a request;
* it coalesces, or its instruction in its high half will coalesce, and the instruction is noted as one line;
* it coalesces and its remaining lanes fall in one line, whether or not stage A gathers that line in *k*.

An instruction enters the adders in *k* only when the queue was taken in *k* - 1, and its context was then
reported free, so in *k* the context is idle or coalesces a one-line instruction. Both cases count as possibly
free, and the instruction port need not be seen. This covers every case of ``ctx_free_o`` one cycle later
(checked by ``FreeForeseen``), so a reclaimed take never holds the adders from an in-budget queue.

The look-ahead errs only toward free. It holds a reclaimed queue back in a cycle in which the in-budget queue
then finds its context busy, for example behind an instruction of several lines that enters the adders in
*k*, or behind a last line that stage A does not gather in *k*. Reclaimed takes can therefore come later than
an exact look-ahead would allow them. The look-ahead only decides whether a reclaimed queue may be taken, so
the rule for in-budget queues does not change. In the cycle of an in-budget take, reclaimed queues lose by
their key anyway.

Among the queues that can be taken, the queue of sub-core *s* and partition *p* with the largest
``rank_key(rank[s], p, reclaimed)`` wins, where ``reclaimed`` is 0 when any instruction in the queue issued in
budget. So an in-budget queue ranks above a queue holding only reclaimed instructions, and then the
partition that ranks higher in its own sub-core's rank wins. A reclaimed instruction at the head therefore
never holds an in-budget instruction behind it below another partition's in-budget work. The ranks are
those of the cycle before. With one sub-core the rule is the rank key alone, and partitions of equal key,
which only occur while the rank is reset, are taken lowest first.

With two sub-cores, each sub-core first offers its best queue by the same rule, and the two offers are
then compared by their keys. Equal offers are resolved by one of two last-winner registers, both at
sub-core 0 after reset. Equal keys are always of the same class, and in-budget and reclaimed ties keep
separate registers, so a reclaimed tie never changes the winner of a later in-budget tie:

.. list-table::
   :header-rows: 1

   * - Tie
     - Winner
     - Register changed
   * - the two queues of one partition
     - the sub-core that did not win that partition's last such tie
     - ``own_tie_q[c][p]``, one per class *c* and partition
   * - queues of two different partitions
     - the sub-core that did not win the last tie between partitions
     - ``tie_q[c]``, one per class

Two full queues of one partition are therefore taken alternately, whatever the other partitions do in
between. With one register for both kinds of tie, two partitions that take turns could each win every tie
of their own for the same sub-core, so that the other sub-core's queue of each partition was served only
when its twin was empty.

The credits of each sub-core and partition are conserved: free places, queued instructions and instructions
issued but not yet handed over always add up to ``MemCredits``.

Cycle budget
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *q*
     - the queue of *p* is taken and its head read from the RAM. The place is returned
   * - *q* + 1
     - lanes 0 to 15: address plus ``imm``. Alignment check of all 32 lanes. The context of *p* takes the
       mask, the store data and the meta, and the adders keep the addresses and mask of lanes 16 to 31 and
       ``imm``. ``mem_credit_o[p]`` shows the returned place
   * - *q* + 2
     - lanes 16 to 31: address plus ``imm``, from the registers of *q* + 1. A trap, a misaligned lane or an
       empty mask ends the instruction here
   * - *q* + 2
     - (continued) a one-line instruction with no other context holding lines frees the context for the
       next cycle, and the queue of *p* can be taken again
   * - *q* + 3
     - stage A picks the context and gathers its line. A one-line instruction leaves the context here, and
       the low half of the next instruction of *p* can enter in the same cycle. When only this context can
       send a line, the queue of *p* can be taken in this cycle
   * - *q* + 4
     - the context is idle, and the queue of *p* can be taken in any case

One partition alone can therefore take a one-line instruction every two cycles (0.5 instructions per cycle),
the rate of the adders, and every four cycles while other contexts compete in stage A, as long as one of its
queues is not empty at that time. The returned place is seen by the scheduler's first stage in *q* + 1, the
grant follows in *q* + 2 and the issue in *q* + 3, and the collector hands the instruction over four cycles
after its issue, so it can be taken from the queue from *q* + 8. A place is therefore away for about eight
cycles per instruction. Three places (``MemCredits`` = 3) let one partition alone take up to 3 / 8 = 0.375
instructions per cycle, above the 0.25 that a partition alone needs. Four places would reach the adders' 0.5,
but they add about 8,600 registers to the queues and their credit proof did not close by induction, so the
pipe keeps three. With four partitions the adders limit the pipe to 0.5 instructions per cycle, and each
partition needs an instruction only every eight cycles. With eight warps of a mostly-memory kernel resident in
every partition, ``make test-top-mem_issue_rate`` measured 0.370 instructions per cycle with one partition
alone and 0.500 with four (one sub-core), on the RTL before the intake rule for reclaimed queues. That target
has not been run on the present RTL.

With two sub-cores, one partition has six places in its two queues, and the adders stay the limit for the
pipe as a whole. The two-sub-core run of ``make test-mem`` (one-line loads and stores, memory answering in
1 to 4 cycles, 4,096 cycles) measures 0.445 instructions per cycle for partition 0 from both sub-cores
(904 and 918 taken from sub-cores 0 and 1) and 0.493 for four partitions from both sub-cores (1,381 and
635), against 0.371 and 0.493 for the same traffic from sub-core 0 alone. One instruction in six of this
traffic is reclaimed, and a reclaimed queue waits while an in-budget queue can be taken in the next
cycle, which leaves the adders idle in some cycles.

The uneven split of the four-partition run comes from reclaimed instructions, not from the tie rule.
A copy of the testbench that prints every take, run on the RTL before the intake rule for reclaimed
queues, showed that at 675 of the first 2,000 takes of that traffic, the queue of partition 0 in sub-core 1 was
full but held only reclaimed instructions, so it lost to the in-budget queue of partition 0 in sub-core 0
without a tie. Such a queue holds all three credits of its partition, so sub-core 1 cannot issue the
in-budget instructions that would raise it. The ties between the two queues of partition 0 went 291 and
292 to sub-cores 0 and 1 in the same run.

Trackers
--------

Each sub-core has a tracker of its own, which serves the warps of that sub-core. The coalescer, the tag
table and the load-data buffers send every event of an instruction (its end at the adders, its lines, its
store and error responses and its returned load places) to the tracker of the sub-core that the
instruction, or its tag, came from.

A tracker entry is allocated in the issue cycle of every memory instruction, the lowest free entry of the
warp. That entry is found for every warp from the registers alone, so the late ``issue_i`` only selects the
warp. It keeps what the retire reports (sequence number, PC, reclaimed bit, ``win``, ``wr_kind``, ``rd``), a
count of lines in flight, an error flag and the load signature. ``win`` is copied from ``issue_i.win``.
``trk_avail_o[w]`` is a register that is high while warp *w* has a free entry, and it already counts an
allocation made in the cycle before. The operands of a warp's memory instructions arrive in issue order, so
each warp keeps its allocated entries in a small queue and ``mem_in_i`` takes the oldest.
``store_pending_o[w]`` is a register that is high while warp *w* holds a store entry.

A line is counted in the entry when stage A gathers it. A store line, and a line answered with ``err`` = 1,
is counted done when its response is taken. A load line is counted done, and its lanes signed, only when
the writeback arbiter returns its place, so no load retires or releases its destination before its data is
in the bank. An entry is finished when coalescing is over and its count is zero. Entries retire one per
cycle, in-budget entries before reclaimed ones and, within each class, finished entries before killed ones,
the lowest entry first. A reclaimed entry therefore never delays the retire of an in-budget entry. An entry is
noted as finished or
killed in a register, picked in the next cycle and retired in the one after. The retire and the scoreboard
release (``WR_REG``, ``rd``, for every load, killed ones included) leave together on ``retire_o`` and
``sb_clr_o``. Because the note is one cycle old when the entry is picked, an entry that was noted finished in
the cycle before a flush can be picked in the first cycle of the flush, and it then leaves ``retire_o`` with
its own cause in the second cycle of the flush.

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``cause``
     - ``sig``
   * - every line answered without error
     - ``TRAP_NONE``
     - loads: XOR over the execution mask of each loaded word rotated left by its lane. Stores: 0
   * - ``meta.trap`` from the collector
     - that cause
     - 0
   * - an active lane not word aligned
     - ``TRAP_MISALIGNED`` (no request sent)
     - 0
   * - any response with ``err`` = 1
     - ``TRAP_MEM_ERR``
     - 0
   * - partition flushed
     - ``TRAP_KILLED``, or ``TRAP_FAULT`` when the collector handed the instruction over with it
     - 0

A flushed entry retires killed whatever its other causes, except that a fault from the collector is kept,
so that the instruction whose read halted the partition retires with cause fault. The collector hands every
memory instruction over exactly once, flushed or not, and a unit of a flushed partition arrives with
``TRAP_KILLED`` or ``TRAP_FAULT``. The tracker therefore takes every hand-off, during a flush too, and notes
a fault when it takes the operands, because the flush can drop the instruction from its queue or context
before the coalescer reports its cause. An entry of a flushed partition is noted killed only once its
operands have arrived, so it retires with ``TRAP_FAULT`` when they carry it, whether they arrive before or
during the flush. The flush lasts until the partition is no longer busy, and a waiting entry keeps it busy.

An instruction with an empty execution mask sends nothing and retires with ``TRAP_NONE`` and signature 0.
Load data of a line that returned with ``err`` = 1 is not written. Lines of the same load that returned
without error are written.

Coalescing
----------

Stage A works only from registered state. It picks, among contexts with lines left, the one with the largest
``rank_key(rank[s], part, reclaimed)`` of the cycle before, where *s* is the sub-core whose instruction the
context holds, then the oldest, and skips a context while its partition holds its whole ``tag_quota``,
counting its lines in stage B. So a partition that ranks first in both sub-cores wins whichever sub-core
its instruction came from, and two contexts of equal key, from different sub-cores, are served oldest
first. It takes the lowest remaining lane and
every remaining lane in the same 128-byte line, and copies the lane offsets, the store data and the meta of
the context into the stage B queue of two lines, so the context is free for the next instruction as soon as
its last line is gathered. A line is queued only while stage B has room at the start of the cycle, so
``mem_req_ready_i`` reaches only stage B and the request register. Lines of one partition leave in issue
order, and the lines of one instruction in ascending order of their lowest lane.

Stage B routes lanes to line words, takes a free tag, writes the tag table (with the line's sub-core)
and the lane-offset RAM, and loads the request register one cycle later. The request is presented on
``mem_req_o`` and held, unchanged, until ``mem_req_ready_i``. A stream of accepted requests leaves at one line
per cycle.

A line of an in-budget instruction takes the lowest free tag, and a line of a reclaimed instruction the
highest. The quotas add up to at most the 64 tags, so as long as every partition issues only one class, the
in-budget lines take the same tags as they would without reclaimed work, and the sender's order, which
depends on tag numbers, stays the same for them.

For a store, ``be`` has four bytes set for every word that an active lane of the line writes. When two lanes
write the same word, the higher lane's data is sent. For a load, ``be`` marks the words read and ``data`` is
zero. The line address is ``addr[31:7]`` and word *w* of the line is ``data[32w+31:32w]``.

Responses and the load-data buffer
----------------------------------

``mem_rsp_ready_o`` is 1 in every cycle, and every response is taken. The response stage is shared. A load
line is written into the buffer of its tag's sub-core, and each sub-core's sender then works on its own, so
the load writes of both sub-cores leave in the same cycle and a bank conflict in one sub-core never holds
the other's writes.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *r*
     - response taken, tag looked up, lane offsets read by tag
   * - *r* + 1
     - store or error line: tag freed, line counted done. Load line: data unpacked to its lanes and written
       with the lane mask into the buffer entry of its tag
   * - *s* ≥ *r* + 2
     - the sender picks the load and reads its entry
   * - *s* + 1
     - the tag is freed. The signature of the lanes is formed, and ``ld_wr_o`` is loaded and a place of the
       bank taken, unless the owner is flushed
   * - *s* + 2
     - ``ld_wr_o`` is valid for this one cycle
   * - *f*
     - ``ld_wr_free_i[k]`` returns the place of the oldest write sent to bank *k*
   * - *f* + 1
     - the line is counted done and signed in its tracker entry
   * - *f* + 4
     - ``retire_o`` and ``sb_clr_o``, when that was the last line

Each sub-core has its own ``ksc_mem_ldbuf``. Its buffer is a ``ksc_ram_1r1w`` of one entry per tag holding the
unpacked data and the lane mask, and it sees as buffered only the tags of its own sub-core. Each sender ranks
by its own sub-core's rank, takes the places of its own sub-core's banks and lends ranks to them. The tag
table takes a release from each sender in the same cycle. Two buffers are needed because each sub-core must
read a load in the same cycle, and the buffer macro has one read port. Any tag can belong to either sub-core,
so each buffer keeps an entry for all 64 tags, and the macros are 128 words deep anyway. With two sub-cores
the buffers therefore hold 2 × 128 × 1,056 bits in 34 macros of 128 × 64 bits, 17 more than with one.

In the writeback arbiter each bank has ``LdWrSlots`` = 2 ordinary places for in-budget loads and one reclaim
place for loads whose own class is reclaimed, all free after reset. Each cycle a sender picks one buffered
load whose bank has a free place of the load's kind. In-budget loads come first: a reclaimed load is
dropped or picked only in a cycle in which no in-budget load is dead or ready. Among in-budget loads the
sender takes the class (partition and reclaimed bit) with the largest ``rank_key`` among the ready in-budget
loads of the cycle before, round robin among the tags of that class, and the lowest ready in-budget tag of
any class when that class has no ready load left. In a cycle with no ready in-budget load the class of the
cycle before is kept. A bank with one place left is searched only every other cycle, and without this rule
every pick of such a bank would go to its lowest ready tag. Reclaimed loads keep a best class of their own
by the same rule, and are taken lowest tag first within it, so a reclaimed pick never moves the round-robin
pointer or the class of in-budget loads.

A place is taken when the write is loaded into ``ld_wr_o`` and returned by the pulse on ``ld_wr_free_i[k]``,
or for the reclaim place on ``ld_wr_reclaim_free_i[k]``. A load picked in the cycle before takes its place
only in the cycle after its pick, so in that cycle the sender picks an in-budget load only for a bank with
both ordinary places free, and no reclaimed load at all. This keeps the bank of the picked load out of the
next pick, at the cost of a pick every other cycle for a bank with one place left. Every tag has a register
of its own that says whether its bank has a place of its kind for it (``tag_place_q``). For an in-budget
tag it is loaded from the next place count of the bank that the tag names, as one place free, or two while
an in-budget load is picked in the same cycle. For a reclaimed tag it is loaded from the next state of the
bank's reclaim place, and cleared while a reclaimed load is picked. Each tag also keeps the flush of its
partition (``tag_flush_q``), its own reclaimed bit (``tag_own_q``) and whether its class is the best one of
its kind (``tag_best_q``) in registers. Whether a tag is buffered in this sub-core is kept by
the sender as well (``buffered_q``), set by the write of its data and cleared by its release, so it equals
the table's ``tag_buffered_o`` in every cycle. The table's flags are registers too, loaded from its next tag
states and sub-cores, and only the rank lent to the banks reads them. The search therefore starts from
registers of its own tag, without a select by bank, partition or class, without the widely spread pick
register and without a net from the table. The copies
follow the tag's bank, partition and class of the cycle before. These stay fixed from the cycle after the
take until the tag is free again, and a tag is buffered only several cycles after its take, so the copies of
every buffered tag are current. The picked tag is held twice, as a
number for the look-ups of the next cycle and as one bit per tag (``pick_hot_q``), which leaves it out of the
next search without a decode at the start of that search.

The tag to read is selected from the results of the searches by one bit per search, formed from their any
bits alone. A tag from the pointer on lies among the first of its class, and that among all ready
in-budget tags, so at most one of these bits is set. The read tag differs from the picked one only in cycles
that read nothing. The buffer is built as four slices (lanes 0 to 7, 8 to 15 and 16 to 23 in four macros
each, lanes 24 to 31 with the lane mask in five), and each slice and the pick register take their own copy
of the read tag and read enable, so that no single gate drives the read address of all 17 macros.

The sender works from the flush of the cycle before, and a load of a partition whose flush starts in the
cycle of its pick is dropped in the next cycle instead of sent. The writeback arbiter returns the ordinary
places of a bank in the order the writes were sent, so the pipe keeps a record per bank of the tracker
entry and signature of every write it sent, and one more record for the write in the reclaim place. A
returned ordinary place is counted done on the tracker's port *k*, and a returned reclaim place on port
``NumBanks`` + *k*, so both can come back in one cycle.

``ld_wr_o.owner`` is the instruction's partition, and ``ld_wr_o.own_reclaimed`` its own reclaimed bit. For
an in-budget load, ``ld_wr_o.part`` and ``ld_wr_o.reclaimed`` are the better of the load's own rank and
``ld_lend_o`` of its bank at send time. A reclaimed load carries its own partition with ``reclaimed`` = 1
and is never lent a rank. ``ld_lend_o[k]`` is a register with the best rank among the in-budget loads of
bank *k* still in the pipe, in the buffer or as a presented or outstanding load tag, and ``valid`` = 0 when
there is none, so it never carries a reclaimed class. The writeback arbiter ranks the writes it holds for
bank *k* by this key too, so a write that holds the bank does so at the rank of the in-budget loads waiting
behind it.

A response whose tag is not outstanding, including a tag that is presented but not yet accepted and a tag
that the response taken in the cycle before frees, is dropped and reported on ``unowned_o`` two cycles later
(``unowned`` = 1, ``fault`` = ``FAULT_NONE``, ``part`` = 0).

Tags
----

A tag is taken in stage B, in the cycle the line moves into the request register, so a tag is never held by a
line that is not presented. The tag records its partition and its sub-core, which stay fixed until the tag is
free again, and its slot and tracker entry, which are those of its sub-core. A tag becomes outstanding when
the request is accepted. A store or error tag is freed by its response, and a load tag in the cycle after the
sender picks its data or drops it. ``tags_held_o[p]`` counts the tags of partition *p* that are presented,
outstanding or buffered, for both sub-cores, and a quota bounds the tags of both sub-cores together.

Reset and kill
--------------

After reset the pipe sends no request and drops every response until it has seen ``mem_idle_i`` high once.
Trackers, queues and contexts work as usual in that time, and the first request waits.

While ``part_flush_i[p]`` is high, in both sub-cores:

* every queued instruction of *p*, and every ``mem_in_i`` of *p*, is dropped and its place returned. An
  instruction of *p* taken from its queue in the first cycle of the flush is dropped at the adders;
* the context of *p* and a line of *p* in stage B are dropped;
* a presented request of *p* stays presented until accepted, and its tag is then orphaned;
* every outstanding tag of *p* is orphaned, and is freed by its response, whose data is dropped;
* buffered loads of *p* are dropped one per cycle in each sub-core's buffer from the second cycle of the
  flush, and their tags freed. A load of *p* that was picked in the cycle before is dropped instead of sent;
* a place returned for a write of *p* whose tracker entry has already retired is ignored;
* every other tracker entry of *p* retires once as ``TRAP_KILLED``, or as ``TRAP_FAULT`` when its operands
  arrived with that cause, as soon as its operands have arrived. A hand-off of *p* during the flush is
  matched to its entry like any other (see Trackers, also for an entry that finished just before the
  flush).

A load write of *p* sent in the first cycle of the flush can still be written. It lands in a row of *p*'s own
region, which the region clear of the next enable zeroes.

``part_busy_o[p]`` is high while *p* has a place not free, a tracker entry, a context, a line in stage B or the
request register, a tag, or a load write sent whose ordinary or reclaim place has not come back, in either
sub-core. A kill or
halt therefore ends only after every credit and every bank place of *p* is back in both sub-cores.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - a queue write finds a free place, in each sub-core
     - ``QueueWriteHasRoom``
   * - free, queued and not yet handed over add up to ``MemCredits``, per sub-core and partition
     - ``CreditConserved``
   * - an issue finds a free place, per sub-core and partition
     - ``IssueHasCredit``
   * - a queue is taken whenever one can be taken
     - ``PickWhenEligible``
   * - with two sub-cores, a tie of one partition's two queues goes to the sub-core that did not win that
       partition's last such tie of the same class, and a tie between partitions to the sub-core that did
       not win the last tie between partitions of the same class (sub-core 0 at the first of each), each
       checked against its own record of the winners
     - ``OwnTieAlternates``, ``PartTieAlternates``
   * - in the cycle after a reclaimed take, no queue holding an in-budget instruction has its context free
       and its partition unflushed
     - ``ReclaimedTakeHoldFree``
   * - every context that the coalescer reports free, in an unflushed partition, was foreseen as possibly
       free in the cycle before
     - ``FreeForeseen``
   * - the response port is ready in every cycle after reset
     - ``RspAlwaysReady``
   * - a tag's sub-core stays the same while the tag is held
     - ``TagSubCoreHeld``
   * - a release comes only for a buffered tag of the releasing sub-core, and two releases of one cycle
       name different tags
     - ``ReleaseOnlyBuffered``, ``ReleasesDiffer``
   * - a buffered load never overwrites a load not yet sent
     - ``BufferEntryFree``
   * - a tag is taken only when free
     - ``TakeOnlyFree``, ``TakeFreeTag``
   * - a tag is accepted only when presented, and freed only when outstanding or buffered
     - ``AcceptOnlyPresented``, ``FreeNotRetaken``, ``HeldMatchesTags``
   * - no partition holds more tags than its quota
     - ``QuotaKept``
   * - the presented request is stable until accepted
     - ``RequestStable``
   * - no request before ``mem_idle_i``
     - ``NoRequestBeforeIdle``
   * - free bank places and unreturned writes add up to ``LdWrSlots`` per bank
     - ``BankPlacesConserved``
   * - a load write is picked and sent only with a place, and a place returns only for a write sent
     - ``SendHasPlace``, ``SentHasPlace``, ``FreeHasRecord``
   * - the copies of a buffered tag agree with the place count or reclaim place of its bank, the flush of
       its partition, its own reclaimed bit and the best class
     - ``PlaceFreeMatchesCount``, ``ReclaimPlaceMatches``, ``FlushCopyMatches``, ``OwnCopyMatches``,
       ``BestCopyMatches``
   * - the picked tag held as one bit per tag agrees with its number
     - ``PickHotMatchesTag``
   * - every copy of the read tag and read enable agrees with the picked tag and the send
     - ``ReadTagCopiesMatch``, ``ReadValidCopiesMatch``
   * - the one-line test of the remaining lanes that the look-ahead reads agrees with stage A's last line
     - ``OneLeftMatchesLast``
   * - the buffered flags of the table and of each sender equal the table's tag states and sub-cores
     - ``BufferedCopyMatches`` (in both modules)
   * - no load retires before its places came back
     - ``RetireAfterPlaces``
   * - operands meet the entry issued for them, once, flushed or not
     - ``InHasEntry``, ``InMatchesEntry``, ``OperandsOnce``
   * - a flushed entry retires only after its operands arrived
     - ``KilledAfterOperands``
   * - a reclaimed entry retires only in a cycle with no finished or killed in-budget entry
     - ``BudgetRetiresFirst``
   * - the reclaim place of each bank is either free or holds the record of one write, a reclaimed load is
       picked and sent only with its bank's reclaim place free, and a reclaim place returns only for a
       write sent
     - ``ReclaimPlaceConserved``, ``ReclaimSendHasPlace``, ``ReclaimSentHasPlace``,
       ``ReclaimFreeHasRecord``
   * - a pick is of the kind of its tag, a reclaimed load is dropped or picked only with no in-budget load
       dead or ready, a write to the reclaim place carries its own rank, and no lent rank is reclaimed
     - ``SendKindMatches``, ``ReclaimedAfterBudget``, ``WriteKindMatches``, ``LendNeverReclaimed``
   * - a context reported free while still busy gathers its last line in that cycle
     - ``OneLineFinishes``
   * - an instruction enters only an idle context or one whose last line is gathered in that cycle, the
       raw-address one-line check agrees with the line keys, and the keys of each half agree with its summed
       lines
     - ``InToIdleContext``, ``EarlyOneLine``, ``LowKeysMatchSums``, ``HighKeysMatchSums``

``mem_rsp_ready_o`` is the constant 1, and ``RspAlwaysReady`` keeps it so through later changes. The cover
point ``OwnTieAfterPartTie`` marks a tie of one partition's queues, directly after a tie between
partitions, that goes to the winner of that tie, which one register for both kinds of tie would never
allow. The simulator does not report cover hits, so whether a test reaches it is not known.

Testbench
---------

``make test-mem`` runs ``dv/unit/mem/tb_ksc_mem_pipe.sv`` twice, at ``SubCores`` = 1 (``make test-mem-1``)
and at ``SubCores`` = 2 (``make test-mem-2``). A partition alone must reach at least 0.25 memory
instructions per cycle, and four partitions together at least 0.45, with one-line loads and stores and a
memory that answers in 1 to 4 cycles.

The two-sub-core run repeats every test of the one-sub-core run with each instruction from a random
sub-core, or from a chosen one where a test needs one queue. It then runs random traffic of the same and
different partitions from both sub-cores, checks every credit against the testbench's count per sub-core
and partition while both queues of a partition fill behind a context without tag quota, kills that
partition while both queues are full, holds every bank of sub-core 0 while the loads of sub-core 1 must all
retire, releases the banks of both sub-cores in one cycle and requires load writes to both in one cycle,
measures the memory rate from both sub-cores, and checks that two full queues of one partition at equal
ranks are taken alternately.

The writeback model of each sub-core holds the ordinary places and the reclaim place of every bank apart and
returns each on its own pulse. Every load write is checked against the place of its kind, a write to the
reclaim place must be of a reclaimed load and carry its own rank, an in-budget write never carries a
reclaimed rank, and no bank may lend a reclaimed class. Both runs contain these tests of the reclaim and
flush rules:

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Pass condition
   * - kill before the hand-over of faulted instructions
     - a faulted store, a faulted scattered load and a plain store of partition 3, issued with their
       hand-over 40 cycles later, and the partition killed before any hand-over
     - the faulted store and load retire with ``TRAP_FAULT`` and the plain store with ``TRAP_KILLED``, each
       after its hand-over
   * - intake of reclaimed queues beside in-budget arrivals
     - reclaimed one-line floods of partitions 1 and 2 for 1,500 cycles, with in-budget one-line
       instructions of partitions 0 and 3 from random sub-cores at random times
     - at least 100 reclaimed takes, at least one reclaimed queue held back, and the intake check below
   * - rank lent to held load data
     - four loads of partition 3 to a held bank, in-budget in the first run and reclaimed in the second,
       then an in-budget load of partition 0 to the same bank
     - the in-budget loads fill both ordinary places and are lent, the reclaimed ones fill only the
       reclaim place and nothing is lent for them, and partition 0's rank is lent in-budget

In both runs, every take of the queues is compared with the testbench's own model of the pick. The model
keeps the reclaimed bits of the instructions in each queue from the hand-overs, takes and flushes, and
predicts each take from them, the rank and flush of the cycle before, the free contexts (``ctx_free_i`` of
``ksc_mem_queue``) and, for reclaimed queues, the look-ahead of Instruction queues and credits from the
hand-overs of the cycle and the contexts that may be free next (``ctx_free_next_i``), with the tie records
of each class. It is then compared with the instruction that leaves the queue in the next cycle. The model
follows the queue's actual take, so a wrong take is reported once. In the cycle after every reclaimed take,
the testbench checks from its own queues, ``ctx_free_i`` and the flush that no queue holding an in-budget
instruction could have been taken.

The two-sub-core run ends with two tests of the tie rule, in which partitions flood in-budget loads of
three lines, so that a partition's context is still busy at its next turn:

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Pass condition
   * - two partitions taking turns
     - partition 1 ranked above partition 2 in both sub-cores, both flooding from both sub-cores for 3,000
       cycles
     - both queues of each partition taken, their counts within 2:1 of each other, and at least one tie
       of each partition's queues
   * - a partition ranked first in both sub-cores
     - partition 2 first in both ranks, partitions 0 and 1 second in one sub-core each. Three runs of 3,000
       cycles: partition 2 from sub-core 1 alone against one-line loads and stores of the others from both
       sub-cores, partition 2 from both sub-cores against the same, and three-line loads in all eight queues
     - partition 2 wins every queue turn that it can take and every stage A pick in which its context can
       be picked, and each run meets another context in stage A at least once. The first two runs meet
       another partition's queue at a turn, and in the second the ties of partition 2's queues alternate
       across ties between partitions 0 and 1 and its queues are taken within 2:1

``make test-mem-tie-bugs`` (``dv/unit/mem/tie_bugs.sh``) plants deliberate test bugs in copies of the
queue and the coalescer under ``$(BUILD)/mem/tie_bugs`` and runs the two-sub-core testbench on each copy.
A bug counts as caught only when the run fails with the message of the check named below. These are test
bugs, never switches in the product.

.. list-table::
   :header-rows: 1

   * - Bug
     - Deliberate test bug, in the copy
     - Caught by
   * - T1
     - one tie record for both kinds of tie (the rule before the record per partition)
     - ``OwnTieAlternates``, the pick model, the 2:1 count of two partitions taking turns, and the
       alternation of partition 2's ties
   * - T2
     - the two sub-cores' offers compared by the tie records alone, without their keys
     - partition 2 losing a queue turn
   * - T3
     - stage A picks contexts by age alone
     - partition 2 losing a stage A pick

With T1, the run of two partitions taking turns took partition 1 0 and 499 times from sub-cores 0 and 1,
and partition 2 498 and 0 times. The 2:1 count reports a queue that was never served with a message of its
own, and ``tie_bugs.sh`` accepts either message of that check.

``make test-mem-reclaim-bugs`` (``dv/unit/mem/reclaim_bugs.sh``) plants deliberate test bugs of the reclaim
and flush rules in copies under ``$(BUILD)/mem/reclaim_bugs`` in the same way. R1 runs the two-sub-core
testbench and the others the one-sub-core testbench. These are test bugs, never switches in the product.

.. list-table::
   :header-rows: 1

   * - Bug
     - Deliberate test bug, in the copy
     - Caught by
   * - R1
     - the queue takes reclaimed queues without the look-ahead
     - the intake check and ``ReclaimedTakeHoldFree``
   * - R2
     - the tracker kills a flushed entry before its operands arrive
     - the fault cause of the faulted store and load handed over during the flush
   * - R3
     - the sender lends reclaimed classes to the banks
     - the lend check for a reclaimed class
   * - R4
     - reclaimed tags follow the ordinary places
     - the check of the reclaim place of each reclaimed write

In the last run of ``make test-mem-reclaim-bugs`` every bug was caught with the message named. The checks that partition 2 wins every queue turn and stage A pick pass
with T1, because one tie record also gives a partition ranked first in both sub-cores every turn it enters.

Timing
------

.. list-table::
   :header-rows: 1

   * - Target
     - Worst setup slack at 2.5 ns
     - Worst path
   * - ``make synth`` (whole core)
     - +144.6 ps, layout estimate of the core's own section +59.1 ps
     - outside the pipe, in the slot manager (``held_q`` to ``trap_pc_q``). The estimate's worst path runs
       from ``psel_i`` to ``prdata_o``, and no path of the pipe is among those it lists
   * - ``make synth-unit UNIT=ksc_mem_pipe``
     - +42.3 ps (+142.5 ps between registers), layout estimate +23.0 ps
     - ``mem_in_i``, at the core's input budget, to ``u_queue.credit_q``. Between registers, from
       ``trk_valid_q`` to ``retire_q`` in the tracker of sub-core 1. The estimate's from ``part_flush_i`` to
       ``tag_place_q`` in the load-data buffer of sub-core 1

The first row is of the RTL before the reclaim places, the intake rule for reclaimed queues and the split
search of the sender, and ``make synth`` has not been run on the present RTL. The second row is of the
present RTL at ``SubCores`` = 2 (547 thousand cells). No path of the load-data buffers is among its ten
worst endpoints, and no path runs from the queues through the coalescer back into the queues.

The queues alone were synthesized with ``make synth-unit UNIT=ksc_mem_queue`` (core port budgets). The
row of two sub-cores is of the present RTL. The row of one sub-core is of the queue with a tie record per
partition before the intake rule for reclaimed queues, and it has not been run again.

.. list-table::
   :header-rows: 1

   * - ``ksc_mem_queue``
     - Registers
     - Area (um2)
     - Worst setup slack
     - Layout estimate
     - Worst path
   * - ``SubCores`` = 1
     - 28,726
     - 14,828
     - +486.0 ps
     - +28.8 ps
     - ``ctx_free_i`` to ``read_q``; the estimate's from ``mem_in_i`` into ``place_q``
   * - ``SubCores`` = 2
     - 55,253
     - 28,731
     - +100.4 ps
     - +31.2 ps
     - ``ctx_free_i`` to ``read_q``, also the estimate's

Layout of the sub-modules
~~~~~~~~~~~~~~~~~~~~~~~~~

Each sub-module is laid out on its own with ``make pnr-unit PNR_DESIGN=<module>``, from ``syn/config.mk``
and ``syn/ksc_core.sdc``. Under the core's port budgets (40 % of the period on every input and output),
``ksc_mem_ldbuf`` missed by 350.9 ps from ``tag_buffered_i`` into its pick while its search read that port,
although these nets run between registers of neighbouring sub-modules. With its own buffered flags it
meets them with +200.5 ps, from ``tag_part_i`` to ``part_busy_o`` (``KSC_PORT_BUDGETS=0 make synth-unit
UNIT=ksc_mem_ldbuf``). The tracker and the instruction queues keep the core's budgets. For the coalescer, the tag table and the load-data buffer,
``syn/ksc_core.sdc`` sources the table ``syn/budgets/<module>.tcl``, which sets the largest delay of every
port that joins another of these three sub-modules or the tracker and the queues. The ports of
``ksc_mem_pipe`` itself keep the core's budgets, and every minimum delay stays the core's 20 ps.

``syn/port_budgets.py`` generates the tables from the wiring in ``rtl/mem/ksc_mem_pipe.sv`` and the
netlists of ``make synth-unit`` under the core's budgets, which ``KSC_PORT_BUDGETS=0`` in the environment
gives::

    KSC_PORT_BUDGETS=0 make synth-unit UNIT=ksc_mem_coalescer
    python3 syn/port_budgets.py --top ksc_mem_pipe --rtl rtl/mem/ksc_mem_pipe.sv \
      --units ksc_mem_ldbuf ksc_mem_coalescer ksc_mem_table --synth build/synth \
      --work build/budgets --libs <the slow corner Liberty files of SYN_SLOW_LIBS in syn/syn.mk>

The first line is repeated for the table and the load-data buffer. The script times each port at the slow
corner with ideal clocks (``syn/budget_ports.tcl``), scales every path by 1.2 for wires and adds 250 ps for
the spread of the clock tree and the port buffers of a layout. The arrival of each net between two budgeted
sub-modules is placed in the middle of the time that is left, so the driver's output delay and the receiver's
input delay add up to the period less the uncertainty (2,450 ps), and two layouts that meet their budgets also
meet from register to register. A port that reaches a register or a macro within 200 ps is first given 800 ps
of its own where the net has room, because hold buffers in front of it take the setup time of that path (the
buffer macros ask 50 ps of hold).

A port toward the tracker or the queues gets 1,450 ps, which adds up with their 1,000 ps, wherever the
sub-module's own paths leave 100 ps beyond it. The following ports cannot, so they keep the core's budget
and their nets are met only by the whole pipe's synthesis (``make synth-unit UNIT=ksc_mem_pipe``), not by
the two layouts together:

.. list-table::
   :header-rows: 1

   * - Sub-module
     - Ports
     - Reason
   * - ``ksc_mem_coalescer``
     - ``line_valid_o``, ``line_slot_o``, ``line_entry_o``, ``line_last_o``, ``ctx_free_o``
     - stage A's pick of a context, with the tag count from ``held_i``
   * - ``ksc_mem_coalescer``
     - ``done_valid_o``
     - masked by ``part_flush_i``, which arrives at the core's budget
   * - ``ksc_mem_coalescer``
     - ``inst_i``, ``inst_valid_i``
     - the low half's adders and the line check
   * - ``ksc_mem_coalescer``
     - ``ctx_free_next_o``
     - the line of each context's remaining lanes and the high half's line keys, from registers
   * - ``ksc_mem_table``
     - ``rsp_done_valid_o``
     - masked by ``part_flush_i``
   * - ``ksc_mem_ldbuf``
     - ``part_busy_o``
     - the picked tag's partition

The high half of an instruction at the adders works from registers that the low half loads, and its
alignment is checked with the low half, so no output of the coalescer waits for the adders.
``ctx_free_next_o`` is formed from registers of the coalescer alone, so no path runs from the queues
through the coalescer back into the queues.

``ksc_mem_ldbuf`` is laid out at 30 % utilization instead of 40 % (``syn/config.mk``), so that the hold
buffers in front of its 17 macros find room in the rows beside them. At 35 % its global routing failed on
congestion beside the macros.

The layouts with these budgets gave the following lines of ``make pnr-report`` (slacks in ps, cells with
the hold buffers). Each routed netlist was proved equal to its RTL by ``make eq-unit``.

.. list-table::
   :header-rows: 1

   * - Sub-module
     - Cells
     - Die (um)
     - Setup WC
     - Hold BC
     - Violations
     - Unrouted nets
   * - ``ksc_mem_coalescer``
     - 123,111
     - 169 × 169
     - +149.0
     - +16.2
     - 0
     - 0
   * - ``ksc_mem_ldbuf``
     - 31,720
     - 140 × 140
     - +465.4
     - +12.5
     - 0
     - 0
   * - ``ksc_mem_table``
     - 52,155
     - 111 × 111
     - +35.4
     - +16.7
     - 0
     - 0

The coalescer was routed by the flow's own router and the load-data buffer by the stand-in router
(Implementation, Routing at the macros), whose detailed routing took 47 minutes on two threads with a
peak of 5.6 GB. The worst hold paths at the fast corner run between registers of the same sub-module, from
``bq_q[1133]`` in the coalescer and from ``rec_sig_q[174]`` to ``ld_done_sig_o`` in the load-data buffer.

The tag table was routed by the flow's own router, which left 4 violations at the pins of one macro, and
its routing was then mended in place (``PNR_MEND_FLOW_ROUTE=1``, which ``syn/syn.mk`` sets for this
sub-module). Its worst setup path at WC runs from ``info_q`` to ``tag_part_o``, and its worst hold path at
BC from ``take_tag_i`` to a write address of the offsets macro.

The port budgets of ``syn/budgets`` were generated again from the netlists of the three sub-modules of the
present RTL at ``SubCores`` = 2 (the coalescer and the table with ``SYN_PARAMS`` of ``syn/syn.mk``). Every
net between two of them fits in the period, so no net is split in the middle. The script prints only the nets that are short,
and the margins below, the time between a net's arrival and the latest arrival that its receiver allows,
were printed by a copy of it with one line added:

.. list-table::
   :header-rows: 1

   * - Net
     - From
     - To
     - Margin (ps)
   * - ``take_valid``
     - ``ksc_mem_coalescer``
     - ``ksc_mem_table``
     - 43.4
   * - ``accept_orphan``
     - ``ksc_mem_coalescer``
     - ``ksc_mem_table``
     - 212.2
   * - ``release_tag``
     - ``ksc_mem_ldbuf``
     - ``ksc_mem_table``
     - 317.1
   * - ``buf_wr_data``
     - ``ksc_mem_table``
     - ``ksc_mem_ldbuf``
     - 346.3
   * - ``tag_part``
     - ``ksc_mem_table``
     - ``ksc_mem_ldbuf``
     - 520.1
   * - ``tag_buffered``
     - ``ksc_mem_table``
     - ``ksc_mem_ldbuf``
     - 1,075.3

Under these budgets, ``make synth-unit`` gives the following (``SubCores`` = 2 for the coalescer and the
table, slacks in ps).

.. list-table::
   :header-rows: 1

   * - Sub-module
     - Cells
     - Worst setup slack
     - Between registers
     - Layout estimate
     - Worst path
   * - ``ksc_mem_coalescer``
     - 82,034
     - +151.2
     - +751.1
     - +28.1
     - ``part_flush_i`` to ``take_valid_o``. The estimate's from ``remaining_q`` to ``line_last_o``
   * - ``ksc_mem_ldbuf``
     - 14,713
     - +251.4
     - +251.4
     - +11.1
     - ``pick_hot_q`` to ``tag_place_q``. The estimate's from ``part_flush_i`` to ``ld_wr_q``
   * - ``ksc_mem_table``
     - 28,266
     - +314.8
     - +1,287.0
     - +0.4
     - ``part_flush_i`` to ``rsp_done_valid_o``, also the estimate's

The margin of ``buf_wr_data`` and ``accept_orphan`` is counted after the 800 ps that their receivers keep
for hold buffers. The layouts above are of the one-sub-core RTL.

Limits
------

Each queue place holds a whole warp instruction (addresses and store data), so the queues take
``SubCores`` × ``NumParts`` × ``MemCredits`` registers of about 2,200 bits (12 with one sub-core, 24 with
two). They are too few for a macro, whose 128 words would stay mostly empty, and too large for the
register arrays that synthesis accepts inside ``ksc_ram_1r1w``, so they are plain registers. The second
sub-core's tracker doubles the tracker registers too.

The tags and quotas are shared. A load whose sub-core's bank is blocked keeps its tag in that sub-core's
buffer, and the tag counts against its partition's quota, so many blocked loads of a partition in one
sub-core can leave few tags to the same partition in the other sub-core. The load writes of the other
sub-core are never held, and other partitions keep their own quotas.

A store of a killed partition whose request was presented before the kill is still performed by the
memory, because the request stays presented until accepted.

Reclaimed work never changes the cycle of an in-budget event in the pipe while the memory accepts every
request at once. The request register holds its line until ``mem_req_ready_i``, and stage B holds two lines,
so when the memory lowers ready while a reclaimed line is presented or queued, an in-budget line behind it
waits. A presented request cannot be withdrawn.

The tags of in-budget lines stay those they would take without reclaimed work only while each partition
issues one class. A partition with a budget can issue both classes around a window boundary, and then its
reclaimed lines count against its own quota and can take a tag number that an in-budget line of another
partition would have taken, which can change the order in which the sender serves that line. The same
partition's in-budget lines also share its quota with its reclaimed lines.

Within one rank key the sender serves the buffered tags round robin, not in response order. Its class order
is one cycle old, so a load of a better class that became ready in this cycle waits one cycle. A class that is
not the best is served lowest tag first, so while a better class keeps the sender busy, a high tag of a worse
class waits until the lower tags of its class are gone or its class comes first in the rank.
