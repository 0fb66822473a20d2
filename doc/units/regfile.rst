Register file
=============

The register file (``ksc_regfile``) holds the warp registers of all 32 warp slots in four banks and the
warp predicates in flops. Each bank (``ksc_rf_bank``) is one ``ksc_ram_1r1w`` of 128 rows by 1,248 bits,
which the wrapper builds from 20 ``fakeregfile_128x64`` macros, so the register file uses 80 macros. A
row holds one 32-bit word for each of the 32 lanes, and each word is stored as a 39-bit code word of a
(39,32) SECDED code. Lane ``l`` of a row occupies bits ``[39l+38:39l]`` with the data in the low 32 bits
and the check bits above them. Every bank serves one read and one write per cycle. The file list is
``rtl/rf/rf.f``, and the unit also needs the common blocks of ``rtl/common/common.f``.

``ksc_regfile`` holds no logic of its own. It connects the four banks to its ports and to the control
block (``ksc_rf_ctrl``), joins each collector response from the bank's data and the control block's
flags, and carries two assertions on the port rules of its users. Each bank contains its macros, its 32
encoders and 32 decoders, the region lookup that names the owner of a row, and the choice of its read and
write sources (Read and write sources). The control block contains everything else, so it can be
synthesized and laid out as a unit without the macros.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ksc_rf_bank``
     - RAM wrapper of 20 macros, encoders, decoders, owner lookup and source choice of one bank
   * - ``ksc_rf_ctrl``
     - reset sweep, reserved-slot counter, scrubber, write-back buffer, injection queue and engine, port
       sharing and blocked flags, maintenance decode, response flags, fault and correction reports,
       predicate registers and the predicate file (``ksc_rf_pred``)
   * - ``ksc_regfile``
     - four ``ksc_rf_bank`` and one ``ksc_rf_ctrl``

The synthesis and layout figures of these modules are given in Implementation, Results.

Error-correcting code
---------------------

The encoder (``ksc_secded_enc``) and the decoder (``ksc_secded_dec``) implement a Hsiao-style code. Data
bit ``j`` is covered by the check bits that are set in the ``j``-th seven-bit value of weight three,
counting the values of weight three in increasing order (data bit 0 by ``0000111``, data bit 1 by
``0001011``, and so on up to data bit 31). Check bit ``i`` is the XOR of the data bits whose pattern has
bit ``i`` set, so an all-zero word encodes to an all-zero code word. The decoder recomputes the check bits
and forms the syndrome.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Outcome
   * - zero
     - no error
   * - equal to the pattern of data bit ``j``
     - data bit ``j`` is flipped back, ``err_single`` is set
   * - exactly one bit set
     - a check bit was flipped, the data is passed unchanged, ``err_single`` is set
   * - any other value
     - ``err_double`` is set and the data is passed uncorrected

Note that the last row also catches odd-weight syndromes that match no column, which three or more
flipped bits can give, and reports them as uncorrectable.

Read and write pipeline
-----------------------

A read requested on ``rd_req_i[b]`` in cycle *c* returns on ``rd_rsp_o[b]`` in cycle *c* + 2. The
response is not registered. It is decoded from the macro outputs in its own cycle, so the collector
captures it at the end of *c* + 2.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read
     - Write
   * - *c*
     - request on ``rd_req_i[b]``, registered with its row and partition
     - request on ``wr_i[b]``, registered with its row, lane mask and data
   * - *c* + 1
     - macro read address presented, data leaves the macro at the clock edge that ends the cycle
     - 32 encoders form the code words, macro write at the clock edge that ends the cycle
   * - *c* + 2
     - 32 decoders correct the row, ``rd_rsp_o[b]`` is valid with the corrected data, ``err_single``
       (any lane corrected) and ``err_double`` (any lane uncorrectable)
     -

A write with lane mask bit ``l`` set replaces lane ``l`` only, through the 39 macro mask bits of that
lane, so a partial write costs no read. Because reads and writes take the same number of cycles to the
macro, a read and a write of one row requested in the same cycle return the old data, and a write
requested in cycle *c* is seen by a read requested in cycle *c* + 1 or later.

Port sharing
------------

The scrubber, error injection and the reset sweep take a bank's ports away from the collector and the
writeback arbiter through ``rd_blocked_o[b]`` and ``wr_blocked_o[b]``. Both are formed from registers of
the register file only, and both cover the next cycle, because the collector and the writeback arbiter
register them before any logic uses them. You must not present a read or a write in cycle *c* when the
flag of that port was high in *c* - 1. Assertions check both rules, and the read rule also against the
bank's own blocking in cycle *c*. A collector read that finds the flag high is presented one cycle later, so
an injection moves ordinary traffic by a cycle but changes no result.

.. list-table::
   :header-rows: 1

   * - User
     - Read port of bank ``b``
     - Write port of bank ``b``
   * - reset sweep
     - every bank, until ``init_done_o`` rises
     - every bank, high until the last cycle of the sweep
   * - scrub read
     - the cycle in which the free-running 4-bit slot counter equals 4\ ``b``, when a scrub row is due
     -
   * - scrub write-back
     -
     - every cycle in which a correction waits in the write-back buffer
   * - error injection
     - from the injection read until the write-back, or until the verify read
     - the same cycles

The slot counter starts at zero when reset is released. Each bank has its own reserved read slot, four
cycles apart from the next bank's, so a single write-back buffer serves all four banks and at most one
maintenance read is decoded in any cycle. Launch clears are ordinary writes on ``wr_i`` and are arbitrated
by the writeback arbiter.

Read and write sources
----------------------

Each bank chooses the source of its read and of its write itself, so no read request, write data or read
data passes through the control block. The bank takes ``rd_req_i[b]`` and ``wr_i[b]`` straight from the
ports of ``ksc_regfile``. The control block sends it only signals that it forms from its own registers:
which sources are open, the row and mask of each maintenance access, and the contents of its write-back
buffer.

.. list-table::
   :header-rows: 1

   * - Port of ``ksc_rf_bank``
     - Meaning
   * - ``rd_req_i``, ``wr_i``
     - collector read and writeback write of this bank, from the ports of ``ksc_regfile``
   * - ``rd_allow_i``
     - the collector may use the read port (the inverse of the bank's own blocking)
   * - ``maint_rd_i``, ``maint_row_i``
     - scrub, injection or verify read of a row
   * - ``wr_allow_i``
     - the write port is open to ``wr_i``
   * - ``clear_i``, ``clear_row_i``
     - reset sweep write of an all-zero row
   * - ``raw_i``, ``raw_row_i``, ``raw_word_i``, ``raw_flip_i``
     - injection write of one lane, with the bits to flip in its code word
   * - ``held_i``, ``held_row_i``, ``held_mask_i``, ``held_data_i``
     - scrub write-back that waits in the buffer
   * - ``rsp_*_o``
     - decode stage of every read to the control block: row, partition, owner, corrected data, lanes
       corrected (``rsp_single_o``) and uncorrectable (``rsp_double_o``), and whether the row was written
       since the read

A read takes the maintenance read when ``maint_rd_i`` is high and the collector read otherwise. A write
takes exactly one source, in this order: the reset sweep, the injection write, a write on ``wr_i`` while the
port is open, and the held write-back. The sweep and the injection close the port. The held write-back is
offered only while the port is open and gives way to a write on ``wr_i`` in the same cycle. Assertions in
the bank check that a write has exactly one source and that no read or write reaches a closed port.

For an injection the bank flips the bits of ``raw_flip_i`` in the code word that the injection read left
at its RAM output. The bank is held from that read to the write, so no other read replaces the word, and
an assertion checks that no read is started in the cycle of the injection write.

``rsp_dirty_o`` and ``rsp_replaced_o`` cover writes in the cycle of the read request and the cycle after.
The control block adds the write of the decode cycle itself, which it follows from the valid bit, row and
mask of ``wr_i`` and from its own offers, so no path runs from a write input of the bank to its outputs. It
follows the same choice to tell whether the held write-back was done or overwritten. The collector
response on ``rd_rsp_o[b]`` is the bank's corrected data with the valid bit and the two error flags that
the control block forms from ``rsp_valid_o``, ``rsp_maint_o``, ``rsp_single_o`` and ``rsp_double_o``.

Reset sweep
-----------

After reset every bank writes an all-zero code word to one row per cycle, rows 0 to 127, and
``init_done_o`` rises 128 cycles after reset is released. Both ports of every bank are blocked until then,
so no row is ever read before it holds a valid code word. The first read or write can be requested in the
cycle in which ``init_done_o`` is first high. A reset in mid-operation drops every request in flight and
repeats the sweep.

Scrubber
--------

A cycle counter raises a scrub request every ``core_cfg_i.scrub_interval`` cycles (reset value 256). A
value of zero stops the scrubber. Each request marks one row as due in every bank, and each bank reads its
row in its next reserved read slot and then moves its own row counter on by one, wrapping after row 127.
At the reset value a full pass takes 128 x 256 = 32,768 cycles. Because a bank has one slot in 16 cycles,
an interval below 16 scrubs no faster than one row per 16 cycles. A scrub read is skipped for one slot
while an injection is in progress or a correction still waits in the write-back buffer, and stays due for
the next slot. The scrubber never takes a read cycle from the collector outside its reserved slots.

The scrub read is decoded in *c* + 2 like a collector read, but nothing is returned on ``rd_rsp_o``.

- A row with corrected lanes is written back with the corrected data on exactly those lanes, through the
  write-back buffer, in cycle *c* + 3. The write-back is dropped only when a write reached that row of the
  bank after the scrub read, and the row is then corrected on the next pass. Writes in cycles *c* to
  *c* + 2 are seen in the decode cycle. A write presented in *c* + 3 was granted before the write-back
  was known, so it takes the port and the write-back is done in *c* + 4. From *c* + 3 ``wr_blocked_o``
  stays high until the write-back is done.
- When an injection holds the bank in *c* + 3, or starts in that cycle, the write-back waits in the buffer
  and is done in the first cycle after the last injection that holds the bank. The only writes that can
  reach the row meanwhile are the injections' own. When an injection writes the buffered row, the
  write-back is dropped, because the buffered data would undo the injected flip. A scrub read needs an
  idle injection engine and an empty buffer, so the buffer is always empty when the next correction is
  loaded.
- A row with an uncorrectable lane raises a ``scrub_fault_o`` event of class ``FAULT_ECC_DOUBLE`` for the
  partition whose register region holds the row, or with ``unowned`` set when no region holds it. When a
  write of every lane reached the row in cycles *c* to *c* + 2, the event is raised with ``unowned`` set,
  whatever the owner. The row no longer holds the word that was read, so the error must not halt the
  partition, but it may point to a hard fault of the RAM and is still reported. Launch clears and the
  region clear after an enable are such writes. A verify read has no such exception, and its event names
  the owner by region.

A partition's region is blocks [``reg_base``, ``reg_limit``) of ``part_cfg_i``, which is rows
[2 x ``reg_base``, 2 x ``reg_limit``) of every bank. The owner is taken from the configuration at the
time of the read, whatever the partition's state. The register file does not see the state, so the safety
manager turns a scrub or verify event of a partition that is DISABLED, or RUNNING with its region clear
after an enable not yet done, into an unowned report (Safety manager, Region clear after enable).

Error injection
---------------

An injection enters the two-entry queue when ``inject_i.valid`` pulses and starts in the next cycle when
the engine is free, without waiting for a reserved slot. Every injection passes the queue, so both ports
know a cycle ahead which bank it will hold. It reads the chosen row ahead of any collector read, flips
``bit0`` (and ``bit1`` when ``two_bits`` is set) of the chosen lane's 39-bit code word, and writes that one
lane back as a raw code word that bypasses the encoder. Bits 32 to 38 are check bits. With ``verify`` set
the row is read again in the cycle after the write-back and the result is reported on ``verify_fault_o``.
Both ports of the bank are held from the injection read until the write-back, or until the verify read, so
no other access can meet the injection on that bank. A write presented up to the cycle before the
injection read reaches the macro first, so an injection never undoes it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *k*
     - ``inject_i.valid`` pulses
   * - *k* + 1
     - the injection leaves the queue, ``wr_blocked_o`` of the bank rises
   * - *k* + 2
     - injection read of the row, both ports of the bank blocked from here
   * - *k* + 4
     - the code word is flipped and the write-back is requested
   * - *k* + 5
     - verify read (with ``verify`` only), the last blocked cycle
   * - *k* + 7
     - verify read decoded
   * - *k* + 8
     - ``verify_fault_o`` event for an uncorrectable error, or an ``ecc_corrected_o`` pulse for a corrected
       one

A verified injection that finds the engine idle is reported eight cycles after ``inject_i.valid``. The
verify read reports but does not correct, so an injected single-bit error stays in the row until a
collector read or the scrubber finds it. An injection takes three cycles of the engine, or four with
``verify``, and the next injection in the queue starts in the last of them, so the engine never idles
while the queue holds an injection. An injection that arrives before ``init_done_o`` waits in the queue.

``inject_busy_o`` tells the safety manager that the next injection could not be taken. It is high
while one or more injections wait in the queue, and it is formed from the queue's count register alone.
The safety manager registers it in the setup phase of an APB write to ``INJECT_RF`` and refuses the
write with PSLVERR in the access phase when it was high. An accepted write pulses ``inject_i.valid`` in
the next cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - *a* - 1
     - setup phase of the APB write, ``inject_busy_o`` low and registered
   * - *a*
     - access phase of the APB write, the write accepted
   * - *a* + 1
     - ``inject_i.valid`` pulses, the injection enters the queue
   * - *a* + 2
     - ``inject_busy_o`` is high while the injection waits in the queue

Because the flag is registered, the pulse of the write accepted in cycle *a* is not yet counted in *a* + 1,
so one queue entry is kept free for it. An injection is therefore never dropped when ``inject_busy_o``
was low in the setup phase of its write, even for writes in consecutive cycles, and an assertion checks
that no ``inject_i.valid`` pulse is dropped.

APB writes are at least two cycles apart, so an accepted injection finds at most two earlier ones ahead of
it. In the worst case the engine has just started one, which was accepted four cycles earlier, and the
write two cycles earlier was taken on the free entry. The verify read of the new injection is then made
in cycle *a* + 10 and reported on ``verify_fault_o`` in *a* + 13.

Injections into one word follow one another in the same way. The read of the next injection reaches the
macro in the cycle after the write-back of the one before, so a verify read finds the flips of every
earlier injection. ``make test-rf`` flips two bits of one lane with pulses one to four cycles apart, with
the first, the second or both verified. With the pulses two cycles apart, as consecutive APB writes give
them, the verify read of the second injection reported the double error 9 cycles after its pulse behind an
unverified injection and 10 cycles after it behind a verified one.

.. list-table::
   :header-rows: 1

   * - Rule
     - Limit
   * - verified double-bit injection, access phase of the ``INJECT_RF`` write (*a*) to ``verify_fault_o``
     - *a* + 9 with the engine idle, *a* + 13 at most, after ``init_done_o`` and whatever the collector,
       writeback and scrub traffic
   * - the same, to the ``FAULT`` (or ``UNOWNED``) register and ``irq_o`` of the safety manager
     - *a* + 10 with the engine idle, *a* + 14 at most, against the limit of 16
   * - injection at the head of the queue to its injection read
     - at most 4 cycles
   * - write-back to the verify read
     - the next cycle

The last two rules are assertions of the register file. Further assertions check that every injection
that leaves the queue writes its lane once, three cycles later, that a verified one is decoded exactly
once, on its own bank and row, six cycles later, and that a double error found by that decode is reported
on ``verify_fault_o`` in the next cycle.

Faults and corrections
----------------------

.. list-table::
   :header-rows: 1

   * - Output
     - Event
     - Partition
   * - ``rd_fault_o``
     - collector read with ``err_double``, class ``FAULT_ECC_DOUBLE``
     - the partition of the read request (``rd_req_i[b].part``)
   * - ``scrub_fault_o``
     - scrub read with an uncorrectable lane, class ``FAULT_ECC_DOUBLE``
     - owner of the row by region, or ``unowned`` set
   * - ``verify_fault_o``
     - verify read of an injection with an uncorrectable lane, class ``FAULT_ECC_DOUBLE``
     - owner of the row by region, or ``unowned`` set
   * - ``pred_fault_o``
     - predicate parity error on the slot presented on ``pred_rd_slot_i``, class ``FAULT_PRED_PARITY``, two
       cycles after the slot was presented
     - ``core_cfg_i.slot_owner`` of that slot
   * - ``ecc_corrected_o[p]``
     - one pulse for each collector, scrub or verify read with a corrected lane
     - owner of the row by region (reads of unowned rows are not counted)

All fault events are registered and pulse for one cycle. Double errors of collector reads are collected
per partition and sent one partition per cycle in round-robin order, so ``rd_fault_o`` pulses in the cycle
after the response, or up to three cycles later when all partitions fault together. Two double errors of
one partition that wait at the same time are sent as one event. Corrections wait in a saturating count of
15 per partition and leave as one pulse per cycle, the first in the cycle after the response.

Predicate file
--------------

The predicate file (``ksc_rf_pred``) holds four 32-lane predicates for each of the 32 warp slots in flops,
with one parity bit per predicate. The register file registers ``pred_rd_valid_i`` and ``pred_rd_slot_i``,
which the scheduler's issue register drives, and in the next cycle returns the four predicates of that slot
on ``pred_rd_data_o``, with ``pred_rd_err_o`` high when any of the four failed its parity check. Both are
formed from registers only, so the issue path ends in the register file. The two write ports of
``pred_wr_i`` replace the lanes whose mask bit is set, and the two ports must never write the same slot
and predicate in one cycle. The parity bit is updated by the lanes that change, so a bit that has already
been upset stays detectable after a partial write. ``warp_init_i`` clears all four predicates of its slot
and their parity, and wins over a write to the same slot. A read requested in cycle *c* returns
the predicates with the writes of cycle *c* applied and those of *c* + 1 not yet applied.

The register file also registers ``pred_wr_i`` and the clear of ``warp_init_i`` where they enter, because
the parity update reads the old predicate and would not fit behind the input budget of the port. The
predicate file applies them one cycle later and passes them to a read of that cycle through a bypass. A
write leaves the parity check of its predicate as it was, so the bypass only replaces the data and clears
the check on a launch clear. The timing at the ports is the one given above.

Note that ``pred_fault_o`` follows the parity check whether or not an instruction issues, because the
register file does not see the issue. The scheduler's issue register presents the issuing slot, and a
parity error in any slot it presents is a real fault of that slot's owner.

RAM wrappers
------------

Every RAM of the design sits behind ``ksc_ram_1r1w`` or ``ksc_ram_1rw``.

.. list-table::
   :header-rows: 1

   * - Port of ``ksc_ram_1r1w``
     - Direction
     - Meaning
   * - ``clk_i``
     - in
     - clock
   * - ``rd_en_i``, ``rd_addr_i``
     - in
     - read request
   * - ``rd_data_o``
     - out
     - data of ``rd_addr_i`` one cycle after ``rd_en_i``, held until the next read
   * - ``wr_en_i``, ``wr_addr_i``, ``wr_data_i``
     - in
     - write request
   * - ``wr_mask_i``
     - in
     - per-bit write enable, 1 writes the bit

A read and a write of one address in the same cycle return the old data. The parameters are ``Width`` and
``Depth``. An array of more than 4,096 bits whose ``Depth`` is a multiple of 128 is tiled from
``fakeregfile_128x64`` macros, ``ceil(Width / 64)`` columns by ``Depth / 128`` groups, with the read group
registered to select the output. The last column is padded with masked-off bits. Every other array is
built from flops, and you should keep flop arrays at or below 4,096 bits. ``ksc_ram_1rw`` has one port
(``en_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``wmask_i``, ``rdata_o``) and maps onto ``ksc_ram_1r1w``,
reading when ``we_i`` is low.

The simulation model of the macro (``rtl/macros/fakeregfile_128x64.sv``) follows the pins of the platform's
Liberty view: ``rclk``, ``ren_in``, ``raddr_in`` and ``rdata_out`` on the read side, and ``wclk``,
``wen_in``, ``waddr_in``, ``wdata_in`` and ``wmask_in`` on the write side, with active-high enables and
mask. Read data is registered on the read clock and held while ``ren_in`` is low. Synthesis must take the
macro from its Liberty view and leave the model out.

Verification
------------

``make test-rf`` (from ``dv/unit/rf/rf.mk``) runs three self-checking testbenches.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Checks
   * - ``tb_ksc_secded``
     - the encoder against the code defined above, written again in the testbench, and the decoder on every
       single-bit flip and eight random double-bit flips of 2,000 words
   * - ``tb_ksc_ram_1r1w``
     - random masked reads and writes, same-address read and write included, against a reference array
       for a two-group macro tiling, the 128 x 1,248 bank and a flop array
   * - ``tb_ksc_regfile``
     - reset sweep length and blocking, first access after the sweep, random masked traffic with
       same-row read and write against a code-word model, reserved-slot position and scrub rate, injection
       report latency (limit 8 cycles from ``inject_i.valid``), the read blocked flags given a cycle ahead
       against the bank's blocking in every cycle, a live write in the injection pulse cycle,
       owned, unowned and region-boundary rows, collector double errors on all four banks in one cycle,
       24 verified injections offered once every cycle and once every two cycles with ``inject_busy_o``
       honoured (every accepted one reported within 16 cycles of its access phase, at least one write
       refused), scrub correction, the write-back dropped after a write 0, 1 or 2 cycles after the scrub
       read, the write-back held behind an injection of another row and then done, the held write-back
       dropped when the injection writes the scrubbed row, a row zeroed by a write of every lane 0 to 3
       cycles after its scrub read (it stays zero, and the double error is reported unowned at 0 to 2 and
       against the owner at 3), a verify report kept when the row is zeroed right after the verify read,
       predicate parity, and a reset in mid-traffic

The register-file testbench runs once from reset values and once from a random initial state.

Limits of this build
--------------------

- A scrub read uses only its reserved slot and does not take an idle read cycle before it.
- The engine runs one injection at a time, also when the queued injections are for different banks.
- A verify read reports a single-bit error but does not write the correction back.
- Corrections are counted per read of a row, not per corrected lane.
