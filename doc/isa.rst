Instruction set
===============

Kapok-SC runs a SIMT instruction set of 64-bit instructions. A warp of 32 threads executes each instruction
for every thread in its execution mask, which is the warp's active mask ANDed with the instruction's guard.
Instructions are fetched two at a time in a 128-bit line of 16 bytes, with the instruction at the lower
address in bits 63:0. A PC is a byte address and a multiple of 8. The low three bits of a ``BRA`` or
``SSY`` target and of a launch's start PC are ignored, so the warp continues at the address rounded down to
a multiple of 8, and every PC that it reports, at a retire or in its completion, has these bits clear.

Each thread has 64 registers R0 to R63 of 32 bits and four predicates P0 to P3 of one bit. A warp launched
with a register count of N may use R0 to R(N-1). All registers and predicates are zero when a warp starts.

Encoding
--------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 63:58
     - ``opcode``
     - operation, see the opcode table
   * - 57
     - ``guard_en``
     - 1 guards the instruction with a predicate, 0 runs it on every active thread
   * - 56
     - ``guard_neg``
     - the guard is the inverted predicate
   * - 55:54
     - ``guard_pred``
     - guard predicate P0 to P3
   * - 53:48
     - ``rd``
     - destination register, or destination predicate in ``rd[1:0]`` for compares and ``PSETP``
   * - 47:42
     - ``ra``
     - first source register (``PSETP``: source predicate in ``ra[1:0]``)
   * - 41:36
     - ``rb``
     - second source register (``PSETP``: source predicate in ``rb[1:0]``)
   * - 35
     - ``b_imm``
     - operand B is ``imm`` instead of ``rb``, where the opcode table allows it
   * - 34:32
     - ``func``
     - compare condition, logic function, signedness, element or special register
   * - 31:0
     - ``imm``
     - 32-bit immediate, used by ``b_imm`` forms, ``MOV``, branches and memory offsets

Instructions without an immediate use the low word as register fields:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:26
     - ``rc``
     - third source register (``IMAD``, ``FFMA``, ``IDP4``, ``HFMA2``, ``FDOT2``)
   * - 25:23
     - ``rm``
     - rounding mode of FP operations
   * - 22
     - ``neg_a``
     - negate the product or first operand (FP), or invert the first predicate (``PSETP``)
   * - 21
     - ``neg_c``
     - negate the addend or second operand (FP), or invert the second predicate (``PSETP``)
   * - 20:0
     - reserved
     - ignored

Operand B is ``imm`` when ``b_imm`` is 1 and the opcode allows it, and register ``rb`` otherwise. Fields that
an opcode does not use are ignored, and so is ``b_imm`` on opcodes that do not allow it.

Rounding modes
--------------

.. list-table::
   :header-rows: 1

   * - ``rm``
     - Mode
   * - 0
     - round to nearest, ties to even (RNE)
   * - 1
     - toward zero (RTZ)
   * - 2
     - toward negative infinity (RDN)
   * - 3
     - toward positive infinity (RUP)
   * - 4
     - round to nearest, ties away from zero (RMM)

Values 5 to 7 are illegal on every opcode that rounds (``FADD``, ``FMUL``, ``FFMA``, ``F2I``, ``I2F``,
``HADD2``, ``HMUL2``, ``HFMA2``, ``F2H2``, ``FDOT2``).

Opcodes
-------

In the table, ``a`` is register ``ra``, ``b`` is operand B, ``c`` is register ``rc`` and ``P[n]`` is
predicate n of the thread. Arithmetic is modulo 2\ :sup:`32` unless stated. The pipe column names the unit
that executes the instruction.

.. list-table::
   :header-rows: 1
   :widths: 8 10 40 10 8 10

   * - Opcode
     - Name
     - Operation
     - ``func``
     - ``b_imm``
     - Pipe
   * - 0x00
     - ``NOP``
     - nothing
     - any
     - no
     - INT
   * - 0x01
     - ``IADD``
     - ``rd = a + b``
     - any
     - yes
     - INT
   * - 0x02
     - ``ISUB``
     - ``rd = a - b``
     - any
     - yes
     - INT
   * - 0x03
     - ``IMUL``
     - ``rd`` = low 32 bits of ``a * b``
     - any
     - yes
     - INT
   * - 0x04
     - ``IMULHI``
     - ``rd`` = high 32 bits of the 64-bit product, signed (``func`` 0) or unsigned (``func`` 1)
     - 0, 1
     - yes
     - INT
   * - 0x05
     - ``IMAD``
     - ``rd`` = low 32 bits of ``a * b + c``
     - any
     - must be 0
     - INT
   * - 0x06
     - ``LOP``
     - ``rd = a & b`` (0), ``a | b`` (1), ``a ^ b`` (2), ``a & ~b`` (3)
     - 0 to 3
     - yes
     - INT
   * - 0x07
     - ``SHL``
     - ``rd = a << b[4:0]``
     - 0
     - yes
     - INT
   * - 0x08
     - ``SHR``
     - ``rd = a >> b[4:0]``, logical (``func`` 0) or arithmetic (``func`` 1)
     - 0, 1
     - yes
     - INT
   * - 0x09
     - ``IMIN``
     - ``rd`` = smaller of ``a`` and ``b``, signed (``func`` 0) or unsigned (``func`` 1)
     - 0, 1
     - yes
     - INT
   * - 0x0A
     - ``IMAX``
     - ``rd`` = larger of ``a`` and ``b``, signed (0) or unsigned (1)
     - 0, 1
     - yes
     - INT
   * - 0x0B
     - ``SEL``
     - ``rd = (P[func[1:0]] ^ func[2]) ? a : b``
     - any
     - yes
     - INT
   * - 0x0C
     - ``MOV``
     - ``rd = b``
     - any
     - yes
     - INT
   * - 0x0D
     - ``ISETP``
     - ``P[rd[1:0]] = a cmp b``, signed
     - 0 to 5
     - yes
     - INT
   * - 0x0E
     - ``ISETPU``
     - ``P[rd[1:0]] = a cmp b``, unsigned
     - 0 to 5
     - yes
     - INT
   * - 0x0F
     - ``S2R``
     - ``rd`` = special register ``func``
     - 0 to 5
     - no
     - INT
   * - 0x10
     - ``PSETP``
     - ``P[rd[1:0]] = (P[ra[1:0]] ^ neg_a) op (P[rb[1:0]] ^ neg_c)``, op AND (0), OR (1), XOR (2)
     - 0 to 2
     - no
     - INT
   * - 0x20
     - ``FADD``
     - ``rd = (neg_a ? -a : a) + (neg_c ? -b : b)``, rounded with ``rm``
     - any
     - no
     - FMA
   * - 0x21
     - ``FMUL``
     - ``rd = neg_a ? -(a * b) : a * b``, rounded with ``rm``
     - any
     - no
     - FMA
   * - 0x22
     - ``FFMA``
     - ``rd = (neg_a ? -(a * b) : a * b) + (neg_c ? -c : c)``, one rounding with ``rm``
     - any
     - no
     - FMA
   * - 0x23
     - ``FMIN``
     - ``rd`` = IEEE 754-2019 minimumNumber of ``a`` and ``b``
     - any
     - no
     - FMA
   * - 0x24
     - ``FMAX``
     - ``rd`` = IEEE 754-2019 maximumNumber of ``a`` and ``b``
     - any
     - no
     - FMA
   * - 0x25
     - ``FSETP``
     - ``P[rd[1:0]] = a cmp b`` on FP32 values
     - 0 to 7
     - no
     - FMA
   * - 0x26
     - ``F2I``
     - ``rd`` = ``a`` converted to int32 (``func[0]`` 0) or uint32 (``func[0]`` 1), rounded with ``rm``
     - 0, 1
     - no
     - FMA
   * - 0x27
     - ``I2F``
     - ``rd`` = int32 (``func[0]`` 0) or uint32 (``func[0]`` 1) ``a`` converted to FP32, rounded with ``rm``
     - 0, 1
     - no
     - FMA
   * - 0x30
     - ``BRA``
     - branch to ``imm`` for threads in the execution mask, see Divergence
     - any
     - no
     - control
   * - 0x31
     - ``SSY``
     - push a reconvergence point at ``imm``
     - any
     - no
     - control
   * - 0x32
     - ``SYNC``
     - pop the reconvergence stack
     - any
     - no
     - control
   * - 0x33
     - ``BAR``
     - wait at the CTA barrier
     - any
     - no
     - control
   * - 0x34
     - ``EXIT``
     - threads in the execution mask exit
     - any
     - no
     - control
   * - 0x38
     - ``LDG``
     - ``rd`` = word at global address ``a + imm``
     - any
     - no
     - memory
   * - 0x39
     - ``STG``
     - word at global address ``a + imm`` = ``rb``
     - any
     - no
     - memory
   * - 0x3A
     - ``LDS``
     - ``rd`` = word at shared address ``a + imm``
     - any
     - no
     - memory
   * - 0x3B
     - ``STS``
     - word at shared address ``a + imm`` = ``rb``
     - any
     - no
     - memory

The packed FP16 and dot-product opcodes have a table of their own under Packed FP16 and dot products. Every
opcode that neither table lists is illegal, and so is a ``func`` value outside the listed set, ``b_imm`` set on
``IMAD`` or ``IDP4``, and a rounding mode of 5 to 7 on a rounding instruction.

Integer compare conditions (``ISETP``, ``ISETPU``): 0 equal, 1 not equal, 2 less than, 3 less or equal,
4 greater than, 5 greater or equal.

FP compare conditions (``FSETP``): 0 to 5 as above, 6 ordered (neither operand is NaN), 7 unordered (either
is NaN). Conditions 0 and 2 to 5 are false when either operand is NaN, and condition 1 is true. Zeros compare
equal whatever their sign.

Special registers (``S2R``): 0 lane number (0 to 31), 1 warp slot (0 to 31, within the warp's sub-core), 2 CTA index, 3 launch argument,
4 partition, 5 launch ID (zero-extended).

Registers read and written
--------------------------

.. list-table::
   :header-rows: 1

   * - Instructions
     - Registers read
     - Predicates read
     - Written
   * - ``IADD`` to ``IMULHI``, ``LOP`` to ``IMAX``, ``FADD``, ``FMUL``, ``FMIN``, ``FMAX``
     - ``ra``, and ``rb`` unless ``b_imm`` applies
     - guard
     - ``rd``
   * - ``IMAD``, ``FFMA``
     - ``ra``, ``rb``, ``rc``
     - guard
     - ``rd``
   * - ``SEL``
     - ``ra``, and ``rb`` unless ``b_imm``
     - guard, ``P[func[1:0]]``
     - ``rd``
   * - ``MOV``
     - ``rb`` unless ``b_imm``
     - guard
     - ``rd``
   * - ``ISETP``, ``ISETPU``
     - ``ra``, and ``rb`` unless ``b_imm``
     - guard
     - predicate ``rd[1:0]``
   * - ``FSETP``
     - ``ra``, ``rb``
     - guard
     - predicate ``rd[1:0]``
   * - ``F2I``, ``I2F``
     - ``ra``
     - guard
     - ``rd``
   * - ``S2R``
     - none
     - guard
     - ``rd``
   * - ``PSETP``
     - none
     - guard, ``P[ra[1:0]]``, ``P[rb[1:0]]``
     - predicate ``rd[1:0]``
   * - ``LDG``, ``LDS``
     - ``ra``
     - guard
     - ``rd``
   * - ``STG``, ``STS``
     - ``ra``, ``rb``
     - guard
     - nothing
   * - ``NOP``, ``BRA``, ``EXIT``
     - none
     - guard
     - nothing
   * - ``SSY``, ``SYNC``, ``BAR``
     - none
     - none (the guard is ignored)
     - nothing

Only threads in the execution mask are written. A register number that the instruction reads or writes and
that is at or above the warp's register count traps with cause register range. A predicate index is never
out of range.

FP32 arithmetic
---------------

FP32 follows IEEE 754 binary32. Subnormal inputs and results are kept, never flushed. Tininess is detected
after rounding. An exact zero sum of two terms of opposite sign is +0 in every mode but RDN,
where it is -0, and a sum of two zeros of the same sign keeps that sign. Every
NaN result is the canonical quiet NaN ``0x7FC00000``, whatever the inputs. ``FMIN`` and ``FMAX`` return the
other operand when exactly one operand is a NaN (quiet or signaling), the canonical NaN when both are, and
order -0 below +0. No exception flags are kept.

``F2I`` saturates: a NaN or a value above the range gives ``0x7FFFFFFF`` (signed) or ``0xFFFFFFFF``
(unsigned), and a value below the range gives ``0x80000000`` (signed) or 0 (unsigned).

Packed FP16 and dot products
----------------------------

These instructions work on two IEEE 754 binary16 values packed in one register, and on short dot products.
A packed register holds element 0 in bits 15:0 and element 1 in bits 31:16. A packed operation works on the
two elements independently and rounds each on its own. ``IDP4`` reads a register as four bytes, byte i in
bits 8i+7:8i. Each instruction reads at most ``a``, ``b`` and ``c`` and writes one register per thread.

In the table, ``x.e0`` and ``x.e1`` are the elements of a packed operand ``x``, and ``x.e`` stands for each
element in turn. Operand B is always register ``rb`` on the FMA-pipe opcodes, which ignore ``b_imm``.

.. list-table::
   :header-rows: 1
   :widths: 8 10 40 10 8 10

   * - Opcode
     - Name
     - Operation
     - ``func``
     - ``b_imm``
     - Pipe
   * - 0x11
     - ``IDP4``
     - ``rd`` = ``c`` + sum over i = 0 to 3 of ``a.byte[i] * b.byte[i]``, bytes of ``a`` unsigned when
       ``func[0]`` is 1, bytes of ``b`` unsigned when ``func[1]`` is 1, signed otherwise
     - 0 to 3
     - must be 0
     - INT
   * - 0x28
     - ``HADD2``
     - ``rd.e = (neg_a ? -a.e : a.e) + (neg_c ? -b.e : b.e)``, rounded to binary16 with ``rm``
     - any
     - no
     - FMA
   * - 0x29
     - ``HMUL2``
     - ``rd.e = neg_a ? -(a.e * b.e) : a.e * b.e``, rounded to binary16 with ``rm``
     - any
     - no
     - FMA
   * - 0x2A
     - ``HFMA2``
     - ``rd.e = (neg_a ? -(a.e * b.e) : a.e * b.e) + (neg_c ? -c.e : c.e)``, one rounding to binary16 with
       ``rm``
     - any
     - no
     - FMA
   * - 0x2B
     - ``HMIN2``
     - ``rd.e`` = IEEE 754-2019 minimumNumber of ``a.e`` and ``b.e``
     - any
     - no
     - FMA
   * - 0x2C
     - ``HMAX2``
     - ``rd.e`` = IEEE 754-2019 maximumNumber of ``a.e`` and ``b.e``
     - any
     - no
     - FMA
   * - 0x2D
     - ``F2H2``
     - ``rd.e0`` = binary32 ``a`` and ``rd.e1`` = binary32 ``b``, each rounded to binary16 with ``rm``
     - any
     - no
     - FMA
   * - 0x2E
     - ``H2F``
     - ``rd`` = element ``func[0]`` of ``a`` converted to binary32, exact
     - 0, 1
     - no
     - FMA
   * - 0x2F
     - ``FDOT2``
     - ``rd = (neg_a ? -1 : 1) * (a.e0 * b.e0 + a.e1 * b.e1) + (neg_c ? -c : c)``, computed exactly and
       rounded once to binary32 with ``rm``
     - any
     - no
     - FMA

``IDP4`` adds modulo 2\ :sup:`32`. A signed byte ranges from -128 to 127 and an unsigned one from 0 to 255.
The negate bits act only where the table shows them, and ``HMIN2``, ``HMAX2``, ``F2H2``, ``H2F`` and ``IDP4``
ignore them. ``HMIN2``, ``HMAX2``, ``H2F`` and ``IDP4`` do not round and ignore ``rm``.

.. list-table::
   :header-rows: 1

   * - Instructions
     - Registers read
     - Predicates read
     - Written
   * - ``HADD2``, ``HMUL2``, ``HMIN2``, ``HMAX2``, ``F2H2``
     - ``ra``, ``rb``
     - guard
     - ``rd``
   * - ``IDP4``, ``HFMA2``, ``FDOT2``
     - ``ra``, ``rb``, ``rc``
     - guard
     - ``rd``
   * - ``H2F``
     - ``ra``
     - guard
     - ``rd``

A register number that one of these instructions reads or writes and that is at or above the warp's register
count traps with cause register range. A ``func`` value outside the listed set, ``b_imm`` set on ``IDP4`` and a
rounding mode of 5 to 7 on ``HADD2``, ``HMUL2``, ``HFMA2``, ``F2H2`` or ``FDOT2`` are illegal, as on the other
opcodes.

Binary16 arithmetic
~~~~~~~~~~~~~~~~~~~

The rules of FP32 arithmetic hold for every binary16 element on its own. Subnormal inputs and results are
kept, never flushed, and all five rounding modes apply. An exact zero sum of two terms of opposite sign is +0
in every mode but RDN, where it is -0, and a sum of two zeros of the same sign keeps that sign. Infinity times
zero and infinities of opposite sign that meet in a sum give a NaN. Every NaN element that an operation
returns is the canonical quiet NaN ``0x7E00``, whatever the inputs, and a NaN in one element never changes the
other element.

``HMIN2`` and ``HMAX2`` follow ``FMIN`` and ``FMAX`` element by element. When exactly one of the two elements
is a NaN (quiet or signaling) the result is the other element, when both are NaNs it is ``0x7E00``, and -0 is
ordered below +0.

An overflow gives infinity or the largest finite value of the result's format, with the sign of the exact
result, as the rounding mode directs:

.. list-table::
   :header-rows: 1

   * - ``rm``
     - Positive overflow
     - Negative overflow
   * - RNE, RMM
     - +infinity
     - -infinity
   * - RTZ
     - largest finite
     - -largest finite
   * - RDN
     - largest finite
     - -infinity
   * - RUP
     - +infinity
     - -largest finite

The largest finite value is ``0x7BFF`` (65504) in binary16 and ``0x7F7FFFFF`` in binary32.

``F2H2`` rounds ``a`` and ``b`` separately, so an overflow or a tie in one element has no effect on the other.
A binary32 value below the binary16 subnormal range rounds to a zero or to the smallest subnormal (``0x0001``)
of the same sign as the mode directs. Infinities and zeros keep their sign, and a NaN gives ``0x7E00``.

``H2F`` is exact, because every binary16 value is a binary32 value. A subnormal element becomes a normal
binary32 number, zeros and infinities keep their sign, and a NaN gives ``0x7FC00000``.

Dot product
~~~~~~~~~~~

``FDOT2`` multiplies the elements of ``a`` and ``b`` pairwise and adds both products and ``c``. In the rules
below, ``p0`` is ``a.e0 * b.e0`` and ``p1`` is ``a.e1 * b.e1``, each negated when ``neg_a`` is 1, and ``c'``
is ``c``, negated when ``neg_c`` is 1. The sign of a product is the exclusive OR of its factors' signs and
``neg_a``, also when the product is a zero or an infinity. The sum ``p0 + p1 + c'`` is computed with unbounded
range and precision and rounded once to binary32 with ``rm``. No partial sum is rounded. A binary16 product of
finite operands is exact in binary32, so the products never overflow, but their sum with ``c'`` can, and it
then gives the result that the overflow table above shows. Subnormal values of ``c`` are used exactly, and
subnormal results are kept.

The first row of this table that matches gives the result:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Operands
     - Result
   * - an element of ``a`` or ``b``, or ``c``, is a NaN
     - ``0x7FC00000``
   * - ``p0`` or ``p1`` is an infinity times a zero
     - ``0x7FC00000``
   * - two of ``p0``, ``p1`` and ``c'`` are infinities of opposite sign
     - ``0x7FC00000``
   * - ``p0``, ``p1`` or ``c'`` is infinite, and every infinite one has the same sign
     - infinity of that sign
   * - ``p0 + p1`` is exactly zero and ``c'`` is not a zero
     - ``c'``, exactly (also when it is subnormal)
   * - ``p0``, ``p1`` and ``c'`` are all zeros of the same sign
     - a zero of that sign in every mode
   * - ``p0 + p1 + c'`` is exactly zero in any other way
     - +0 in RNE, RTZ, RUP and RMM, -0 in RDN
   * - any other operands
     - the exact sum rounded once with ``rm``

These zero rules are those of IEEE 754 for ``(p0 + p1) + c'`` with both additions exact, and they do not
depend on the order of the three terms.

The following results hold in every rounding mode with ``neg_a`` and ``neg_c`` at 0, because each exact sum
is representable in binary32:

.. list-table::
   :header-rows: 1

   * - ``a``
     - ``b``
     - ``c``
     - Result
     - Case
   * - ``0x3C003C00``
     - ``0xBC003C00``
     - ``0x00000001``
     - ``0x00000001``
     - the products cancel, so the result is ``c``
   * - ``0x00000001``
     - ``0x00000001``
     - ``0x21800000``
     - ``0x27800800``
     - ``c`` (2\ :sup:`-60`) far below the product (2\ :sup:`-48`)
   * - ``0x3C003C01``
     - ``0xBC023C01``
     - ``0x2B800000``
     - ``0x35800008``
     - the products cancel to 2\ :sup:`-20`, and ``c`` is 2\ :sup:`-40`
   * - ``0x7BFF7BFF``
     - ``0x7BFF7BFF``
     - ``0x00000000``
     - ``0x4FFFC004``
     - largest product sum, 2\ :sup:`33` - 2\ :sup:`23` + 2\ :sup:`11`
   * - ``0x80008000``
     - ``0x3C003C00``
     - ``0x80000000``
     - ``0x80000000``
     - every term is -0

Memory
------

Addresses are 32-bit byte addresses. A load or store moves one 32-bit little-endian word per thread, at
address ``a + imm``, which must be a multiple of 4 for every thread in the execution mask, or the instruction
traps with cause misaligned and accesses nothing. The global space is common to all partitions. The shared
space is separate for each partition: the same shared address in two partitions names two words.

When two threads of one store write the same word, the higher-numbered thread's value is stored. Within one
warp, loads and stores take effect in program order. Between warps, and between partitions, the order of
accesses to one address is free, except that a warp that passes a barrier sees every store that the other
warps of its CTA made before the barrier.

Divergence
----------

Each warp has a PC, an active mask, the launch mask given at launch, an exited mask and a reconvergence stack
of 16 entries. An entry holds a type (reconvergence or divergence), a PC and a mask.

- ``SSY target`` pushes a reconvergence entry with ``target`` (low three bits cleared) and the active mask,
  and continues at the next instruction.
- ``BRA target`` with taken mask T (the execution mask) and active mask A: when T equals A the warp jumps to
  ``target``, and when T is empty it continues at the next instruction. Otherwise it pushes a divergence entry
  with the next PC and the mask A & ~T, and continues at ``target`` with active mask T.
- ``SYNC`` pops the top entry. The active mask becomes the entry's mask less the exited threads, and execution
  continues at the entry's PC. An entry whose mask is empty once the exited threads are removed is popped in
  turn.
- ``EXIT`` adds the threads in the execution mask to the exited mask and removes them from the active mask.
  When the active mask becomes empty, the warp pops as ``SYNC`` does. The warp finishes when its exited mask
  equals its launch mask. An ``EXIT`` whose execution mask is empty continues at the next instruction.
- ``BAR`` waits until every warp of the CTA has arrived at the barrier or finished, then continues at the next
  instruction. A warp that traps or is killed counts as finished.

A push onto a full stack traps with cause stack overflow, and a ``SYNC`` on an empty stack (or an empty active
mask with an empty stack while threads remain unexited) traps with cause stack underflow. The guard of
``SSY``, ``SYNC`` and ``BAR`` is ignored: they act on the whole active mask.

Traps
-----

A trapping instruction changes no register, predicate or memory word, with one exception: a load or store
that traps with cause memory error has taken effect on the lines that answered without error (their
store data is in memory and their load data in the destination lanes). The warp issues nothing after it once
the trap is known. Instructions of the same warp that issued before the trap became known and do not depend on
the trapping instruction complete normally, in program order of issue. The warp then completes with status
TRAP, the cause and the PC of the trapping instruction. When more than one instruction of a warp traps,
which can happen because a memory error is known only when its response returns, the warp completes with
the cause and PC of the oldest of them in issue order.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Raised by
   * - illegal instruction
     - 1
     - an undefined opcode or field value
   * - register range
     - 2
     - a register number at or above the warp's register count
   * - stack overflow
     - 3
     - a push onto a full reconvergence stack
   * - stack underflow
     - 4
     - a pop of an empty reconvergence stack
   * - misaligned
     - 5
     - a memory address that is not a multiple of 4
   * - memory error
     - 6
     - a memory response with its error bit set
   * - fetch error
     - 7
     - an instruction-cache response with its error bit set
   * - killed
     - 8
     - an instruction in flight when its partition was killed or halted, unless it raised fault
   * - fault
     - 9
     - an instruction that read a double-bit ECC error, a predicate with bad parity, or a row outside its
       partition's region

An instruction in flight when its partition is killed or halted retires with cause killed, whatever other
cause it raised, except that an instruction that raised fault retires with cause fault. The fault that
halts a partition is therefore seen in the retire record of the instruction that raised it.

Illegal instruction and register range are raised at decode, whatever the guard, so an instruction whose
guard is false on every thread still traps. An instruction that is both illegal and names a register out
of range traps with cause illegal instruction.
