FP32 FMA Pipe
=============

The FP32 FMA pipe (``ksc_fma_pipe``) executes every floating-point instruction of the core, compares and
conversions included. It takes one half-warp of 16 lanes per cycle and returns it exactly five cycles later
(``FmaStages``). It never stalls and has no ready signal, so a new half-warp can enter on every cycle. The
16 lanes are identical instances of ``ksc_fma_lane``, and the opcode, rounding mode, ``func`` and negate
bits are shared by all lanes of a half-warp.

``ksc_fma_pipe`` is the shared pipe module ``ksc_lane_pipe`` (``rtl/common``) with ``Kind`` set to
``PIPE_FMA``, which gives it five stages and the FMA lanes. That module also builds the INT32 pipe. It
delays valid, ``half``, ``meta`` and ``mask`` beside the lanes in ``ksc_pipe_envelope`` and drives the
response. ``ksc_fma_pipe`` adds the request checks of floating-point operations and stays a unit of its
own for testing, synthesis and layout. The file list is ``rtl/fma/fma.f``.

Every rounding operation goes through one fused multiply-add datapath with a single rounding. An add is
executed as ``a * 1.0 + b``, a multiply as ``a * b`` with no addend, and a conversion from integer places
the integer magnitude where the product would be. Minimum, maximum and compare are resolved in the first
stage and carried to the output. The conversion to integer shares the alignment shifter.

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

The negate bits act on FADD, FMUL and FFMA only. Every other opcode returns result 0 and pred 0, and pred
is 0 for every opcode but FSETP.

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
operands, infinity times zero, and infinities of opposite sign added together.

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
``FMA: 80000 passed, 0 failed`` when every vector matched. You can change the seed and the vector count::

    make test-fma FMA_SEED=3 FMA_PER_MODE=20000

The testbench also builds under Verilator for line coverage, and the binary takes the same
``+vectors=PATH`` argument::

    verilator --binary --timing --assert --coverage-line -Wno-SYMRSVDWORD \
      -f dv/fma/tb_fma.f --top-module tb_ksc_fma_pipe -Mdir build/fma/verilator

The waiver is needed because a field of ``ksc_pkg`` is named ``stack``, which Verilator reports as a C++
word.
