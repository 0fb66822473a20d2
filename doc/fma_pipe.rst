FMA Pipe
========

The FMA pipe (``ksc_fma_pipe``) executes every floating-point instruction of the core, compares and
conversions included, as well as the packed binary16 operations and ``FDOT2``. It takes one half-warp of 16
lanes per cycle and returns it exactly five cycles later (``FmaStages``). It never stalls and has no ready
signal, so a new half-warp can enter on every cycle. The 16 lanes are identical instances of
``ksc_fma_lane``, and the opcode, rounding mode, ``func`` and negate bits are shared by all lanes of a
half-warp.

``ksc_fma_pipe`` is the shared pipe module ``ksc_lane_pipe`` (``rtl/common``) with ``Kind`` set to
``PIPE_FMA``, which gives it five stages and the FMA lanes. That module also builds the INT32 pipe. It
delays valid, ``half``, ``meta`` and ``mask`` beside the lanes in ``ksc_pipe_envelope`` and drives the
response. ``ksc_fma_pipe`` adds the request checks of floating-point operations and stays a unit of its
own for testing, synthesis and layout. The file list is ``rtl/fma/fma.f``.

Every rounding operation goes through one fused multiply-add datapath with a single rounding. An add is
executed as ``a * 1.0 + b``, a multiply as ``a * b`` with no addend, and a conversion from integer places
the integer magnitude where the product would be. Minimum, maximum and compare are resolved in the first
stage and carried to the output. The conversion to integer shares the alignment shifter.

The packed binary16 operations run on two binary16 datapaths of their own, one for each element, and
``FDOT2`` runs on a third datapath. These sit in ``ksc_fma_half_ops`` inside each lane, take the same
operands in the same cycle as the binary32 datapath, and keep the latency of five cycles (Packed binary16
operations below).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Direction
     - Description
   * - ``clk_i``
     - in
     - core clock
   * - ``rst_ni``
     - in
     - asynchronous reset, active low; clears the valid and lane-activity pipelines only
   * - ``req_i``
     - in
     - ``pipe_req_t``: valid, half, meta, opcode, func, rm, neg_a, neg_c, mask, and operands a, b, c per
       lane (pa and pb are not used)
   * - ``rsp_o``
     - out
     - ``pipe_rsp_t``: valid, half, meta and mask of the request five cycles earlier, result and pred per
       lane

A lane whose mask bit is 0, and every lane of a cycle whose valid is low, returns result 0 and pred 0,
whatever its operands were, so unknown values in idle lanes never reach the output.

Stages
------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Decode, unpack a, b and c, detect NaN, infinity and zero operands and resolve their results. Compute
       minimum, maximum and the compare predicate. Register the significands of the product. Compute the
       addend placement (shift and which exponent tops the field) for an add, a fused multiply-add and a
       multiply side by side from the raw exponents.
   * - 2
     - Pick the placement of the operation. Form the 24 rows of the product and the row of an integer
       source in the sum field and reduce them with 3:2 counters. Shift the addend (or, for a conversion
       to integer, the source significand) right across a 101-bit field, fold the bits that fall out into
       the lowest bit, complement it for a subtraction, and reduce it with the product to a sum word and a
       carry word. Form the half sums, the carry generates, and the generate and propagate of each six-bit
       group.
   * - 3
     - Carry across the 13 groups and within them to get the sum and the sum plus one, and take the
       magnitude and sign of the result. Start the leading-zero count with a zero flag and a count for
       each group of eight bits. Round the integer part of a conversion to integer.
   * - 4
     - Finish the leading-zero count, normalize with the shift limited at the minimum exponent so that
       subnormal results come out directly, extract the guard bit and the sticky bits in groups of four.
       Detect overflow and exact zeros. Saturate and sign the conversion to integer.
   * - 5
     - Round the significand (the carry ripples into the exponent, so subnormal-to-normal and overflow to
       infinity need no extra step), select overflow, zero or special results, and register the output.

The sum field holds the addend on top (24 bits), two gap bits, the 48-bit product, and three bits below it.
When the addend is so much larger that it would sit above the field, it is kept at the top and the product
stays below the gap bits, where it can only change the rounding through guard and sticky. When the addend
is much smaller, its bits below the field are folded into the lowest bit. A zero product always takes the
addend's exponent, so the addend is never shifted out because of a large product exponent.

A subtraction adds the complemented addend. When the sum carries out of the field, the product was larger
and the magnitude is the sum plus one. Otherwise the magnitude is the inverted sum, which is the addend
minus the product, and the result takes the addend's sign.

Synthesis builds a written sum or a leading-zero count only as fast as its estimate of the finished layout
needs, and a netlist timed before layout buffers its wide nets then misses the clock. The product rows, the
carry groups and the split leading-zero count are therefore written out and cut by registers, so each stage
holds at most a short carry chain. The reduction of stage 2 is the module ``ksc_fma_sum`` inside each lane,
whose 3:2 counters are the module ``ksc_csa_tree`` (``rtl/common``) that the INT32 pipe uses too.

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Opcode
     - Result
   * - ``OP_FADD``
     - ``(neg_a ? -a : a) + (neg_c ? -b : b)``, rounded with ``rm``
   * - ``OP_FMUL``
     - ``neg_a ? -(a*b) : a*b``, rounded with ``rm``
   * - ``OP_FFMA``
     - ``(neg_a ? -(a*b) : a*b) + (neg_c ? -c : c)``, rounded once with ``rm``
   * - ``OP_FMIN``, ``OP_FMAX``
     - IEEE 754-2019 minimumNumber and maximumNumber. With one NaN operand (quiet or signaling) the result
       is the other operand. With two NaN operands it is the canonical NaN. -0 is less than +0.
   * - ``OP_FSETP``
     - pred = a ``func`` b with ``CMP_EQ``, ``CMP_NE``, ``CMP_LT``, ``CMP_LE``, ``CMP_GT``, ``CMP_GE``,
       ``CMP_NUM`` (neither is NaN) or ``CMP_NAN`` (either is NaN). A NaN operand makes every ordered
       compare false and ``CMP_NE`` true, and -0 equals +0. The result is 0.
   * - ``OP_F2I``
     - a converted to int32 (``func[0]`` = 0) or uint32 (``func[0]`` = 1) with ``rm``
   * - ``OP_I2F``
     - a read as int32 (``func[0]`` = 0) or uint32 (``func[0]`` = 1) and converted to FP32 with ``rm``

The packed binary16 opcodes and ``FDOT2`` are listed under Packed binary16 operations below. The negate
bits act on FADD, FMUL, FFMA, HADD2, HMUL2, HFMA2 and FDOT2 only. An opcode that neither table lists returns
result 0 and pred 0, and pred is 0 for every opcode but FSETP.

Packed binary16 operations
--------------------------

A packed register holds element 0 in bits 15:0 and element 1 in bits 31:16. ``ksc_fma_half_ops`` contains
two instances of the binary16 element datapath ``ksc_fma_half``, one per element, the widening of ``H2F``,
and the ``FDOT2`` datapath ``ksc_fma_dot``. Every element is rounded on its own with the half-warp's ``rm``,
subnormal inputs and results are kept, and overflow follows the same table as binary32, with ``16'h7BFF``
as the largest finite value.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Opcode
     - Result
   * - ``OP_HADD2``
     - per element ``(neg_a ? -a.e : a.e) + (neg_c ? -b.e : b.e)``, rounded with ``rm``
   * - ``OP_HMUL2``
     - per element ``neg_a ? -(a.e*b.e) : a.e*b.e``, rounded with ``rm``
   * - ``OP_HFMA2``
     - per element ``(neg_a ? -(a.e*b.e) : a.e*b.e) + (neg_c ? -c.e : c.e)``, rounded once with ``rm``
   * - ``OP_HMIN2``, ``OP_HMAX2``
     - per element minimumNumber and maximumNumber, with the NaN and signed-zero rules of FMIN and FMAX and
       ``16'h7E00`` when both elements are NaNs
   * - ``OP_F2H2``
     - element 0 is binary32 ``a`` and element 1 is binary32 ``b``, each rounded to binary16 with ``rm``
   * - ``OP_H2F``
     - element ``func[0]`` of ``a`` widened to binary32, which is exact (a NaN gives ``32'h7FC00000``)
   * - ``OP_FDOT2``
     - ``(neg_a ? -1 : 1) * (a.e0*b.e0 + a.e1*b.e1) + (neg_c ? -c : c)``, with ``c`` in binary32, summed
       exactly and rounded once to binary32 with ``rm``

Element datapath
~~~~~~~~~~~~~~~~

``ksc_fma_half`` repeats the binary32 scheme at binary16 widths. Its sum field is 38 bits wide and holds the
addend on top (11 bits), two gap bits, the 22-bit product and three bits below it. An add is executed as
``a * 1.0 + b`` and a multiply as ``a * b`` with no addend, as in binary32. The element holds four registers,
and the lane's result register is the fifth.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Decode, unpack the elements of a, b and c and the binary32 source of ``F2H2``, resolve NaN,
       infinity and zero operands, and compute minimum and maximum. Register the significands, the raw
       exponents and the kind of placement.
   * - 2
     - Place the addend (shift and the exponent of the top of the field). Form the 11 product rows and
       reduce them with 3:2 counters. Shift the addend right across a 62-bit field, fold the bits that fall
       out into the lowest bit, complement it for a subtraction, and reduce it with the product to a sum
       word and a carry word.
   * - 3
     - Form the half sums, the carry generates, and the generate and propagate of each three-bit group.
       Carry across the 13 groups with a parallel prefix and within them to get the sum and the sum plus
       one, take the magnitude and sign, and start the leading-zero count in groups of eight bits.
   * - 4
     - Finish the leading-zero count, normalize with the shift limited at the minimum exponent, and take
       the guard and sticky bits, overflow and exact zero.
   * - 5
     - Round, select overflow, zero or special results (in the element), and register the packed result
       in the lane.

The alignment shifter is 24 bits wide at its input, so ``F2H2`` enters the binary32 significand where the
addend goes, with no product. Its exponent is rebased by 112. A source at or above the binary16 normal range
is placed at the top of the field, and a smaller one is shifted right from exponent 1, so it comes out
subnormal or falls into the sticky bit. Only the top 11 bits of the shifter input are used by the other
operations.

The placement is computed in stage 2, not in stage 1 as in binary32, because the operands arrive late in
the cycle and stage 2 has room for the exponent arithmetic ahead of the shifter.

``H2F`` is computed in stage 1 of ``ksc_fma_half_ops``. It widens the selected element, normalizing a
subnormal element with a ten-bit leading-one search, and passes the binary32 result through the early
results of the two elements, the low half in element 0 and the high half in element 1.

FDOT2 datapath
~~~~~~~~~~~~~~

``ksc_fma_dot`` adds both binary16 products and ``c`` in one fixed-point field and rounds the sum once. A
product of two 11-bit significands is exact in 22 bits, and its lowest bit weighs 2\ :sup:`ea+eb-50`, where
``ea`` and ``eb`` are the biased element exponents (1 for a subnormal). Each product is placed in the field by
that weight, so the sum of the two is exact in the 82 bits from 2\ :sup:`-48` up to a sign bit at
2\ :sup:`33`. ``c`` is placed by its own exponent in the same field, which reaches 26 bits below the products
and 26 bits above them. The field is 135 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Field bits
     - Weight
     - Holds
   * - 0 to 25
     - 2\ :sup:`-74` to 2\ :sup:`-49`
     - ``c`` only
   * - 26 to 107
     - 2\ :sup:`-48` to 2\ :sup:`33`
     - both products with their sign, and ``c``
   * - 108 and 109
     - 2\ :sup:`34` and 2\ :sup:`35`
     - gap bits, and ``c``
   * - 110 to 133
     - 2\ :sup:`36` to 2\ :sup:`59`
     - ``c``
   * - 134
     -
     - sign of the sum

Negative terms are complemented, and a constant row adds the ones that complete them, less one. Stage 3
forms the sum less one and the sum from the same carry groups, and the magnitude of a negative sum is the
complement of the sum less one.

Every ``c`` whose lowest bit lies at 2\ :sup:`-74` or above is placed exactly. The bits of a smaller ``c``
that fall below the field are folded into field bit 0. This only happens when ``c`` is below
2\ :sup:`-51`, and then a product sum that is not zero (at least 2\ :sup:`-48`) keeps the total above
2\ :sup:`-49`, whose guard bit weighs 2\ :sup:`-73`, one bit above the folded bit. With fewer than 26 bits
below the products, a sum of 2\ :sup:`-48` and a tiny ``c`` of the other sign rounds wrongly.

A ``c`` with a biased exponent above 186 would reach above bit 133. It is kept at the top instead, with the
products left where they are. Their top bit then lies four bits below the lowest bit of ``c``, so they can
change the sum only through its guard and sticky bits, as the product does in ``FFMA``. The result exponent
then follows ``c``.

When the product sum is exactly zero the result is ``c``, negated when ``neg_c`` is 1, and a subnormal ``c``
comes out unchanged. Stage 2 detects this by comparing the two placed products. When ``c`` is a zero as well,
the result is a zero of the common sign when all three terms are zeros of one sign, and +0 (or -0 in RDN)
otherwise. NaN and infinity operands are resolved in stage 1 from the specials table of the instruction set.
These early results bypass the field.

A sum whose products are not zero is at least 2\ :sup:`-49`, or exactly zero when ``c`` cancels it, so the
field never yields a subnormal result and normalization needs no limit at the minimum exponent. The exact
sum stays below 2\ :sup:`128`, so rounding carries into infinity only in the modes that round away from
zero, and the others keep the largest finite value.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Unpack the four elements and ``c``, resolve NaN and infinity results, and flag three zero terms of one
       sign. Reduce the 11 partial products of each element pair to a sum word and a carry word. Compute
       the right shift of ``c`` (186 minus its exponent, at most 134) or place it on top, and collect the
       bits of ``c`` below the field from its exponent.
   * - 2
     - Add the two words of each product and shift the product left by ``ea + eb - 2`` (0 to 58). Shift
       ``c`` into the field and fold its low bits into bit 0. Detect a zero product sum and pick the early
       result. Complement the negative terms, reduce the three terms and the constant row to two words, and
       form the generate and propagate of each six-bit group (23 groups).
   * - 3
     - Carry across the groups with a parallel prefix and within them, giving the sum less one and the sum.
       Take the sign and the 134-bit magnitude, and start the leading-zero count in 17 groups of eight bits.
   * - 4
     - Finish the leading-zero count, normalize, and take the 24-bit significand, the guard bit and the
       sticky bits in groups of four. Give an exact zero sum its sign from the rounding mode.
   * - 5
     - Round, select the early result, a zero or the rounded sum, and register it. A delayed select bit
       gates this register onto the lane's output.

Synthesized alone at the slow corner (``make synth-unit UNIT=ksc_fma_dot``), the module has 5,999 cells, 853
of them registers, and meets 2.5 ns with 593 ps of setup slack. Its slowest stage is stage 2.

Merging the results
~~~~~~~~~~~~~~~~~~~

Each of the three datapaths returns zero for an opcode that belongs to another, so the lane merges them
with OR gates instead of a multiplexer. The packed result of the two elements joins the binary32 result
ahead of the lane's result register. ``FDOT2`` leaves ``ksc_fma_dot`` from that module's own fifth register,
and a delayed select bit, reset like the lane's activity bits, gates it onto the lane's output after the
result register. Assertions check that no two sources are non-zero together.

Synthesis
~~~~~~~~~

At the slow corner, ``make synth-unit UNIT=ksc_fma_pipe`` gives 235,483 cells, 34,343 registers and
32,124 um2 for the pipe with all three datapaths in each of its 16 lanes. It meets 2.5 ns with 155.3 ps,
on stage 1 of the binary32 datapath from the operand inputs, and with 210.7 ps between registers, in
stage 3 of a binary16 element. Its layout estimate meets with 6.2 ps on the same stage 1 path. One lane
alone (``make synth-unit UNIT=ksc_fma_lane``) has 14,805 cells and 2,007 um2 and meets with 230.7 ps.

Rounding, NaNs and subnormals
-----------------------------

The rounding mode is taken from ``rm`` for each half-warp: ``RM_RNE`` (nearest, ties to even), ``RM_RTZ``
(toward zero), ``RM_RDN`` (toward -infinity), ``RM_RUP`` (toward +infinity) and ``RM_RMM`` (nearest, ties
away from zero). Decode traps the encodings 5 to 7, so they never reach the pipe. The pipe rounds them as
RNE, and an assertion flags them in simulation.

Subnormal operands and results are handled in full, without flushing. Tininess is detected after rounding,
which only matters for flags, and no exception flags are kept. An overflow returns infinity or the largest
finite value of the right sign, as the rounding mode requires. An exact zero sum of operands with opposite
signs is +0, or -0 under RDN, and a product that is zero keeps the product's sign in FMUL.

Every NaN that an arithmetic operation returns is the canonical quiet NaN ``32'h7FC00000``. This covers NaN
operands, infinity times zero, and infinities of opposite sign added together. A binary16 element that is a
NaN is ``16'h7E00`` in the same cases, and it never changes the other element.

The conversion to integer follows RISC-V. NaN and positive overflow give ``0x7FFFFFFF`` (signed) or
``0xFFFFFFFF`` (unsigned). Negative overflow gives ``0x80000000`` (signed) or 0 (unsigned), and a negative
value converted to unsigned gives 0 whatever it rounds to.

Testbench
---------

The testbench ``dv/fma/tb_ksc_fma_pipe.sv`` checks the pipe against vectors from Berkeley SoftFloat. The
generator ``dv/fma/gen_fma_vectors.py`` calls SoftFloat through the ``softfloatpy`` package and writes one
line per lane: opcode, rounding mode, func, negate bits, a, b, c, expected result and expected pred.
Minimum, maximum and compare results are derived from SoftFloat's quiet compares and NaN test with the
rules above. The generator is deterministic for a given seed, and it stops if SoftFloat ever returns a NaN
other than the canonical one.

For each of the eight operations and each of the five rounding modes, the generator draws 2,000 vectors by
default from these classes:

- uniformly random bit patterns
- values biased to subnormals, the normal boundary and exponent extremes
- zeros, infinities, and quiet and signaling NaNs of both signs
- sums and products on the overflow and underflow boundaries
- exact ties, from short significands and from addends of exactly half an ulp
- massive cancellation in FADD and FFMA, where c is close to -(a*b)
- conversion boundaries near 0.5, 1, 2^31 and 2^32, and integers with more than 24 significant bits

The packed binary16 opcodes and ``FDOT2`` get the same number of random vectors per rounding mode, from a
stream of their own, so the binary32 vectors of a seed do not change. Their operands come from
``dv/fma/fp16_vectors.py``, which adds directed vectors for the specials and the worked ``FDOT2`` results of
the instruction set. Their expected values come from ``dv/fma/fp16_ref.py``. Binary16 results are taken from
SoftFloat, and ``FDOT2`` results from an exact rational sum rounded once, after zero, infinity and NaN cases
are settled from the specials table, because a rational sum has no signed zero. Before the vectors are
written, ``make test-fma`` checks that reference against SoftFloat on 5,000 cases of each kind
(``FMA_REF_CHECKS``).

Vectors come in blocks of 16 that share the controls, and the blocks are shuffled, so consecutive
half-warps use different operations and rounding modes. The testbench reads the file, fills the active
lanes of each half-warp from one block, and drives a random mask and random meta. About one cycle in five is
left idle, with unknown values on the request. Idle lanes carry unknown or random operands.

Every response is checked for the five-cycle latency and for half, meta and mask. Active lanes are compared
against the expected result and pred, and idle lanes must return zeros. The run prints its progress and the
first eight mismatches in full (vector index, opcode, rounding mode, operands, expected and seen values). It
ends with ``$fatal`` on any mismatch, on a missing or unexpected response, or when fewer vectors were
checked than read, and a cycle watchdog ends a hung run as a failure.

Running it
~~~~~~~~~~

Run the test from the repository root::

    make test-fma

This writes the vectors to ``build/fma/`` and runs the testbench in the simulator. The last line reads
``FMA: 194564 passed, 0 failed`` when every vector matched. You can change the seed and the vector count::

    make test-fma FMA_SEED=3 FMA_PER_MODE=20000

The testbench also builds under Verilator for line coverage, and the binary takes the same
``+vectors=PATH`` argument::

    verilator --binary --timing --assert --coverage-line -Wno-SYMRSVDWORD \
      -f dv/fma/tb_fma.f --top-module tb_ksc_fma_pipe -Mdir build/fma/verilator

The waiver is needed because a field of ``ksc_pkg`` is named ``stack``, which Verilator reports as a C++
word.
