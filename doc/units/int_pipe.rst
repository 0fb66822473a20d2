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
       the operand that ``SEL`` picks, and register the operands with the predicate and that choice
   * - 2
     - form the 32 rows of ``a * b`` and four more for the ``IMAD`` addend and the sign weights of a
       signed high product, and reduce the 36 rows to a sum word and a carry word of 64 bits with eight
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

Verification
------------

The testbench ``dv/unit/int/tb_ksc_int_pipe.sv`` (make target ``test-int``) sends 4,000 random half-warps
with random gaps, legal function codes, random masks and corner operand values (0, -1, the signed limits
and halves of ones). Each lane is compared with a reference function written from the instruction set
that uses 64-bit arithmetic, together with the four-cycle latency, ``half``, ``mask`` and ``meta``.
