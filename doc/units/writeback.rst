Writeback arbiter
=================

The writeback arbiter (``ksc_writeback``) takes the results of the INT32 and FMA pipes into two result
pools, writes them to the register banks and the predicate file, and retires them. It also owns the bank
write ports for load data from the memory pipe and for the launch clears of the slot manager. Each pool is
one ``ksc_wb_pool`` of five entries (``PoolEntries``), and the file list is ``rtl/wb/wb.f``.

Every output toward the register file, the scoreboard, the collector, the slot manager and retirement
leaves from a register, and the rank is taken one cycle late. The one exception is the ready of the load
write (see Bank write arbitration).

Pools
-----

A pipe delivers an instruction as half 0 (lanes 0 to 15) and then half 1 (lanes 16 to 31) in the next
cycle. Half 0 takes the lowest free entry of the pipe's pool and half 1 fills the same entry. The entry is
complete, and can drain, from the cycle after half 1. The collector holds a credit for every entry, so the
pool always has room for a half 0 and a pipe never stalls. The retire signature is built while the halves
arrive, so nothing is computed over 32 lanes when an entry drains.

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
   * - ``meta.trap`` not ``TRAP_NONE``
     - none
     - by ``wr_kind``
     - ``meta.trap``, 0
   * - partition flushed (``part_flush_i``)
     - none
     - by ``wr_kind``
     - ``TRAP_KILLED``, 0

The credit pulse (``int_pool_credit_o``, ``fma_pool_credit_o``) goes out in the cycle after the entry
drains, with the retire.
``part_busy_o[p]`` is high while any entry of either pool belongs to partition *p*, including an entry
still waiting for its half 1.

Bank write arbitration
----------------------

Every bank has one write port, and each cycle it is given to one of: the INT pool's offer, the FMA pool's
offer, the load write (``ld_wr_i``) or the launch clear (``clr_req_i[b]``). The grant is registered and
the write leaves on ``rf_wr_o[b]`` in the next cycle. The register file raises ``wr_blocked_i[b]`` one
cycle ahead, so a bank with ``wr_blocked_i`` high is granted to nobody.

1. In the reserved cycle a waiting clear wins. The reserved cycle is the cycle in which a free-running
   four-bit counter, reset to 0, reads 0, which is the first cycle after reset and then every 16th cycle.
   A clear is waiting from the second cycle of its request, so a request that first appears in the
   reserved cycle waits for an idle cycle or the next period.
2. Otherwise the pool offers and the load write compete by key, the larger key wins, and an equal key
   goes to the older request. A load write ages from the first cycle it is presented.
3. A clear also wins any cycle in which no pool offer and no load write want the bank.

The offer of a pool is its held pick when that is complete, has no trap and writes a register. A pick of a
partition whose ``part_flush_i`` is high takes part like any other, so that the flush does not reach
``ld_wr_ready_o``. If it wins, it drains without a write and the bank stays unused for that cycle. A pool offer
that loses its bank stays in the pool and competes again next cycle. The pool does not offer another entry
in its place in that cycle.

The two handshakes are timed as follows.

.. list-table::
   :header-rows: 1

   * - Request
     - Ready
     - Bank write
   * - load write, presented in cycle *t*
     - ``ld_wr_ready_o`` in cycle *t*, the cycle of the grant
     - cycle *t* + 1
   * - clear, granted in cycle *t*
     - ``clr_ready_o[b]`` in cycle *t* + 1, from a register
     - cycle *t* + 1

The clear request must stay valid and unchanged until ``clr_ready_o[b]``. A bank therefore takes at most
one clear every two cycles.

``ld_wr_ready_o`` is formed from registers and three late terms: ``ld_wr_i.valid``, ``ld_wr_i.bank`` and
``wr_blocked_i`` of that bank. For each bank, the arbiter decides from registers whether a load write there
would lose, to a waiting clear in the reserved cycle or to the winning pool offer by key and age. The load
write's key uses ``ld_wr_i.part`` and ``ld_wr_i.reclaimed`` of the cycle before, as the rank is used, so
the lent rank of the memory pipe reaches the arbitration one cycle later than it is presented. The paths
from the memory pipe's write queue and from the register file's blocked flag still pass through the
arbiter into the memory pipe, so they cross two unit boundaries (see Limits).

Rank lending
------------

A pool entry that cannot drain holds back everything behind it, including a dispatch of a higher-ranked
partition that needs a pool credit. To bound this, the offer of a pool competes with a lent key rather than
its own:

* the largest key among all occupied entries of the pool, complete or still assembling;
* the top key (in budget, position 0) when all five entries are occupied.

The writeback sees only its own pools, not the staging queues or collector units that wait for a credit.
A full pool is therefore taken to hide a dispatch of the highest-ranked partition. Without this rule,
partition 1 at the lowest rank can fill the INT pool with results for bank 0 while partitions 2 and 3
keep bank 0 busy from the FMA pool and the memory pipe. The INT pool then never drains and partition 0
cannot dispatch an INT instruction. With the rule, the full pool wins the bank within a few cycles, the
freed credit goes to partition 0 at the staging queue, and partition 0's own entry then leads the pool.

Load data is lent a rank the same way by the memory pipe, which sees the tags behind its response port.
``ld_wr_i.part`` and ``ld_wr_i.reclaimed`` therefore carry the partition and reclaimed bit whose rank the
write takes, which need not be the owner of the data (see the memory pipe).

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
   * - ``int_pool_credit_o``, ``fma_pool_credit_o``
     - out
     - one pulse per drained entry
   * - ``ld_wr_i``, ``ld_wr_ready_o``
     - in, out
     - load data, granted in the cycle ready is high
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
     - kill or fault flush, partition has pool entries

Testbench
---------

``make test-wb`` runs ``dv/unit/wb/tb_ksc_writeback.sv``. It drives both pipes with
credits as the collector would, computes every expected write and signature from the dispatched values,
and checks each retire, scoreboard release, bank write, predicate write, load write and clear. It covers
pool assembly with a mix of register, predicate, no-write and trapping results, an out-of-order drain past
a blocked bank, random bank conflicts with load data, clears and blocked cycles, a clear that must wait for
the reserved cycle under a full load stream, a flush with results held in both pools, and the rank lending
case above, which must retire partition 0's result within 24 cycles. A last case drains a partition 0
result from the INT pool past a partition 3 result held for bank 0, so the freed entry still holds
partition 0. The held result must then lose bank 0 to a partition 1 load write offered in the same cycle,
whose lent rank is presented one cycle ahead, and in a second run to a younger partition 2 result of the
FMA pool, and be written in the next cycle. Every clear write is checked in the cycle of its
``clr_ready_o``, and a clear that waited since the cycle before an unblocked reserved cycle must be
acknowledged in the cycle after it.

Limits
------

``ld_wr_ready_o`` follows ``ld_wr_i`` and ``wr_blocked_i`` in the same cycle, against the rule of
``doc/architecture.rst`` (Unit boundaries). It cannot leave from a register without a change to the memory
pipe. A ready given one cycle after the grant lets at most one load write through every two cycles,
below the 0.9 responses per cycle that ``make test-top-mem_rate`` requires. A load write taken into a holding entry
of the arbiter could still lose its bank for many cycles, while the memory pipe counts the line done in the
cycle after the handshake and releases the scoreboard three cycles later. A registered ready needs a
written signal from the arbiter into the memory pipe's done count.

The reserved cycle is counted locally. It is not aligned with the register file's own reserved slot, so a
clear can lose a reserved cycle to a scrub write and then waits for an idle cycle or the next period.
The testbench runs the unit alone. The top-level isolation test with partitions 1 to 3 writing one bank
has not been run.
