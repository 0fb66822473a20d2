Fetch and decode
================

The fetch unit (``ksc_fetch``) keeps a two-entry buffer of decoded instructions for each of the 32 warp
slots and refills it from the instruction cache. It contains the fetch arbiter, a request register, a table
of 64 fetch tags, a response register, two decoders (``ksc_decode``, one for each half of a 128-bit line) and
the per-warp buffers, PCs and epochs. The file list ``rtl/fetch/fetch.f`` names ``ksc_decode``,
``ksc_fetch`` and the scoreboard (``ksc_scoreboard``), which is described in its own page.

Pipeline
--------

A warp wants a fetch when ``warp_ready_i`` is high, its buffer is empty, it has no fetch in flight, it is not
waiting for a control instruction and its partition is not flushed. The want bits are registered from the
state that the warp will have after the current clock edge, so the arbiter starts from flops. The table
gives the earliest timing, where *e* is the cycle of the event that makes the warp want a fetch (the pop
of its last entry, a resolution or a response that leaves it empty).

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *e*
     - the want bit of the warp is computed from its next state and registered
   * - *e* + 1
     - the arbiter picks one wanting warp and the lowest free tag, and loads the request register
   * - *e* + 2
     - ``icache_req_valid_o`` is high with the line address and tag, and stays high and stable until
       ``icache_req_ready_i``
   * - *r*
     - the I-cache returns the line, and the tag record and the warp's register count are registered
       with it. ``icache_rsp_ready_o`` is always high once the unit is out of reset.
   * - *r* + 1
     - the epoch is compared, both instructions are decoded and the buffer is written
   * - *r* + 2
     - ``head_valid_o`` and ``head_o`` show the new head, and the tag and ``fetch_busy_o`` are free

A warp whose ``warp_ready_i`` rises in cycle *e* follows the same table. A new request can be loaded in the
cycle the previous one is accepted, so one request per cycle leaves when the I-cache keeps
``icache_req_ready_i`` high. An issue in cycle *t* pops the head, and the next entry is at the head in
*t* + 1. ``head_o`` and ``head_valid_o`` are flop outputs.

The scoreboard registers its hazard check, so it needs the head of the next cycle before the clock edge.
Fetch gives it as two values per warp, because the issue that would choose between them belongs to the
scheduler and must not pass through fetch to reach the scoreboard.

.. list-table::
   :header-rows: 1

   * - Output
     - Value
     - Head in the next cycle when
   * - ``head_next_o[w]``
     - the decoded response entry when a response fills the buffer of *w*, the head otherwise
     - *w* does not issue
   * - ``head_after_pop_o[w]``
     - the second buffer entry
     - *w* issues

Both are meaningless when the next head is not valid. A response and an issue never meet in one warp,
because a response fills only an empty buffer and an issue pops only a valid head.

Fetch arbiter
-------------

The arbiter ranks a wanting warp by ``rank_key(rank_i, part, !rank_i.in_budget[part])`` of its partition
and then by age. A warp of a partition past its budget therefore goes after every warp of an in-budget
partition. Among partitions of the same class the highest-ranked one wins, and the oldest warp inside it
(``age_older_i``) goes first. Two warps of equal key that the age matrix does not order, which happens only
for slots never launched, are ordered by slot number. The key of each warp is registered, so a change of
``rank_i`` orders fetches from the next cycle on.

The arbiter keeps no state between cycles apart from the registered keys and want bits, and a request
register that is accepted frees in the same cycle. A fetch of a partition past its budget therefore only
takes a cycle in which no in-budget warp wanted a fetch. It takes one of the 64 tags, but every warp holds
one tag at most, so a tag is always free for the 32 warps.

Because the want bits are a cycle old, the winner is checked against ``warp_ready_i`` and
``part_flush_i`` of the current cycle before the request register is loaded. A winner that has exited or
whose partition is now flushed loads nothing, and the register stays empty for that cycle.

The request address is the fetch PC with its four low bits cleared. A tag is marked busy when its request
is loaded into the request register, which is one cycle ahead of the acceptance that the contract names,
and stays busy until its response has been processed in *r* + 1. The tag record holds the slot,
partition, epoch and fetch PC of the request. It is copied from the request register at the end of the
first cycle the request is presented, which is before any response can arrive.

Instruction buffer
------------------

A response fills the empty buffer of its warp as follows.

.. list-table::
   :header-rows: 1

   * - Response
     - Entries
     - Next fetch PC
   * - ``err`` = 0, fetch PC bit 3 = 0
     - both instructions, the lower one at the head
     - the next line
   * - ``err`` = 0, fetch PC bit 3 = 1
     - the upper instruction only
     - the next line
   * - ``err`` = 1
     - one entry at the fetch PC with trap ``TRAP_FETCH_ERR``
     - the next line

A warp has one fetch in flight at most, and a buffer is refilled only when it is empty, so a response
always finds its buffer empty. The unit asserts this.

Control instructions and flushes
--------------------------------

When ``issue_i`` carries a ``PIPE_CTRL`` instruction (trapping ones included), the warp stops fetching
until ``ctrl_done_i`` names it. The buffer and PC then change as the table shows. A flush clears the
buffer in the same clock edge, so the new state is visible in the cycle after the event.

.. list-table::
   :header-rows: 1

   * - Event
     - Buffer
     - Epoch
     - Fetch PC
   * - ``warp_init_i``
     - cleared
     - +1
     - ``warp_init_i.pc``
   * - ``ctrl_done_i``, redirect = 1, head PC equals ``ctrl_done_i.pc``
     - kept
     - unchanged
     - unchanged
   * - ``ctrl_done_i``, redirect = 1, any other case (empty buffer included)
     - cleared
     - +1
     - ``ctrl_done_i.pc``
   * - ``ctrl_done_i``, redirect = 0
     - kept
     - unchanged
     - unchanged
   * - ``part_flush_i[p]`` high, for every warp of partition *p*
     - cleared every cycle
     - +1 in the first cycle
     - unchanged

A response is written into the buffer only when its tag is busy, its epoch equals the warp's epoch and no
flush of the warp happens in the same cycle. Every other response is accepted and dropped. While
``part_flush_i[p]`` is high the warps of *p* send no request, and their buffers stay empty. Requests
already presented stay presented until accepted, and their tags stay busy until their responses arrive.

A fetch in flight is never cancelled, and the warp makes no new request until its response has returned,
even across a flush, an exit or a relaunch. The unit expects ``warp_ready_i`` of a slot to be low in the
cycle before its ``warp_init_i``. If it is high, one request at the old PC can leave in the launch cycle,
and its response is dropped by the epoch before the new warp fetches. ``fetch_busy_o[s]`` is high from the
loading of the request of slot *s* until its response is processed, so the slot manager does not relaunch
the slot while an old response can still arrive. If a slot is relaunched while its fetch is still in
flight, the new warp waits for the old response, which is dropped because the launch moved the epoch.
``part_busy_o[p]`` is high while any busy tag was requested for a warp of partition *p*.

The epoch is two bits. Because a warp has one fetch in flight at most and that fetch can see at most one
partition flush and one launch before it returns, the epoch cannot wrap onto the value of the request.

Reset
-----

``icache_rsp_ready_o`` is low during reset and in the first cycle after it, and high from then on. After
reset the unit sends no request until it has seen ``icache_idle_i`` high in at least one cycle. A response
from before the reset therefore finds its tag free and is dropped, even when a later request reuses the
tag number.

Decoder
-------

``ksc_decode`` is combinational. It fills ``dec_t`` from the 64-bit word, the PC, the warp's register count
(``slot_info_i[slot].reg_count``) and the response error bit, following the instruction-set tables. The
choices that the tables leave open are these.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``opcode``, ``func``, ``imm``, ``rd``, ``ra``, ``rb``, ``guard_neg``, ``guard_pred``
     - the fields of the word, also for a trapping instruction
   * - ``rc``, ``rm``, ``neg_a``, ``neg_c``
     - ``imm[31:26]``, ``imm[25:23]``, ``imm[22]``, ``imm[21]`` for every opcode
   * - ``b_imm``
     - 1 only when the opcode allows an immediate and bit 35 is set. ``reads_b`` is then 0. The FMA-pipe
       opcodes 0x28 to 0x2F ignore bit 35 and always read ``rb`` (``H2F`` reads no ``rb``).
   * - ``guard_en``
     - bit 57, except 0 for ``SSY``, ``SYNC``, ``BAR`` and trapping instructions, which do not use the guard
   * - ``pa``, ``pb``
     - ``SEL``: ``pa`` = ``func[1:0]`` with ``reads_pa``. ``PSETP``: ``pa`` = ``ra[1:0]``, ``pb`` =
       ``rb[1:0]``. Otherwise 0.
   * - ``pipe``
     - from the opcode table (``NOP`` goes to INT), ``PIPE_CTRL`` for a trapping instruction
   * - ``trap``
     - ``TRAP_FETCH_ERR``, then ``TRAP_ILLEGAL``, then ``TRAP_REG_RANGE``, in that priority

An instruction is illegal for an undefined opcode, a ``func`` value outside the listed set, ``b_imm`` on
``IMAD`` or ``IDP4``, or ``rm`` of 5 to 7 on ``FADD``, ``FMUL``, ``FFMA``, ``F2I``, ``I2F``, ``HADD2``,
``HMUL2``, ``HFMA2``, ``F2H2`` and ``FDOT2``. ``IDP4`` allows ``func`` 0 to 3 and ``H2F`` 0 or 1, and the
other packed FP16 opcodes take any ``func``.

A register range trap is raised when a register that the instruction reads (``ra``, ``rb`` unless ``b_imm``
applies, ``rc``) or writes (``rd`` with ``WR_REG``) is at or above the register count. A trapping instruction
reads and writes nothing: every ``reads_*`` bit is 0 and ``wr_kind`` is ``WR_NONE``.

Assertions
----------

The unit checks that a presented request stays stable until accepted and is sent only after the idle
level was seen, that the arbiter grants exactly one warp whenever one wants a fetch, that a loaded tag is
free, that every issue pops a valid head, that a response fills only an empty buffer, that a warp owns
one busy tag at most, that ``fetch_busy_o`` matches the tag table and that no issue meets a response of the
same warp.

Tests
-----

``make test-fetch`` runs two testbenches in ``dv/unit/fetch``. ``tb_ksc_decode`` applies 400 random words
for each of the 64 opcode values, with random register counts and fetch errors, and compares every field of
``dec_t`` with a reference decoder written from the instruction-set tables. It then applies 159 directed
words with expected causes written from the instruction set, among them illegal opcodes, out-of-range
``func`` and ``rm`` values, ``b_imm`` on ``IMAD`` and ``IDP4``, every ``rm`` and ``func`` value of the
packed FP16 and dot-product opcodes, their sources and pipe, register counts at the boundary and the trap
priority.

``tb_ksc_fetch`` drives the unit from an I-cache model with random latency, out-of-order responses, random
request backpressure and fetch errors, and acts as scheduler, divergence unit and slot manager. It checks
the PC, immediate, opcode and trap of every issued head against the program image, the buffer after every
control resolution, one fetch in flight per warp, tag reuse, ``fetch_busy_o`` and ``part_busy_o`` against
the requests really in flight, that no request leaves before the I-cache was idle, and in every cycle
that each valid head equals ``head_next_o`` or, after an issue, ``head_after_pop_o`` of the cycle before.
Directed cases come
first:

- a request is held in the I-cache across a reset, the warp is relaunched in the first cycle after reset,
  and the stale response with the same tag number is dropped while the new request reuses the tag;
- a warp exits with a slow response in flight, ``fetch_busy_o`` and ``part_busy_o`` stay high for 120
  cycles until it arrives, and the relaunched warp gets its own code;
- a slot is relaunched while its fetch is still in flight, and the old response is dropped;
- a warp exits while its control instruction is unresolved, and the relaunched warp fetches;
- a partition flush empties only that partition's buffers, keeps ``part_busy_o`` until the held response
  returns and drops it, lets a lower-ranked partition go on fetching, and a one-cycle flush makes the
  warp fetch its line again;
- a warp that wanted a fetch is flushed, and another exits, in the cycle the request register frees,
  and neither sends a request;
- eight warps of four partitions ask in the same cycle, and the requests leave in rank order and then
  launch order, which runs against slot order;
- the same eight warps ask with the two highest-ranked partitions past their budget, and their requests
  leave after those of the two in-budget partitions.

A random phase of 12,000 cycles with 24 warps, exits and relaunches, rank and budget changes and two resets
in mid-traffic follows. In it and in the directed cases, every request of a partition past its budget is
checked against the warps of in-budget partitions that wanted a fetch, with their partitions in budget, in
both cycles before it was loaded, and such a request fails the test. The target runs once from reset values and once from a random initial state.

Timing and limits
-----------------

The unit is synthesized alone at the slow corner with the core's constraints (``make synth-unit
UNIT=ksc_fetch``), and its figures are given in Implementation, Results. Most of its flops hold the buffer
entries. The tightest paths start at ``warp_init_i`` and the response port, whose constraints assume 40%
of the period outside the unit.

A warp refills only an empty buffer, so each warp fetches one line per I-cache round trip. The response
register adds one cycle to the fetch latency in exchange for a registered I-cache input.

A presented request is held until ``icache_req_ready_i`` accepts it and cannot be withdrawn. When the
I-cache lowers ready while a request of a partition past its budget is presented, an in-budget warp that
wants a fetch waits behind it. Misses of such a request also take I-cache time that an in-budget fetch may
then wait for, which the fetch unit cannot see.
