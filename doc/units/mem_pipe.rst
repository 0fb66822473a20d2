Memory pipe
===========

The memory pipe (``ksc_mem_pipe``) executes ``LDG``, ``STG``, ``LDS`` and ``STS``. It keeps a tracker of
four entries per warp, one coalescing context per partition, and a 64-entry table of outstanding line
requests with a tag quota per partition. It unpacks load data to the lanes that asked for it and retires
each memory instruction on the memory retire lane. It has three parts: the trackers and retire logic in
``ksc_mem_pipe``, address generation and coalescing in ``ksc_mem_coalescer``, and the outstanding table
and response path in ``ksc_mem_table``. The file list is ``rtl/mem/mem.f``.

Trackers
--------

A tracker entry is allocated in the issue cycle of every memory instruction (``issue_i`` with
``inst.pipe`` = ``PIPE_MEM``), the lowest free entry of the warp. It keeps what the retire reports
(sequence number, PC, reclaimed bit, ``wr_kind``, ``rd``), a count of lines in flight, an error flag and
the load signature. ``trk_avail_o[w]`` is a register that is high while warp *w* has a free entry, and it
already counts an allocation made in the cycle before. The operands of a warp's memory instructions arrive
in issue order, so each warp keeps its allocated entries in a small queue and ``mem_in_i`` takes the
oldest. ``store_pending_o[w]`` is a register that is high while warp *w* holds a store entry.

An entry is finished when coalescing is over and its line count is zero. Finished entries retire one per
cycle, the lowest entry first and entries of flushed partitions last. An entry is noted as finished or
killed in a register, picked in the next cycle and retired in the one after. Because the note is one
cycle old when the entry is picked, an entry that finished just before a flush can still retire normally
in the first cycle of the flush. The retire and the scoreboard release (``WR_REG``, ``rd``, for every
load, killed ones included) leave together on ``retire_o`` and ``sb_clr_o``.

Memory credits
--------------

Each partition has ``MemCredits`` places in the pipe (one, its coalescing context). ``mem_credit_o[p]`` is a
register that gives the free places of partition *p*, and the scheduler issues a memory instruction of *p*
only while the credit exceeds the memory instructions of *p* that it has granted or issued and the credit
does not show yet. A place is taken in the issue cycle and stays taken while the collector reads the
operands and while the context coalesces. It is returned in the cycle in which the context is idle with no
line of the partition left in stage B, and it is visible on ``mem_credit_o`` one cycle later. A flush of *p*
returns every place of *p* at once. A collector unit therefore never holds a memory instruction that its
context cannot take, and a partition that mixes memory and compute warps keeps issuing its compute warps
while its context is busy.

The credit is returned when the context has finished, not at the hand-off, because the context is the only
place. The next instruction of the partition therefore issues only after the context has finished, and
its operand read does not overlap the coalescing of the one before. Partitions coalesce in parallel, so
this limits one partition's memory rate only, never the line rate of the pipe.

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
     - ``TRAP_KILLED``
     - 0

An instruction with an empty execution mask sends nothing and retires with ``TRAP_NONE`` and signature 0.
Load data of a line that returned with ``err`` = 1 is not written. Lines of the same load that returned
without error are written.

Pipeline
--------

A context takes a new instruction only when it was idle in the cycle before, no line of its partition
is in stage B, and the shared adders are free. ``ctx_ready_o`` is a register. The collector uses it one
cycle late, so a flag must fall only in the cycle after an instruction was taken on ``mem_in_i`` or after
the partition's flush ended, which the coalescer's rule gives. The 16 adders serve one
context for two cycles, so the pipe takes at most one instruction every two cycles, and a partition
starts its next instruction only after the previous one has sent its last line.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *m*
     - ``mem_in_i`` written into the context of ``meta.part``, lanes 0 to 15 into the adder registers
   * - *m* + 1
     - lanes 0 to 15: address plus ``imm``, alignment check
   * - *m* + 2
     - lanes 16 to 31: address plus ``imm``, alignment check. A trap, a misaligned lane or an empty mask
       ends the instruction here
   * - *m* + 3
     - stage A: pick a context, take its lowest remaining lane and every remaining lane in the same
       128-byte line, queue the line in stage B
   * - *m* + 4
     - stage B, head of a two-line queue: route lanes to line words, take the lowest free tag, write the
       outstanding table and the lane offsets RAM
   * - *m* + 5
     - the request is presented on ``mem_req_o`` and held, unchanged, until ``mem_req_ready_i``

Stage A works only from registered state. It queues a line while the stage B queue has a free
entry at the start of the cycle, so ``mem_req_ready_i`` reaches only stage B and the request register.
The tracker counts a line, and notes the last one, one cycle after stage A. Stage A picks, among
contexts with lines left, the one with the largest ``rank_key(rank_i, part,
reclaimed)``, then the oldest. A context is skipped while its partition holds its whole
``tag_quota``, counting the lines in stage B. Each cycle one line can move into the request register, so
a stream of accepted requests leaves at one line per cycle. Lines of one partition leave in issue order.

For a store, ``be`` has four bytes set for every word that an active lane of the line writes. When two
lanes write the same word, the higher lane's data is sent. For a load, ``be`` marks the words read and
``data`` is zero. The line address is ``addr[31:7]`` and word *w* of the line is ``data[32w+31:32w]``.

Tags
----

A tag is taken in stage B, in the cycle the line moves into the request register, so a tag is never held
by a line that is not presented. ``tags_held_o[p]`` counts the tags of partition *p* that are presented or
outstanding. A tag becomes outstanding when the request is accepted and is freed by its response.

Responses
---------

The response path is pipelined and takes one response per cycle. Load data waits for its bank in a write
queue of four entries, so a bank conflict holds the port only once that queue is full.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - *r*
     - response accepted, tag looked up, lane offsets RAM read by tag
   * - *r* + 1
     - tag freed. A store or error line is counted done. Load data is unpacked to its lanes and written
       into the write queue
   * - *r* + 2
     - the oldest queued load is presented on ``ld_wr_o`` until ``ld_wr_ready_i``. The line is counted
       done and its lanes signed in the cycle after it is written, because ``ld_wr_ready_i`` arrives late
   * - done + 1
     - the count is zero and the entry is noted as finished
   * - done + 2
     - the entry is picked
   * - done + 3
     - ``retire_o`` and ``sb_clr_o``

A load response takes a place in the write queue when it is accepted, so ``mem_rsp_ready_o`` is computed
from registers only. It is low while the queued loads and the load in the register of cycle *r* + 1 fill
all four places, and high otherwise. It does not depend on ``ld_wr_ready_i`` or on the tag of the response.
With ``ld_wr_ready_i`` high, a load occupies at most two places, so the port takes a response in every
cycle (``make test-mem`` measures 1.000 responses per cycle over 2,048 cycles).

Load writes leave in the order their responses were accepted. A store or error line is counted done in
cycle *r* + 1, on its own port into the trackers, so it never waits behind queued load writes and may
finish before loads accepted earlier. A response whose tag is not outstanding, including a tag that is
presented but not yet accepted and a tag that the response accepted in the cycle before frees, is accepted,
dropped and reported on ``unowned_o`` two cycles later (``unowned`` = 1, ``fault`` = ``FAULT_NONE``,
``part`` = 0).

A load write that waits for a bank holds every write behind it and, once the queue is full, the responses
of every partition. ``ld_wr_o.part`` and ``ld_wr_o.reclaimed`` therefore carry a lent rank: the largest
``rank_key`` among the owners of the queued loads and of the load in the response register, and every
partition that holds an outstanding tag. Tags and loads of reclaimed instructions lend the reclaimed key.
The lent partition and reclaimed bit are registered, so they follow ``rank_i``, the queue and the
outstanding tags one or two cycles late.

Reset and kill
--------------

After reset the pipe sends no request and accepts and drops every response until it has seen
``mem_idle_i`` high once. Trackers and contexts work as usual in that time, and the first request waits.

While ``part_flush_i[p]`` is high:

* ``ctx_ready_o[p]`` is high and a ``mem_in_i`` of *p* is dropped;
* the context of *p* and a line of *p* in stage B are dropped;
* a presented request of *p* stays presented until accepted, and its tag is then orphaned;
* every outstanding tag of *p* is orphaned, and is freed by its response, whose data is dropped;
* load writes of *p* in the write queue are dropped. One at the head leaves at once, one behind another
  partition's write leaves when it reaches the head, one per cycle, and is never presented;
* every memory credit of *p* is returned;
* every tracker entry of *p*, with or without its operands, retires once as ``TRAP_KILLED``.

``part_busy_o[p]`` is high while *p* holds a tag, a tracker entry, a context, a line in stage B or the
request register, or an entry of the write queue.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - a tag is taken only when free
     - ``TakeOnlyFree``, ``TakeFreeTag``
   * - a tag is accepted only when presented, and freed only when outstanding
     - ``AcceptOnlyPresented``, ``FreeNotRetaken``, ``HeldMatchesTags``
   * - the presented request is stable until accepted
     - ``RequestStable``
   * - no partition holds more tags than its quota
     - ``QuotaKept``
   * - no request before ``mem_idle_i``
     - ``NoRequestBeforeIdle``
   * - load data is stable until written
     - ``LoadWriteStable``
   * - a load is queued only with a free place, and the port is held only when no place is left
     - ``PushHasRoom``, ``RspHeldOnlyWhenFull``
   * - operands meet the entry issued for them
     - ``InHasEntry``, ``InMatchesEntry``
   * - every credit is free, waiting for operands or coalescing, never lost or counted twice
     - ``CreditConserved``, ``IssueHasCredit``, ``HandOffToFreeContext``

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``mem_req_valid_o``, ``mem_req_o``, ``mem_req_ready_i``
     - out, out, in
     - line requests, registered
   * - ``mem_rsp_valid_i``, ``mem_rsp_i``, ``mem_rsp_ready_o``
     - in, in, out
     - line responses in any order
   * - ``mem_idle_i``
     - in
     - no response of an earlier run is left
   * - ``part_cfg_i``, ``rank_i``, ``slot_info_i``
     - in
     - tag quotas, partition rank, launch ID for the retire
   * - ``issue_i``, ``trk_avail_o``, ``store_pending_o``
     - in, out, out
     - tracker allocation and state per warp
   * - ``mem_in_i``, ``ctx_ready_o``
     - in, out
     - operands from the collector
   * - ``mem_credit_o``
     - out
     - free places per partition, toward the scheduler
   * - ``ld_wr_o``, ``ld_wr_ready_i``
     - out, in
     - load data toward the writeback
   * - ``sb_clr_o``, ``retire_o``
     - out
     - scoreboard release and memory retire lane
   * - ``part_flush_i``, ``part_busy_o``, ``tags_held_o``
     - in, out, out
     - kill and fault flush, partition state
   * - ``unowned_o``
     - out
     - response with a tag that is not outstanding

Testbench
---------

``make test-mem`` runs ``dv/unit/mem/tb_ksc_mem_pipe.sv`` against a memory model that performs each request
when it accepts it and answers after 1 to 400 cycles, out of order. Every instruction uses its own 4 KB
region, so each request maps back to one instruction. Expected lines, byte enables, store data, load data
and signatures are computed from the lane addresses and the model's memory. The test covers stale responses
before ``mem_idle_i``, coalesced, scattered, three-line and same-word patterns, a line rate of one request
per cycle, misaligned, trapped and empty instructions, random traffic with backpressure on both ports, error
responses and quotas of 2 to 32, unknown tags, a duplicate response in the cycle right after the one that
frees its tag, a kill while a request is presented with ``mem_req_ready_i``
low, a kill in mid-traffic, the rank lent to held load data by in-budget and by reclaimed tags, and a reset
in mid-traffic followed by the stale responses of the run before it.

The testbench issues a memory instruction only while its partition has a credit. The response rate section
issues 96 scattered loads of 32 lines each over the four partitions and answers every request in 1 to 4
cycles, so responses arrive back to back. It runs once with ``ld_wr_ready_i`` high in half of the cycles,
checking every load write, and once with ``ld_wr_ready_i`` always high. The second run must accept at least
0.9 responses per cycle over 2,048 cycles and must never hold the port. Both figures are printed.

Limits
------

The trackers hold their retire fields in flops, about 13,000 bits. The orphan marks on tags and on the
presented request are only needed if a flush ends while the partition still holds a tag, which the partition
state machine does not allow. The unit test cannot tell them apart from the flush gating.

A store of a killed partition whose request was presented before the kill is still performed by the
memory, because the request stays presented until accepted.

A killed load write behind another partition's write waits until it reaches the head of the write queue,
so the end of a kill can wait for the writes of other partitions queued ahead of it.

The context orders partitions by the rank of the cycle before, because ``rank_i`` arrives late in the
cycle.
