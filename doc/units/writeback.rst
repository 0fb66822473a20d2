Writeback arbiter
=================

The writeback arbiter (``ksc_writeback``) takes the results of the INT32 and FMA pipes into two result
pools, writes them to the register banks and the predicate file, and retires them. It also owns the bank
write ports for load data from the memory pipe and for the launch clears of the slot manager. Each pool is
one ``ksc_wb_pool`` of five ordinary entries (``PoolEntries``), one reclaim entry
(``ReclaimPoolEntries``) and one drop entry (``DropPoolEntries``), and the file list is ``rtl/wb/wb.f``.

Reclaimed work (a result whose ``meta.reclaimed`` is set, or a load write with ``own_reclaimed``) has
structures of its own and takes a shared one only in a cycle that no in-budget request wants (see
Reclaimed work). A run in which a partition reclaims slack therefore writes, retires and returns credits
for every other partition in the same cycles as a run in which it does not, apart from the scrub
write-back case under Limits.

Every output leaves from a register, and no output depends combinationally on an input (see Port timing).
The rank is taken one cycle late.

Pools
-----

A pipe delivers an instruction as half 0 (lanes 0 to 15) and then half 1 (lanes 16 to 31) in the next
cycle. Half 0 takes the lowest free entry of its kind in the pipe's pool, a reclaim entry when
``meta.reclaimed`` is set and an ordinary entry otherwise, and half 1 fills the same entry. The entry is
complete, and can drain, from the cycle after half 1. The collector holds a credit for every entry of
each kind, so the pool always has room for a half 0 and a pipe never stalls. The retire signature is
built while the halves arrive, so nothing is computed over 32 lanes when an entry drains.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - *h*
     - half 0 on ``int_rsp_i`` or ``fma_rsp_i``, entry allocated, entry ages from here
   * - *h* + 1
     - half 1 fills the entry
   * - *h* + 2
     - the entry is complete and can be picked
   * - *h* + 3
     - earliest drain: the picked entry is offered and wins its bank or needs none
   * - *h* + 4
     - bank write or predicate write, scoreboard release, retire and credit, all in this cycle

Entries drain in any order. In each cycle a pool picks one complete entry for the next cycle, chosen by
``rank_key`` with the registered rank and then age, and leaves out the entry that drains in the same cycle.
The pick is registered, so the partition state and the rank never reach the write ports in the cycle they
change. The picked entry is offered only while its bank has ``wr_blocked_i`` low, and a new pick is made
every cycle, so a result for a busy bank never holds back one for a free bank. Because a pool drains at
most one entry per cycle, it retires at most one instruction per cycle on its retire lane.

What an entry does when it drains:

.. list-table::
   :header-rows: 1

   * - Entry
     - Write
     - Scoreboard release
     - Retire cause and signature
   * - ``WR_REG``, no trap
     - ``rf_wr_o[dst_bank]``, row ``dst_row``, mask = execution mask, needs the bank
     - ``WR_REG``, ``rd``
     - ``TRAP_NONE``, XOR over mask lanes *l* of the value rotated left by *l*
   * - ``WR_PRED``, no trap
     - ``pred_wr_o[0]`` (INT pool) or ``pred_wr_o[1]`` (FMA pool), index ``rd[1:0]``, mask = execution
       mask
     - ``WR_PRED``, ``rd``
     - ``TRAP_NONE``, bit *l* is the predicate result of mask lane *l*
   * - ``WR_NONE``, no trap
     - none
     - none
     - ``TRAP_NONE``, 0
   * - ``meta.trap`` is ``TRAP_FAULT``, flushed or not
     - none
     - by ``wr_kind``
     - ``TRAP_FAULT``, 0
   * - partition flushed (``part_flush_i``)
     - none
     - by ``wr_kind``
     - ``TRAP_KILLED``, 0
   * - ``meta.trap`` any other cause
     - none
     - by ``wr_kind``
     - ``meta.trap``, 0

An entry of a flushed partition retires killed, whatever its kind and cause, unless its ``meta.trap`` is
``TRAP_FAULT``. The fault is kept so that the instruction whose read or check halted the partition retires
with cause fault.

The drop entry takes a killed reclaimed instruction that the collector sends past the pipe, on
``int_drop_i`` or ``fma_drop_i`` (``pipe_drop_t``, one cycle). The entry is allocated and complete in the
cycle after the drop arrives, ages from the cycle of the drop like an entry from its half 0, holds an empty
mask and a zero signature, and needs no bank. It is picked like a reclaim entry, by its own reclaimed key,
and retires with the cause of its ``meta.trap`` (``TRAP_KILLED``, or ``TRAP_FAULT`` when the instruction
holds a fault), with the scoreboard release of its ``wr_kind``. A drop and a half 0 of either kind can
arrive in the same cycle. The collector holds one drop credit per pool, so the drop entry is always free
when a drop arrives.

A drop entry or a reclaim entry of a flushed partition that needs no bank also leaves beside the pick. Once
it has been complete for a cycle without being the pick, it drains in the first cycle in which its pool
drains no other entry, and retires killed (or faulted) with its release and credit in the next cycle, as a
picked entry would. The lowest such entry goes first. In that cycle the pool's retire lane, release and
credit pulse are idle for every other entry, so no in-budget event moves. A pool takes at most one half 0
every two cycles and one drop every three cycles, and holds seven entries, so it cannot drain in more than
42 cycles in a row (*n* drains need *n* <= 7 + *n*/2 + *n*/3). A killed reclaimed instruction therefore
leaves the pool within 44 cycles of becoming complete, even while ordinary entries keep losing their
banks.

The credit pulse (``int_pool_credit_o``, ``fma_pool_credit_o``, of type ``pool_credit_t``) goes out in
the cycle after the entry drains, with the retire. Its ``ordinary`` bit is set for an ordinary entry, its
``reclaim`` bit for a reclaim entry and its ``drop`` bit for the drop entry, one bit at a time. Every retire record carries the ``win`` of the entry's ``meta``, killed and
trapped ones included, so the record names the scheduler window that counted the issue.

``part_busy_o[p]`` is high while any entry of either pool or any held load write (see Held load writes)
belongs to partition *p*, including a pool entry still waiting for its half 1. It is registered from the
next state of the pools and held writes, so it rises in the cycle after half 0 or the load write arrives
and falls in the cycle after the last of them drains, as the entries themselves do.

Held load writes
----------------

The memory pipe sends at most one load write per cycle on ``ld_wr_i``, and only to a bank for which it
holds a credit. Each bank has ``LdWrSlots`` (2) places, so the memory pipe starts with two credits per bank
after reset. A load write is stored in a place of its bank in the cycle it arrives, and takes part in the
bank arbitration from the next cycle. The places of a bank form a queue, and only its oldest held write,
the head, competes for the bank, so a bank's loads are written in the order received.

A load write with ``own_reclaimed`` set goes instead to the bank's one reclaim place, for which the memory
pipe holds one credit per bank after reset. The reclaim place is returned on ``ld_wr_reclaim_free_o[b]``
with the same timing and the same two ways of leaving as an ordinary place. Ordinary writes never wait
for it, and it is written out of order with the ordinary places of its bank.

The head leaves its place in one of two ways, and in either case ``ld_wr_free_o[b]`` pulses for one cycle
in the next cycle, from a register (``ld_wr_reclaim_free_o[b]`` for the reclaim place):

* it wins the bank, and its write is on ``rf_wr_o[b]`` in the cycle of the pulse;
* its ``owner`` is flushed in the writeback's registered copy of ``part_flush_i``, and it is dropped without
  a write and without taking the bank.

A bank therefore returns at most one place per cycle, and places come back in the order the writes were
sent. Because the flush is taken one cycle late, a load write of a partition can still be written in the
first cycle of the partition's flush. Its row lies in the partition's own region, which the region clear of
the next enable zeroes. A flushed head is dropped at one per cycle, so a bank with two held writes of a
flushed owner returns both places within two cycles of the registered flush.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Event
   * - *t*
     - load write on ``ld_wr_i``, stored in a place of ``ld_wr_i.bank``, ages from here
   * - *t* + 1
     - earliest cycle in which the write is the head and wins the bank or is dropped
   * - *t* + 2
     - bank write on ``rf_wr_o`` (if it won) and ``ld_wr_free_o`` pulse

The head competes with the larger of two keys, both formed by ``rank_key`` with the rank the writeback
uses in that cycle (``rank_i`` of the cycle before):

* its own lent key, from the ``part`` and ``reclaimed`` it carried on ``ld_wr_i``;
* the key of ``ld_lend_i[b]`` when that is valid, which is the best rank among the loads of bank *b* still
  waiting in the memory pipe.

Loads waiting in the memory pipe for a place of bank *b* therefore lend their rank to the write that holds
the place. A held write of a low-ranked partition cannot keep a higher-ranked load out of the bank for longer
than its own turn. The write in the reclaim place competes with ``rank_key`` of its ``owner`` in the
reclaimed class and is never lent a key.

Bank write arbitration
----------------------

Every bank has one write port, and each cycle it is given to one of: the INT pool's offer, the FMA pool's
offer, the head of the bank's held load writes or the launch clear (``clr_req_i[b]``). The grant is
registered and the write leaves on ``rf_wr_o[b]`` in the next cycle. The register file raises
``wr_blocked_i[b]`` one cycle ahead, so a bank with ``wr_blocked_i`` high is granted to nobody. This is how
scrub corrections and injections take their reserved cycles.

Requests are ordinary (the offers of ordinary pool entries and the head of the ordinary places) or
reclaimed (the offers of reclaim entries and the reclaim place). The ordinary requests and the clear are
arbitrated as follows, as if no reclaimed request existed.

1. In the reserved cycle a waiting clear wins. The reserved cycle is the cycle in which a free-running
   four-bit counter, reset to 0, reads 0, which is the first cycle after reset and then every 16th cycle.
   A clear is waiting from the second cycle of its request, so a request that first appears in the
   reserved cycle waits for an idle cycle or the next period.
2. Otherwise the pool offers and the held load write compete by key, the larger key wins, and an equal key
   goes to the older request. A pool entry ages from its half 0 and a load write from the cycle it arrived.
3. A clear also wins any cycle in which no ordinary request wants the bank.
4. A reclaimed request wins only a cycle in which the bank is not blocked, no ordinary request wants it,
   no clear is waiting and the cycle is not reserved. Among reclaimed requests the larger key wins and an
   equal key goes to the older request.

The offer of a pool is its held pick when that is complete, has no trap, writes a register and belongs to
a partition whose ``part_flush_i`` is low. A pick of a flushed partition needs no bank and drains at once
as a killed retire. A pool offer that loses its bank stays in the pool and competes again next cycle. The
pool does not offer another entry in its place in that cycle.

The clear handshake is timed as follows.

.. list-table::
   :header-rows: 1

   * - Request
     - Ready
     - Bank write
   * - clear, granted in cycle *t*
     - ``clr_ready_o[b]`` in cycle *t* + 1, from a register
     - cycle *t* + 1

The clear request must stay valid and unchanged until ``clr_ready_o[b]``. A bank therefore takes at most
one clear every two cycles.

Rank lending
------------

A pool entry that cannot drain holds back everything behind it, including a dispatch of a higher-ranked
partition that needs a pool credit. To bound this, the offer of an ordinary entry competes with a lent key
rather than its own:

* the largest key among the occupied ordinary entries of the pool, complete or still assembling;
* the top key (in budget, position 0) when all five ordinary entries are occupied.

The offer of a reclaim entry competes with its own key. The reclaim entry lends nothing to the ordinary
entries and is lent nothing by them. The writeback sees only its own pools, not the staging queues or
collector units that wait for a credit. A pool with every ordinary entry occupied is therefore taken to
hide a dispatch of the highest-ranked partition. Without this rule,
partition 1 at the lowest rank can fill the INT pool with results for bank 0 while partitions 2 and 3
keep bank 0 busy from the FMA pool and the memory pipe. The INT pool then never drains and partition 0
cannot dispatch an INT instruction. With the rule, the full pool wins the bank within a few cycles, the
freed credit goes to partition 0 at the staging queue, and partition 0's own entry then leads the pool.

Load data is lent a rank by the memory pipe as described in Held load writes. ``ld_wr_i.part`` and
``ld_wr_i.reclaimed`` carry the rank lent at send time, which need not be that of ``ld_wr_i.owner``.

Reclaimed work
--------------

Reclaimed work never changes the cycle of an event of an in-budget result or load, apart from the scrub
write-back case under Limits. Each state that an in-budget decision reads is kept as follows.

.. list-table::
   :header-rows: 1

   * - State
     - Rule
   * - Pool entries and credits
     - reclaimed results take only the reclaim entry and return only the reclaim credit, and killed
       reclaimed instructions sent past the pipe take only the drop entry and return only the drop credit
   * - Pool pick
     - made again each cycle by key, and a reclaimed key is below every in-budget key, so a reclaim entry
       is picked only in a cycle in which no ordinary entry can be picked, and the ordinary pick of the
       next cycle is the one made without it
   * - Lent key
     - taken from ordinary entries only
   * - Bank write port
     - granted to a reclaimed request only in a cycle with no ordinary request and no clear (rule 4)
   * - Reserved-cycle counter and clear wait
     - independent of grants, and a clear is never made to wait by a reclaimed request
   * - Age matrix
     - the reclaim and drop entries and the reclaim place have rows of their own, and an allocation sets
       only its own row and column, so the order among ordinary requests is unchanged
   * - Load places and their credits
     - a reclaimed load write takes only the reclaim place and returns only ``ld_wr_reclaim_free_o``
   * - Retire lanes, scoreboard release, predicate writes
     - one per pool per cycle, used by a reclaim or drop entry only in a cycle in which that pool drains
       no ordinary entry (picked, or beside the pick when killed)
   * - ``part_busy_o``
     - counts a reclaimed result or write only for its own partition

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``int_rsp_i``, ``fma_rsp_i``
     - in
     - pipe results, half 0 then half 1 on consecutive cycles
   * - ``int_drop_i``, ``fma_drop_i``
     - in
     - ``pipe_drop_t``, a killed reclaimed instruction for the pool's drop entry
   * - ``int_pool_credit_o``, ``fma_pool_credit_o``
     - out
     - ``pool_credit_t``, one pulse per drained entry on the bit of its kind (``ordinary``, ``reclaim`` or
       ``drop``)
   * - ``ld_wr_i``
     - in
     - load write, sent only with a place of its kind free in its bank (``own_reclaimed`` selects the
       reclaim place)
   * - ``ld_wr_free_o``
     - out
     - one pulse per bank for each write of an ordinary place written or dropped
   * - ``ld_wr_reclaim_free_o``
     - out
     - one pulse per bank for each write of the reclaim place written or dropped
   * - ``ld_lend_i``
     - in
     - per bank, the best rank of the loads still waiting for it in the memory pipe
   * - ``clr_req_i``, ``clr_ready_o``
     - in, out
     - launch clear of one row per bank, all 32 lanes to zero
   * - ``wr_blocked_i``
     - in
     - bank write port taken by the register file in the next cycle
   * - ``rank_i``
     - in
     - partition rank for ``rank_key``, used one cycle late
   * - ``slot_info_i``
     - in
     - launch ID of the retiring warp
   * - ``rf_wr_o``, ``pred_wr_o``
     - out
     - bank and predicate writes
   * - ``int_sb_clr_o``, ``fma_sb_clr_o``
     - out
     - scoreboard release, same cycle as the retire
   * - ``int_retire_o``, ``fma_retire_o``
     - out
     - retire lanes 0 and 1
   * - ``part_flush_i``, ``part_busy_o``
     - in, out
     - kill or fault flush, partition has pool entries or held load writes

Port timing
-----------

Every output is driven from a register, so no path runs from an input of the writeback to one of its
outputs (Architecture, Unit boundaries). Inputs end in registers as follows.

.. list-table::
   :header-rows: 1

   * - Input
     - First register it reaches
   * - ``int_rsp_i``, ``fma_rsp_i``, ``int_drop_i``, ``fma_drop_i``
     - pool entries, and the next-state ``part_busy_o``
   * - ``ld_wr_i``
     - the places of its bank, and the next-state ``part_busy_o``
   * - ``ld_lend_i``, ``wr_blocked_i``, ``clr_req_i``
     - the bank write and the grant, through the arbitration of this cycle
   * - ``part_flush_i``
     - the pool pick, the retire cause and the registered copy that drops held load writes
   * - ``rank_i``
     - a register, used from the next cycle
   * - ``slot_info_i``
     - the retire record

Assertions
----------

The writeback asserts that no bank is granted while blocked and to at most one source per cycle, that a
waiting clear wins the reserved cycle, that a clear stays valid while it waits, that a load write never
arrives at a bank whose places are full, that no bank ever holds more than ``LdWrSlots`` load writes, that
``ld_wr_free_o[b]`` pulses in exactly the cycles after a head of bank *b* was written or dropped, that a
held write is granted or dropped only as the head of its bank, and that a dropped write belongs to a
flushed owner. For reclaimed work it asserts that a reclaimed request is granted only without an ordinary
request or a live clear at its bank, that the reclaim place is taken only while free and holds only a write
with ``own_reclaimed``, that ``ld_wr_reclaim_free_o[b]`` follows each leave of the reclaim place, and that
each credit pulse is of the kind of the entry that drained, with a drop entry retiring killed or faulted.
The pools assert their assembly order, their one-hot pick, that every used entry holds a result of its own
kind and that the key of a reclaim or drop pick is its own reclaimed key while that of an ordinary pick is
in budget. They also assert that a drop arrives only with a drop entry free, carries a reclaimed
instruction with ``TRAP_KILLED`` or ``TRAP_FAULT``, and needs no bank, and that half 0 never takes a drop
entry.

Testbench
---------

``make test-wb`` runs ``dv/unit/wb/tb_ksc_writeback.sv``. It drives both pipes with credits as the
collector would, with a credit count per kind, and sends load writes as the memory pipe would, with two
ordinary credits per bank that come back on ``ld_wr_free_o`` and one reclaim credit per bank that comes
back on ``ld_wr_reclaim_free_o``. About one result in eight is reclaimed. It computes every expected write and signature from the dispatched values, and checks
each retire, scoreboard release, bank write, predicate write, load write, free pulse and clear. It
covers:

* pool assembly with a mix of register, predicate, no-write and trapping results, and an out-of-order drain
  past a blocked bank;
* random bank conflicts with load data, clears and blocked cycles, with every load write of a bank written
  in the order sent and one free pulse for each;
* a clear that must wait for the reserved cycle under a full load stream;
* a flush with results held in both pools and load writes held in several banks, in which every held write
  of the flushed owner is dropped with a free pulse, and none of them is granted the bank from the second
  cycle of the flush;
* the pool rank lending case above, which must retire partition 0's result within 24 cycles;
* a partition 3 load write held for bank 0 that must win over a partition 2 pool offer once ``ld_lend_i[0]``
  lends it the rank of partition 0, and lose to it without the lend;
* the retire record's ``win`` equal to the ``meta.win`` dispatched, on both lanes;
* a credit of the kind of each retired result;
* for each reclaimed retire, that every ordinary entry of its pool that could be picked two cycles
  before drained in the cycle before, and for each reclaimed register or load write, that no ordinary held
  load write and no clear wanted the bank in the grant cycle;
* two reclaimed results that drain through the reclaim entry and its single credit while all five ordinary
  entries wait for a blocked bank;
* a reclaimed result and a reclaimed load for bank 0 beside a stream of in-budget results and loads to it,
  in which in-budget loads must be written while the reclaim place is held;
* reclaimed load writes dropped by a flush;
* drops on both pools, at random in the bank-conflict traffic and under a flush, and in a directed case for
  every ``wr_kind`` with ``TRAP_KILLED`` and ``TRAP_FAULT``, alone and beside an ordinary or a reclaimed
  half 0 in the same cycle, each of which must retire 3 cycles after the drop into an idle pool with a zero
  signature, no bank or predicate write, the release of its ``wr_kind`` and only the ``drop`` credit bit,
  while the half 0 beside it still retires 4 cycles after its arrival;
* a drop that drains while all five ordinary entries wait for a blocked bank.

``make test-wb`` also runs ``make test-wb-reclaim`` (three seeds), the testbench
``dv/unit/wb/tb_ksc_wb_reclaim.sv``. Two writeback arbiters take the same in-budget INT and FMA results
against ordinary credits, and the same load writes against ``ld_wr_free_o``. Both also see the same clears,
blocked cycles, lends and rank. The second one also takes reclaimed results into its reclaim entries against
the reclaim credit, and load writes with ``own_reclaimed`` set against ``ld_wr_reclaim_free_o``, fitted into
cycles that the in-budget traffic leaves free, and drops of killed or faulted instructions in any cycle,
beside in-budget half 0s. The reclaiming partition is flushed now and then. In every
cycle the retire records, scoreboard releases, predicate and bank writes of in-budget results, ordinary
credits, ``ld_wr_free_o``, ``clr_ready_o`` and the other partitions' ``part_busy_o`` must be equal in both.
Every reclaimed result and load must be written and retired in the second arbiter, or retired killed or
dropped under a flush.

Every clear write is checked in the cycle of its ``clr_ready_o``, and a clear that waited since the cycle
before an unblocked reserved cycle must be acknowledged in the cycle after it.

Limits
------

A load write spends at least one cycle in its place before it can win the bank, so each place is reused at
most once every three cycles when the memory pipe sends again in the cycle of the pulse, and one bank takes
at most two load writes in three cycles. Loads spread over the four banks are needed to reach the memory
response rate.

The places, three per bank, hold whole rows in flip-flops, which makes them the larger part of the unit's
registers. The synthesis figures of the unit (``make synth-unit UNIT=ksc_writeback``) are given in
Implementation, Results.

A reclaimed write that reaches a bank in the cycle in which the register file first offers a scrub
write-back to it makes the write-back wait a cycle, and the bank is then blocked for one more cycle. This
happens only after a single-bit error in that bank, and can delay an in-budget write by a cycle. The
writeback cannot see the write-back before the cycle in which it is loaded.

The reserved cycle is counted locally. It is not aligned with the register file's own reserved slot, so a
clear can lose a reserved cycle to a scrub write and then waits for an idle cycle or the next period.
The testbench runs the unit alone. At the top level, partitions 1 to 3 aim every result and load at one
bank in ``make test-top-isolation_onebank``.
