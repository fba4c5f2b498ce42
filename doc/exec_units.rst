Execution units
===============

The EX stage (its registers, forwarding multiplexers and branch unit are described in
:doc:`pipeline`) instantiates two ``ib_alu`` (one per slot), one ``ib_mul`` and one ``ib_div``.
Ports are given in :doc:`interfaces`.

ALU (``ib_alu``)
----------------

Combinational: ``result_o = f(op_i, a_i, b_i)``. The caller selects the operands (rs1, pc or
zero; rs2 or the immediate). Shift amounts and bit indices are ``b_i[4:0]``.

Structure
~~~~~~~~~

::

   a_i, b_i --+--> adder (33 bit) ---------- ADD SUB SLT SLTU SH1ADD SH2ADD SH3ADD
              |        '--> less-than ------ MIN MAX MINU MAXU
              +--> ib_alu_shift (funnel) --- SLL SRL SRA ROL ROR
              +--> logic unit -------------- AND OR XOR ANDN ORN XNOR
              +--> ib_alu_bitmanip --------- CLZ CTZ CPOP, SEXT.B SEXT.H ZEXT.H, ORC.B REV8
              |                              BREV8 ZIP UNZIP PACK PACKH, BCLR BSET BINV BEXT
              +--> zero test of b ---------- CZERO.EQZ CZERO.NEZ
                                   \--> result multiplexer (by operation group)

* Adder: one 33-bit adder. Operand a is a, a << 1, a << 2 or a << 3 (SH1ADD..SH3ADD); operand
  b is b or ~b with carry in 1 (SUB, SLT, SLTU, MIN, MAX, MINU, MAXU). For the comparisons both
  operands are extended to 33 bits (sign for signed, zero for unsigned); bit 32 of a - b is the
  less-than result.
* Shifter: one 63-bit funnel shifter with a 5-bit amount, right shifts only. Right shifts and
  rotates shift {upper, a} right by ``b[4:0]`` (upper = 0, sign copies or a[30:0]); left shifts
  and rotates shift {a, lower} (lower = 0 or a[31:1]) right by ``~b[4:0]``, which equals a left
  shift by ``b[4:0]`` after the fixed one-bit pre-shift built into the operand layout. No
  reversal multiplexers are needed.
* Bit counts: one ``ib_lzc`` of the common cells counts leading zeros; CTZ feeds it the
  bit-reversed operand. CPOP is a tree of adders (16 x 2, 8 x 3, 4 x 4, 2 x 5, 1 x 6 bits).
* Zbs: a 5-to-32 decoder gives the one-hot mask for BCLR, BSET and BINV; BEXT selects bit
  ``a[b[4:0]]``.
* Zicond: CZERO.EQZ gives zero when b (rs2) is zero, else a; CZERO.NEZ the reverse.

Operations
~~~~~~~~~~

==============  ==========================================================================
op              result (a = operand a, b = operand b, s = b[4:0])
==============  ==========================================================================
ADD, SUB        a + b, a - b
SLT, SLTU       1 when a < b (signed, unsigned), else 0
XOR, OR, AND    ``a ^ b``, ``a | b``, ``a & b``
ANDN, ORN,      ``a & ~b``, ``a | ~b``, ``~(a ^ b)``
XNOR
SLL, SRL, SRA   a << s, a >> s, a >>> s
ROL, ROR        rotate a left / right by s (RORI: b = immediate)
PASS_B          b (LUI)
SH1ADD..3       (a << 1) + b, (a << 2) + b, (a << 3) + b
CLZ, CTZ, CPOP  leading zeros, trailing zeros (32 for a = 0), number of ones of a
MAX, MAXU,      larger / smaller of a and b, signed or unsigned
MIN, MINU
SEXT.B, SEXT.H  a[7:0], a[15:0] sign-extended; ZEXT.H: a[15:0] zero-extended
ORC.B           each byte 0xFF when the byte of a is non-zero, else 0x00
REV8            bytes of a in reverse order
BREV8           bits reversed within each byte of a
PACK, PACKH     {b[15:0], a[15:0]}; {16'b0, b[7:0], a[7:0]}
ZIP, UNZIP      r[2i] = a[i], r[2i+1] = a[i+16]; r[i] = a[2i], r[i+16] = a[2i+1] (i < 16)
BCLR, BSET,     a with bit s cleared, set, inverted; BEXT: a[s] in bit 0
BINV, BEXT
CZERO.EQZ/NEZ   (b == 0) ? 0 : a; (b != 0) ? 0 : a
==============  ==========================================================================

Timing: the longest path is operand -> 33-bit add -> less-than -> MIN/MAX select -> result
multiplexer; the EX forwarding multiplexer is in front of it and the EX/ME register behind it.

Multiplier (``ib_mul``)
-----------------------

Two stages, one multiply per cycle, latency two (result at the end of ME).

* EX (stage 1): operands are extended to 33 bits (sign for the signed operands of MULH and
  MULHSU, zero otherwise). The multiplier operand b, with one more sign bit, gives 17 radix-4
  Booth digits (-2 to +2); each selects 0, a or 2a of the 35-bit extended multiplicand, inverted
  for a negative digit. The 17 partial products (each entered with its sign bit inverted, at
  weight 4^i), a correction row (the +1 of every negative digit and the constant that removes
  the inverted sign bits' offsets) are reduced by a tree of 3:2 carry-save adders, six levels
  from 18 rows, to a sum and a carry word of 64 bits. No carry propagates in EX: the operands
  may come late (the WB result through the forwarding multiplexer, at 40 % of the cycle) and
  the stage is a selection and six full-adder levels behind them. Both words are written into
  the ME register when ``ex_adv_i`` and ``ex_valid_i`` are high, together with a flag that
  selects the upper word.
* ME (stage 2): one 64-bit carry-propagate adder adds the two words (modulo 2^64).
  ``me_result_o`` is bits [31:0] (MUL) or [63:32] (MULH, MULHSU, MULHU), combinational from the
  ME register; ``ib_ex_stage`` registers it for WB when ME advances with the multiply, so the
  carry-propagate adder ends in a register of the EX stage's unit.

Timing after synthesis (``make synth-unit IB_UNIT=ib_ex_stage IB_CFG=channel``, WC, the unit
constraints of :doc:`implementation`): from the WB forwarding input (``wb_fwd_i``, at 40 %)
into the multiplier's ME register +423.1 ps of slack, from the ME forwarding input +726.8 ps;
the ME stage's adder into the WB register +933.4 ps.

The ME register is written only on ``ex_adv_i``, so it holds while ME stalls. A dependent
instruction sees one bubble (the IS scoreboard treats a multiply in EX as a late producer).

Divider (``ib_div``)
--------------------

Radix-2 restoring division on magnitudes, with leading-zero normalization of the divisor and
early out; no ``/`` or ``%`` operator. Below, A and B are the magnitudes of dividend and divisor
(the operands themselves for DIVU and REMU).

States
~~~~~~

===========  ===========================================================================
state        action
===========  ===========================================================================
IDLE         waiting. On ``start_i``: store A, B, the result
             signs and the operation. b = 0: quotient all ones, remainder a, go to DONE.
             Signed overflow (a = -2^31, b = -1): quotient -2^31, remainder 0, go to DONE.
             Otherwise go to NORM.
NORM         leading zeros of A (32 when zero) and B. When B has fewer leading zeros
             than A, B > A: quotient 0, remainder A, go to DONE. Otherwise shift B
             left by d = lz(B) - lz(A), which aligns its leading one with that of A,
             and iterate d + 1 times.
ITER         one quotient bit per cycle: when the remainder >= the shifted divisor, subtract
             it and shift in 1, else shift in 0; the divisor shifts right by one. After the
             last bit go to DONE.
DONE         ``done_o``; ``result_o`` = quotient or remainder, negated when its sign says so
             (quotient negative when the operand signs differ, remainder takes the sign of
             the dividend). Then IDLE.
===========  ===========================================================================

Cycles from the ``start_i`` cycle to the ``done_o`` cycle inclusive: 2 for division by zero and
overflow (``done_o`` in the cycle after ``start_i``), 3 when B > A (including a = 0), and
d + 4 otherwise, at most 35 (for example 0xFFFFFFFF / 1).

Protocol
~~~~~~~~

* ``start_i`` is a one-cycle pulse in the first EX cycle of DIV, DIVU, REM or REMU; ``op_i``,
  ``a_i``, ``b_i`` are sampled in that cycle only. ``start_i`` is only given while the divider
  is not iterating (IDLE, or after ``kill_i``).
* ``busy_o`` is high from the ``start_i`` cycle (combinationally) until the cycle before
  ``done_o``: EX holds while ``busy_o`` is high, and advances with the result in the
  ``done_o`` cycle unless ME stalls.
* ``done_o`` is high for exactly one cycle. ``result_o`` is valid from that cycle and stays
  unchanged until the next ``start_i``, so an EX stage held by ME after ``done_o`` still reads it.
* ``kill_i`` abandons the division in any state (back to IDLE; ``done_o`` is not given for a
  division killed before its DONE cycle); a ``start_i`` in the same cycle as ``kill_i`` is
  ignored (``busy_o`` still follows ``start_i`` in that cycle; the core is flushing).

Timing: IDLE -> NORM registers the conditional negation (a 32-bit incrementer after the EX
forwarding multiplexer); NORM is leading-zero count, a 6-bit subtract and a 32-bit barrel
shift; ITER is one 33-bit subtract and a multiplexer; DONE drives a 32-bit conditional
negation combinationally to the EX result multiplexer.

Parameters
----------

``ib_mul`` and ``ib_div`` take the configuration struct ``Cfg`` like every unit; they use no
field of it. ``ib_alu`` and its sub-blocks ``ib_alu_shift`` and ``ib_alu_bitmanip`` are leaf
datapath blocks (combinational functions of their operands that use no configuration field) and
take no ``Cfg`` parameter; their headers say so.

Assertions
----------

The combinational blocks carry immediate assertions in an ``always_comb`` block (simulation
only), checked whenever their inputs are known: ``ib_alu``: the result of every adder, compare,
minimum/maximum, logic, ``PASS_B`` and Zicond operation equals the operation written with the
language's operators; ``ib_alu_shift``: the result of SLL, SRL, SRA, ROL and ROR equals the
language's shift (and a rotate built from a doubled operand); ``ib_alu_bitmanip``: the zero
count is 32 exactly when the counter reports an empty operand. ``ib_mul``: the ME-stage result
is known whenever a multiply was captured. ``ib_div``:
``start_i`` only when not iterating, ``done_o`` is a one-cycle pulse and never together with
``busy_o``, a started division finishes within 35 cycles unless killed, the result is known on
``done_o``.

Development checks
------------------

The committed tests of these units are the top-level tests (see :doc:`testplan`), written from
the specification. During development the following checks were run; they are not part of the
repository:

* Verilator ``--lint-only -Wall`` and slang on ``ib_alu``, ``ib_mul`` and ``ib_div`` in both
  configurations, and a Yosys ``read_slang`` elaboration with the latch and ``check -assert``
  tests: clean.
* ``ib_alu``: 400,000 random and corner-operand vectors over every operation against a
  behavioral model written separately from the RTL (loops and the language's operators);
  ``ib_mul``: 150,000 multiplies in ME with random EX valid and advance patterns against 64-bit
  products, and for the Booth and carry-save form of stage 1 400,000 multiplies (all four
  operations, random and corner operands: 0, 1, -1, -2, 2, the extreme values, alternating bits)
  against the language's product of the 66-bit extended operands, with a planted fault in the
  correction row caught; ``ib_div``: 60,000 divisions (random and corner operands, division by zero,
  overflow, about 1,000 killed at a random cycle) against the language's ``/`` and ``%`` with
  the RISC-V rules, checking the result, its hold after ``done_o``, ``busy_o`` and the exact
  cycle count of the table above. All passed; a planted fault in the ALU was caught.
