INT32 pipe
==========

The INT32 pipe (``ksc_int_pipe``) executes every integer and predicate instruction of the instruction set
on one half-warp of 16 lanes per cycle. It has four stages and never stalls. A request on ``req_i`` in
cycle *d* gives its response on ``rsp_o`` in cycle *d* + 4, with ``half``, ``mask`` and ``meta`` passed
through unchanged. Each lane is one ``ksc_int_lane``, and the file list is ``rtl/int/int.f`` beside
``rtl/common/ksc_pipe_envelope.sv``, ``rtl/common/ksc_lane_pipe.sv`` and ``rtl/common/ksc_csa_tree.sv``.

The INT32 pipe and the FMA pipe share one pipe module, ``ksc_lane_pipe`` (``rtl/common``). Its parameter
``Kind`` (``PIPE_INT`` or ``PIPE_FMA``) selects the lane module and the number of stages. It delays valid,
``half``, ``meta`` and ``mask`` beside the lanes in ``ksc_pipe_envelope``, places 16 lanes and drives the
response. ``ksc_int_pipe`` is that module with ``Kind`` set to ``PIPE_INT`` and the request checks of
integer operations, and it stays a unit of its own for testing, synthesis and layout.

Stages
------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - compare ``a`` with ``b`` for the compares, minimum and maximum, evaluate the predicate logic and
       the operand that ``SEL`` picks, decode the ``IDP4`` selects, and register the operands with the
       predicate and those choices
   * - 2
     - form the 32 rows of ``a * b`` (or of the four byte products of ``IDP4``) and four more for the
       ``IMAD`` or ``IDP4`` addend and the sign weights of a signed high product, and reduce the 36 rows to a sum word and a carry word of 64 bits with eight
       levels of 3:2 counters. Compute logic, shifts, minimum, maximum, select and move, and prepare the
       operands of add and subtract
   * - 3
     - add the low halves of the two product words (keeping the carry), add the high halves, and add or
       subtract ``a`` and ``b``
   * - 4
     - add the low-half carry into the high word, select the result, clear masked lanes

The product rows are written out as gates and reduced by 3:2 counters in ``ksc_csa_tree``
(``rtl/common``), the same reduction that the FMA pipe uses, so stage 2 has no carry propagation. A
signed ``IMULHI`` subtracts ``b`` from the unsigned high word when ``a`` is negative and ``a`` when ``b``
is negative. Each weight ``w`` enters the rows as ``~w`` at bit 32 plus a constant 1 there, so an
unsigned product adds two all-ones rows and the constant, which wrap to zero. A subtraction enters stage
3 as ``a + ~b + 1``.

``IDP4`` uses the same 36 rows and stages, so it adds no latency. Row *r* (*r* = 8*i* + *j*) holds byte *i* of
``a``, sign-extended or zero-extended to 32 bits by ``func[0]``, shifted left by *j* and gated by bit *r*
of ``b``, and ``c`` takes the addend row. A signed byte of ``b`` has weight -128 on its top bit, so its
top row (*j* = 7) enters inverted, and the constant row adds 4 to complete the four two's complements.
Only the low word of the sum is the result, so the rows keep the bits of ``a * b`` above bit 31 on an
``IDP4``, where they are never read. The select between the two row forms is registered in stage 1
(``dot1_q``, ``dot_ext1_q``, ``dot_neg1_q``), which keeps the opcode compare out of stage 2.

Operations
----------

.. list-table::
   :header-rows: 1

   * - Opcode
     - Result
     - ``pred``
   * - ``IADD``, ``ISUB``
     - ``a + b``, ``a - b``
     - 0
   * - ``IMUL``, ``IMAD``
     - low word of ``a * b``, of ``a * b + c``
     - 0
   * - ``IDP4``
     - low word of ``c`` plus the four byte products of ``a`` and ``b``, bytes of ``a`` unsigned for
       ``func[0]`` = 1 and of ``b`` for ``func[1]`` = 1
     - 0
   * - ``IMULHI``
     - high word of ``a * b``, signed for ``func[0]`` = 0
     - 0
   * - ``LOP``
     - AND, OR, XOR or AND-NOT by ``func``
     - 0
   * - ``SHL``, ``SHR``
     - shift by ``b[4:0]``, ``SHR`` arithmetic for ``func[0]`` = 1
     - 0
   * - ``IMIN``, ``IMAX``
     - smaller or larger, unsigned for ``func[0]`` = 1
     - 0
   * - ``SEL``
     - ``(pa ^ func[2]) ? a : b``
     - 0
   * - ``MOV``, ``S2R``
     - ``b``
     - 0
   * - ``ISETP``, ``ISETPU``
     - 0
     - ``a cmp b`` with condition ``func``, signed or unsigned
   * - ``PSETP``
     - 0
     - ``(pa ^ neg_a) op (pb ^ neg_c)`` with ``op`` AND, OR or XOR by ``func``
   * - ``NOP`` and any other opcode
     - 0
     - 0

The collector supplies ``pa`` and ``pb`` as the raw predicate bits of each lane, the immediate in ``b``
when ``b_imm`` applies, and the special register in ``b`` for ``S2R``. A lane whose mask bit is 0, and
every lane of a request without ``valid``, gives result 0 and predicate 0. ``rm`` is ignored and does not
reach the lanes.

Assertions
----------

Each lane checks that ``func[2]`` is 0 on an ``IDP4`` request (``DotFunc_A``), that the registered
``IDP4`` selects are known in a live stage 2 (``DotSelectKnown_A``) and that an ``IDP4`` takes the low
product word (``DotTakesLow_A``).

Verification
------------

The testbench ``dv/unit/int/tb_ksc_int_pipe.sv`` (make target ``test-int``) sends 4,000 random half-warps
with random gaps, legal function codes, random masks and corner operand values (0, -1, the signed limits
and halves of ones). Each lane is compared with a reference function written from the instruction set
that uses 64-bit arithmetic, together with the four-cycle latency, ``half``, ``mask`` and ``meta``.

The random half-warps include ``IDP4`` with ``func`` 0 to 3. After them the testbench sends 20 worked
``IDP4`` results in every lane and 1,500 ``IDP4`` half-warps whose bytes lie near the signed and unsigned
limits, so ``make test-int`` checks 5,520 half-warps in all.
