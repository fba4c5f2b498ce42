Floating-point unit
===================

``ib_fpu`` (``rtl/fpu/``) executes the single-precision operations of RV32F that compute: the
fused multiply-add group, division and square root, conversions, moves, sign injection,
minimum/maximum, compares and classification. Loads and stores of FP registers (FLW, FSW and
their compressed forms) belong to the load-store unit; the FP register file ``ib_fpu_regfile``
is a separate module beside the unit. Results follow IEEE 754-2008 ("IEEE Standard for
Floating-Point Arithmetic", clauses 4 to 7) with the choices of "The RISC-V Instruction Set
Manual, Volume I: Unprivileged ISA", chapter "F" Standard Extension for Single-Precision
Floating-Point, version 2.2: the canonical NaN, tininess detected after rounding, the five
accrued flags, and the conversion and minimum/maximum rules given below.

The configuration field ``HasFpu`` is on in ftl and off in channel. ``ib_fpu`` and
``ib_fpu_regfile`` stop elaboration with an error when ``HasFpu`` is off: a configuration
without F instantiates neither (the core wraps both in a generate condition on ``HasFpu``), so
channel builds no FP logic.

The unit and the register file are checked by ``make lint`` and ``make elab`` as tops of their
own and by their unit benches (``make test-fpu``). In ftl the core instantiates both through
``ib_core_fp`` (section *Core integration* below): F instructions are decoded, issued, executed,
committed and completed by the pipeline.

Structure
---------

::

                     req_i (ib_fpu_req_t), req_valid_i / req_ready_o
                       |
         +-------------+----------------------+------------------------+
         v                                    v                        v
   FMA pipe (5 stages)                  ib_fpu_divsqrt          ib_fpu_misc (2 stages)
   ib_fpu_fma_unpack   S1               (iterative, radix 4)    FSGNJ*, FMIN, FMAX,
   ib_fpu_fma_mul      S2               unpack, 13 iterations,  FEQ, FLT, FLE, FCLASS,
   ib_fpu_fma_add      S3               normalize, round        FMV.X.W, FMV.W.X,
   ib_fpu_fma_norm     S4                                       FCVT.W[U].S, FCVT.S.W[U]
   ib_fpu_fma_round    S5
         |                                    |                        |
         +-------------+----------------------+------------------------+
                       v   (at most one completion per cycle: write-slot reservation)
                ib_fpu_cq  completion queue (8 entries; holds results until commit)
                       |
                     rsp_o (ib_fpu_rsp_t), rsp_valid_o / rsp_ready_i

``rtl/fpu/ib_fpu_pkg.sv`` holds the operation and rounding-mode encodings, the request and
response structs and the shared classification and rounding functions.

Interface of ``ib_fpu``
-----------------------

Parameters: ``Cfg`` (``ib_pkg::ib_cfg_t``; ``HasFpu`` must be set), ``req_t`` (default
``ib_fpu_pkg::ib_fpu_req_t``), ``rsp_t`` (default ``ib_fpu_pkg::ib_fpu_rsp_t``).

=================  ======  =====================================================================
port               dir     function
=================  ======  =====================================================================
``clk_i``          in      clock
``rst_ni``         in      asynchronous reset, active low
``req_valid_i``    in      a request is presented
``req_ready_o``    out     the unit takes a request of operation ``req_i.op`` in this cycle
``req_i``          in      the request (``req_t``)
``rsp_valid_o``    out     a response is presented (only for a committed operation)
``rsp_ready_i``    in      the consumer takes the response
``rsp_o``          out     the response (``rsp_t``)
``commit_i``       in      the oldest accepted, not yet committed operation commits
``flush_i``        in      every accepted operation not committed (after this cycle's
                           ``commit_i``) is killed; a request taken in this cycle is discarded
``idle_o``         out     no operation is in the unit (accepted and not yet answered or killed)
=================  ======  =====================================================================

Request struct ``ib_fpu_req_t``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  ==========  ===================================================================
field       width       meaning
==========  ==========  ===================================================================
``op``      5           operation, ``ib_fpu_op_e`` (table below)
``rm``      3           rounding mode, ``ib_fpu_rm_e``, already resolved: the instruction's
                        rm field, or ``frm`` when that field is DYN (111). Only RNE (000),
                        RTZ (001), RDN (010), RUP (011) and RMM (100) are legal (the core
                        raises an illegal instruction for a reserved rm, or DYN with a
                        reserved ``frm``, before the request). Ignored by the operations that
                        do not round (FSGNJ*, FMIN, FMAX, compares, FCLASS, FMV): any value.
``a``       32          operand 1: rs1 of the FP register file; for FMV.W.X, FCVT.S.W and
                        FCVT.S.WU the integer rs1 value
``b``       32          operand 2: rs2 (FP); ignored by the one-operand operations
``c``       32          operand 3: rs3 (FP); used by FMADD, FMSUB, FNMSUB, FNMADD only
``rd``      5           destination register number (integer or FP file, see ``dst_int``)
``tag``     6           the core's identifier of the instruction, returned unchanged
==========  ==========  ===================================================================

The struct is packed in the order above, ``op`` in the most significant bits (115 bits in all).

Response struct ``ib_fpu_rsp_t``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ======  =======================================================================
field          width   meaning
=============  ======  =======================================================================
``result``     32      the result: an FP value for an FP destination; for an integer
                       destination the integer (FEQ/FLT/FLE: 0 or 1; FCLASS: the one-hot
                       class mask in bits 9:0; FMV.X.W: the bit pattern of ``a``;
                       FCVT.W[U].S: the converted integer)
``fflags``     5       exceptions raised by this operation, {NV, DZ, OF, UF, NX} (bit 4 NV
                       .. bit 0 NX, the order of ``fflags``); the core ORs them into
                       ``fflags`` when the response is taken
``dst_int``    1       1: write ``result`` to integer register ``rd``; 0: to FP register ``rd``
``rd``         5       ``req_i.rd`` of the operation
``tag``        6       ``req_i.tag`` of the operation
=============  ======  =======================================================================

Packed in the order above, ``result`` in the most significant bits (49 bits).

Operations, datapaths and latencies
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Latency L: a request taken in cycle t (``req_valid_i`` and ``req_ready_o`` high at the rising
edge that ends cycle t) has its response presented (``rsp_valid_o``) in cycle t + L, provided
the operation has been committed by then (``commit_i`` for it in a cycle up to and including
t + L) and no older response is waiting in the completion queue; otherwise it waits in the
queue (see Ordering). The datapaths never stall: latency is exact and independent of operand
values.

==================  ======  ========  =====  ===========================================
``ib_fpu_op_e``     value   datapath  L      result and destination
==================  ======  ========  =====  ===========================================
``FPU_FMADD``       0       FMA       5      FP: a * b + c, rounded once
``FPU_FMSUB``       1       FMA       5      FP: a * b - c
``FPU_FNMSUB``      2       FMA       5      FP: -(a * b) + c
``FPU_FNMADD``      3       FMA       5      FP: -(a * b) - c
``FPU_FADD``        4       FMA       5      FP: a + b
``FPU_FSUB``        5       FMA       5      FP: a - b
``FPU_FMUL``        6       FMA       5      FP: a * b
``FPU_FDIV``        7       div/sqrt  16     FP: a / b
``FPU_FSQRT``       8       div/sqrt  16     FP: square root of a
``FPU_FSGNJ``       9       misc      2      FP: {b[31], a[30:0]}
``FPU_FSGNJN``      10      misc      2      FP: {~b[31], a[30:0]}
``FPU_FSGNJX``      11      misc      2      FP: {a[31] ^ b[31], a[30:0]}
``FPU_FMIN``        12      misc      2      FP: minimumNumber(a, b)
``FPU_FMAX``        13      misc      2      FP: maximumNumber(a, b)
``FPU_FEQ``         14      misc      2      integer: a == b
``FPU_FLT``         15      misc      2      integer: a < b
``FPU_FLE``         16      misc      2      integer: a <= b
``FPU_FCLASS``      17      misc      2      integer: class mask of a
``FPU_FMV_X_W``     18      misc      2      integer: a (bit pattern, no change)
``FPU_FMV_W_X``     19      misc      2      FP: a (integer bit pattern, no change)
``FPU_FCVT_W_S``    20      misc      2      integer: a converted to signed 32-bit
``FPU_FCVT_WU_S``   21      misc      2      integer: a converted to unsigned 32-bit
``FPU_FCVT_S_W``    22      misc      2      FP: signed integer a converted
``FPU_FCVT_S_WU``   23      misc      2      FP: unsigned integer a converted
==================  ======  ========  =====  ===========================================

Values 24 to 31 are not operations; a request with one is an error (assertion).

Handshakes and acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``req_ready_o`` is combinational from ``req_i.op`` and registered state only (not from
  ``req_valid_i``, ``commit_i``, ``flush_i`` or ``rsp_ready_i``). The requester may drop
  ``req_valid_i`` or change ``req_i`` without a handshake (a flushed or redirected EX stage).
* A request is refused (``req_ready_o`` low) when any of these holds:

  - the write slot is taken: every accepted operation reserves the cycle t + L in which it
    completes, and a request whose t + L is already reserved waits. At most one operation
    completes per cycle. Conflicts: a misc operation taken three cycles after an FMA
    operation, an FMA or misc operation that would complete in the divider's completion
    cycle (FMA taken 11, misc taken 14 cycles after the FDIV/FSQRT).
  - FDIV or FSQRT while the divider iterates: the divider takes a new operation 14 cycles
    after the previous one at the earliest (it is free in the cycle in which the previous
    one normalizes its quotient). A killed FDIV or FSQRT frees it from the cycle after the
    flush.
  - the unit holds 8 operations, counted from its registers at the start of the cycle: the
    operations in the datapath registers (an operation killed by a flush leaves them at that
    cycle's edge) and the entries of the completion queue (the entry of a killed operation
    counts until it reaches the head of the queue and is dropped, one per cycle). The queue
    thus has room for every operation that can complete. The check is a register
    (``room_q``): in the cycle before, the count of the next cycle is formed from the next
    state of the datapaths' valid bits and of the queue's count, and the request accepted in
    that cycle selects between the two compares at the end, so ``req_ready_o`` is a few gates
    from registers (`Stage cuts and timing`_).

* Reservations of killed operations and of requests discarded by a flush stay: their
  completion cycle passes without a response.
* ``rsp_valid_o`` and ``rsp_o`` follow the AXI rule: once ``rsp_valid_o`` is high it stays high
  with the same ``rsp_o`` until ``rsp_ready_i``. ``rsp_o`` comes from registers (the last
  register of the completing datapath when the queue is empty, else the queue's head entry).
  ``rsp_valid_o`` is combinational from ``commit_i``: a head operation that is committed in the
  same cycle is presented in that cycle.
* The register-file write port of the FP pipe and the core's integer write path are expected to
  take every response (``rsp_ready_i`` high); a low ``rsp_ready_i`` keeps the response in the
  queue and delays all later ones.

Commit, kill and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An F instruction can trap only at decode, so the core sends it when it enters EX and commits it
at WB like any other instruction; it may complete after its commit.

* The unit numbers the accepted operations in acceptance order (4-bit sequence numbers, at most
  8 outstanding) and carries a committed flag with each through its datapath and the completion
  queue. The uncommitted operations hold consecutive numbers from the commit pointer, so the
  number identifies the one that ``commit_i`` commits; a committed operation may share its
  number with a younger one (after a flush the numbering restarts at the commit pointer, and a
  long FDIV can see the numbers wrap). ``commit_i`` commits the oldest accepted operation not
  yet committed; the core commits in program order, at most one FP operation per cycle (one
  FP arithmetic operation per pair). ``commit_i`` is only given for an accepted operation
  (assertion); it may come in any cycle from the cycle after the request's acceptance on,
  before or after its completion.
* ``flush_i`` kills every accepted operation that is not committed after this cycle's
  ``commit_i`` (a commit and a flush in one cycle: the oldest commits, the others die). Killed
  operations give no response and raise no flags. A request taken in a ``flush_i`` cycle is
  discarded in the same way. Committed operations always complete.
* A response is presented only for a committed operation: an operation that completes before its
  commit waits in the completion queue. The core therefore never sees a result it must discard,
  and writes FP destinations and accrues ``fflags`` when it takes the response.
* ``idle_o`` (registered state) is high when no operation is outstanding: the core's CSR
  instructions that access ``fflags``, ``frm`` or ``fcsr``, and changes of ``mstatus.FS``, wait
  for it.

Ordering of responses
~~~~~~~~~~~~~~~~~~~~~~

Responses leave in completion order (the queue is a FIFO in completion order), not in program
order: a misc or FMA operation taken after an FDIV completes before it. ``tag`` and ``rd``
identify the operation of each response. The unit does not order two writes to the same
destination: the core's scoreboard holds back an FP operation whose destination, or source, is
the destination of an outstanding operation. Each accepted operation that is not killed gets
exactly one response.

Timing in numbers (queue empty, operations committed in time, ``rsp_ready_i`` high):

* FMA operations: one per cycle; a dependent FMA operation can be taken 5 cycles after its
  producer (the core forwards ``rsp_o`` or reads the register file with write-through).
* FDIV, FSQRT: 16 cycles; one every 14 cycles; FMA and misc operations issue meanwhile.
* Misc operations: one per cycle, 2 cycles.

FP register file ``ib_fpu_regfile``
------------------------------------

32 registers of 32 bits in flops, each behind its own write enable (no reset: software writes
a register before reading it; the values after reset are undefined, as in RV32F).

================  ======  ==================================================================
port              dir     function
================  ======  ==================================================================
``clk_i``         in      clock
``rst_ni``        in      reset, active low (qualifies the assertions only: no flop is reset)
``raddr_i[3]``    in      read addresses: rs1, rs2, rs3 of the FP operation in IS
``rdata_o[3]``    out     read data, combinational, with write-through: a register written
                          in this cycle reads the value being written (port 1 over port 0)
``we_i[2]``       in      write enables: port 0 the unit's responses (FP destination), port 1
                          FLW and C.FLW/C.FLWSP at WB
``waddr_i[2]``    in      register numbers
``wdata_i[2]``    in      values
================  ======  ==================================================================

FSW reads its data through a read port at issue (the core shares port rs2 with it). The two
write ports do not write the same register in one cycle (the scoreboard orders a FLW behind an
outstanding FP operation with the same destination); if they do, port 1 wins and an assertion
reports it. Writes take effect at the clock edge.

Datapaths
---------

Encoding and special values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sign s, biased exponent e (8 bits), fraction f (23 bits). Zero: e = 0, f = 0. Subnormal: e = 0,
f != 0, value f * 2^-149, handled like a normal number with exponent 1 and no hidden bit.
Infinity: e = 255, f = 0. NaN: e = 255, f != 0, signalling when f[22] = 0. Every NaN result is
the canonical NaN 0x7fc00000; an operation raises NV when an input is a signalling NaN (FMIN,
FMAX, FEQ as below). FSGNJ*, FMV.X.W, FMV.W.X and FCLASS never raise flags and pass NaNs bit
for bit.

Rounding: RNE (to nearest, ties to even), RTZ (toward zero), RDN (toward minus infinity), RUP
(toward plus infinity), RMM (to nearest, ties away from zero). With the exact result x, its
truncation to the result's precision (24 significant bits, or the subnormal position), the
guard bit g below it and the sticky bit s (any bit below g), the increment is: RNE
g & (s | lsb); RTZ 0; RDN (g | s) & sign; RUP (g | s) & ~sign; RMM g. NX when g | s.

Overflow (the rounded result with unbounded exponent is at least 2^128): OF and NX; the result
is infinity in RNE and RMM, in RUP for a positive and RDN for a negative result, else the
largest finite number 0x7f7fffff with the result's sign.

Underflow: tininess after rounding. The result is tiny when the exact result is nonzero and its
rounding to 24 significant bits with unbounded exponent has a magnitude below 2^-126. UF is
raised when the result is tiny and inexact (NX); an exact tiny result raises nothing. The
delivered result is the exact result rounded at the subnormal position; it may be 2^-126
although the result was tiny: the exact result 2^-126 * (1 - 2^-24) in RNE is exact at 24 bits
(tiny) and a tie at the subnormal position, rounds to 0x00800000 and raises UF and NX.

Exact zeros: a sum of two values of opposite sign that cancels exactly is +0, or -0 in RDN; a
sum of two zeros of the same sign is that zero. FMUL's result sign is the product's sign (no
addend takes part). A product with a zero factor is a zero of the product's sign before the
addend is added.

FMA pipe
~~~~~~~~

FADD and FSUB run as a * 1.0 + b (b negated for FSUB); FMUL as a * b with no addend; FMSUB,
FNMSUB and FNMADD negate the addend, the product or both. The sum is formed exactly in a 78-bit
window plus a sticky bit and rounded once.

=====  ==================  ==============================================================
stage  module              work (estimated slow-corner delay of the longest path)
=====  ==================  ==============================================================
S1     ib_fpu_fma_unpack   request cycle: operand selection per operation, classification
                           (zero, subnormal, infinity, quiet and signalling NaN), the special
                           result (NaN, infinity, invalid) and its flags, effective signs;
                           product exponent ea + eb - 127 and alignment distance
                           d = ea + eb - 127 + 27 - ec; the four sub-products of the 24 x 24
                           significand product, split as in the integer multiplier
                           (16 x 16, 16 x 8, 8 x 16, 8 x 8). 16 x 16 product: about 1.5 ns
                           after the operand multiplexer.
S2     ib_fpu_fma_mul      the sub-products weighted and reduced (two carry-save levels, one
                           48-bit carry-propagate adder); in parallel the addend significand
                           shifted right by d into the 78-bit window (d <= 0: no shift, the
                           product lies entirely below the addend's rounding point; d >= 78:
                           the addend is only sticky), the bits shifted out ORed into the
                           sticky bit. 48-bit add: about 1.3 ns.
S3     ib_fpu_fma_add      effective addition or subtraction in 79 bits (window and sticky
                           bit): two subtractors in parallel (product - addend, addend -
                           product) and the non-negative one selected, or one adder; result
                           sign; the normalization limit (the shift that reaches exponent 1)
                           decoded into a one-hot mask. 79-bit add: about 1.5 ns.
S4     ib_fpu_fma_norm     leading-zero count of the sum ORed with the limit mask (so the count
                           never passes the subnormal limit), left shift by that count,
                           exponent of the result; guard, round and sticky bits of the shifted
                           sum. Count and 79-bit shift: about 1.2 ns.
S5     ib_fpu_fma_round    rounding increment by mode, the 31-bit increment of {exponent,
                           fraction} (a carry into the exponent renormalizes), overflow,
                           tininess after rounding, flags, the special or exact-zero result
                           selected; the completion register. About 1.8 ns.
=====  ==================  ==============================================================

Window: the addend's hidden bit sits at window bit 77 when d = 0 and the product's 2^0 bit at
bit 50; bits 3..0 lie below the product, so that a product with a subnormal factor (its leading
one up to 23 bits lower) still has its guard and round bits, and the addend's bits there, in the
window. When the addend's exponent exceeds the product's by more than 27 the addend stays at bit
77 and the product below it only contributes to guard and sticky bits (it lies at least three
bits below the addend's last bit). A zero product leaves the addend unshifted. The window's
exponent then is the addend's. When no addend takes part and the product lies below half the
smallest subnormal (window top below exponent 1), the significand is 0 with only the sticky bit
set.

Invalid (NV, canonical NaN): a signalling NaN input; 0 * infinity, also when the addend is a
quiet NaN; infinity - infinity between the product and the addend. Otherwise a NaN input gives
the canonical NaN without NV. An infinite product or addend gives infinity (no flags).

Divide and square root (``ib_fpu_divsqrt``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Restoring digit recurrence of radix 4: two quotient (root) bits per cycle, each from three
trial subtractions in parallel; no redundant digits, no loop over digits in a cycle.

==========  ====================================================================================
cycle       work
==========  ====================================================================================
t           request cycle: classification, special results (NaN, division by zero, infinity,
            zero, square root of a negative number), subnormal significands normalized by a
            leading-zero count and shift, result exponent (division: ea - eb + 127;
            square root: half the unbiased exponent, the significand doubled when the exponent
            is odd); the recurrence registers loaded
t+1..t+13   13 iterations: division r' = 4r - j * d with the largest j in {0, 1, 2, 3} that
            keeps r' >= 0 (trials 4r - d, 4r - 2d, 4r - 3d, the last through a carry-save
            level); square root r' = 16r + next four radicand bits - T_j with T_1 = 8q + 1,
            T_2 = 16q + 4, T_3 = 24q + 9 (q the root so far), root q' = 4q + j.
            26 result bits: the quotient in (0.5, 2) or the root in [1, 2), bits 2^0 to
            2^-25; the remainder's zero test gives the sticky bit. One 32-bit subtract and a
            select per cycle (about 1.6 ns)
t+14        quotient normalized (one-bit shift and exponent decrement when below 1); result
            exponent below 1: shifted right to the subnormal position, bits shifted out into
            sticky; tininess after rounding decided from the 24-bit rounding
t+15        rounding, overflow, flags, special result selected; the completion register
==========  ====================================================================================

Response in t + 16. The iteration registers are free from cycle t + 14, when the next FDIV or
FSQRT may be taken. Division: NV for 0/0, infinity/infinity and a signalling NaN; DZ for a
finite nonzero number divided by zero (result infinity with the xor of the signs); x/infinity is
a zero, infinity/x an infinity. Square root: NV for a negative nonzero number (including
-infinity) and a signalling NaN; the square root of -0 is -0, of +infinity +infinity. Square
roots never overflow, underflow or meet a tie.

Misc unit (``ib_fpu_misc``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two stages for every operation (the request cycle and one more), completion register at the end.

* FSGNJ, FSGNJN, FSGNJX, FMV.X.W, FMV.W.X: bit operations, no flags.
* FMIN, FMAX (minimumNumber and maximumNumber): -0 is less than +0; when one operand is a NaN
  the other is the result; when both are NaNs the canonical NaN; NV when either is a signalling
  NaN.
* FEQ: NV only for a signalling NaN input; FLT, FLE: NV for any NaN input; a NaN compares false.
  -0 equals +0.
* FCLASS: bit 0 -infinity, 1 negative normal, 2 negative subnormal, 3 -0, 4 +0, 5 positive
  subnormal, 6 positive normal, 7 +infinity, 8 signalling NaN, 9 quiet NaN; bits 31:10 zero.
* FCVT.W.S, FCVT.WU.S: rounded by rm; stage 1 shifts the significand to the integer position
  (guard and sticky of the bits shifted out), stage 2 rounds, negates and saturates in one
  adder. Out of range or NaN: NV and the RISC-V result: NaN and +infinity and positive values
  too large give 2^31 - 1 (W) or 2^32 - 1 (WU); -infinity and negative values too large give
  -2^31 (W) or 0 (WU). A negative value that rounds to 0 converts to 0 with NX only (WU); one
  that rounds to -1 or less is out of range for WU (NV, result 0). NX when in range and inexact.
* FCVT.S.W, FCVT.S.WU: stage 1 takes the magnitude and counts its leading zeros, stage 2 shifts
  it to the significand, rounds by rm and packs; NX when inexact; never overflows.

Completion queue (``ib_fpu_cq``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eight entries in completion order, one push and one pop per cycle, with fall-through: a
completing operation that is committed meets an empty queue and a ready consumer leaves in its
completion cycle without being stored. Each entry keeps its sequence number and committed flag;
``flush_i`` clears the entries of uncommitted operations in place, and a dead head entry is
dropped without a response (one per cycle).

Stage cuts and timing
---------------------

The cycle is 2.353 ns (425 MHz) at the slow corner of ASAP7, where a 32-bit adder takes about
1.1 ns and a 16 x 16 multiplier about 1.5 ns. The cuts above keep one wide adder, or one
multiplier, or one count-and-shift per stage. The request cycle (S1 of every datapath) starts
after the core's EX operand selection: the request should come straight from the IS/EX register
and the EX forwarding multiplexers, and the FP operands from the FP register file read in IS.
The figures above are estimates for planning. Measured: ``make synth-unit IB_UNIT=ib_fpu`` (ftl:
the flow's synthesis of the unit alone and its timing before placement, with the unit
constraints of the synthesis folder: the ports get 30 % of the cycle on each side), report
``build/syn/reports/asap7/ib_fpu_ftl/base/ib_timing_1_synth.rpt``: 17,915 standard cells
(2,213.9 um2, 1,621 flops), worst setup slack at the slow corner +351.7 ps (from the request
inputs through the request cycle), +1,058.2 ps register to register (the divider's recurrence:
remainder, digit selection, the 3q + 1 register), +493.3 ps to the outputs; hold met at both
corners (BC hold +30.8 ps). There is room to spare in every stage at this point; the place-and-route figures are not
measured.

Core integration
----------------

``rtl/core/ib_core_fp.sv`` holds the FP register file, the FP scoreboard and pairing rules, the
unit, its commit and flush, and the FP fields of the retirement port; ``ib_core`` instantiates
it in a generate block on ``HasFpu`` (channel has tie-offs in its place). The CSR state is in
``rtl/csr/ib_csr_fp.sv`` (also generated only with ``HasFpu``). Figures below are by design;
the measurements a test makes are named where it makes them.

Decode (DE)
~~~~~~~~~~~

Both decoders decode RV32F: FLW, FSW, the FMA group (fmt S), OP-FP, and with ``ib_rvc_expand``
C.FLW, C.FSW, C.FLWSP (any FP destination, f0 included) and C.FSWSP. An F instruction is an
illegal instruction (mtval = its encoding) while ``mstatus.FS`` is Off, and so is one that
rounds with a reserved rm (101, 110) or with DYN (111) while ``frm`` holds 101 to 111. The
rounding mode is resolved in DE from ``frm``: a CSR write of ``frm`` or ``fcsr``, and a write of
``mstatus`` that changes FS, refetch the instructions behind them. Without ``HasFpu`` every F
encoding, compressed or not, is illegal, as before. The uop carries ``frs1_en``, ``frs2_en``,
``frs3_en``, ``rs3``, ``frd_en`` (FP operands and destination), ``fpu_op``, ``fpu_rm`` and
``fp_csr``; integer operands and destinations keep ``rs1_en`` and ``rd_en`` (FMV.W.X and
FCVT.S.W[U] read integer rs1; FEQ, FLT, FLE, FCLASS, FMV.X.W and FCVT.W[U].S write integer rd).
FLW and FSW are memory operations (``FU_LSU``, word loads and stores); FP-unit operations have
``FU_FPU``.

Issue (IS) and pairing
~~~~~~~~~~~~~~~~~~~~~~~

* At most one FP-unit operation per pair, in either slot. FLW and FSW are the pair's memory
  operation (the rule of one memory operation per pair).
* One FP rs2 read per pair: an FSW and an FP-unit operation that reads rs2 do not pair.
* No FP-unit operation in slot 1 behind a control transfer or a predicted-taken slot 0 (the
  rule the divider has): a slot 1 dropped by slot 0's mispredict in EX has not reached the unit.
* Slot 1 does not pair when it reads or writes an FP register that slot 0 writes.
* FP scoreboard: a register is pending while an FP-unit operation that writes it is in EX, ME
  or WB or is committed without its response (``busy_q``; not in the response cycle, whose
  write the register file passes through to the IS read), or an FLW that writes it is in EX or
  ME (an FLW in WB is seen through the register file's write-through). An IS slot whose FP
  source or FP destination is pending waits; so a register has one write outstanding at most
  and the two write ports never meet. The integer scoreboard treats an FP-unit operation with
  an integer destination as a late producer (like a multiply): its reader waits while it is in
  EX and takes its result from WB.
* The FP register file is read in IS for the pair (port 0 rs1, port 2 rs3 of the FP-unit
  operation, port 1 rs2 of the FP-unit operation or the FSW data, slot 0 first) and the values
  are registered with the pair into EX. Integer sources (FMV.W.X, FCVT.S.W[U]) come through the
  EX forwarding network. The FSW data replaces the store's rs2 at the load-store unit's EX input.
* A CSR instruction on ``fflags``, ``frm``, ``fcsr`` or ``mstatus`` (``fp_csr``) waits in IS
  until no FP-unit operation or FLW is in EX, ME or WB, the unit is idle (``idle_o``) and the
  last commit and Dirty pulse have been applied; its read in ME and its write in WB then see
  every older FP result and flag.

Dispatch, commit and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* EX: the FP-unit operation's request (operands from the EX register and, for an integer
  source, the forwarding multiplexer; rounding mode from decode; tag = sequence number below)
  is valid when the uop would leave EX (no ME stall, no divide waiting); EX holds while the
  unit refuses it (``req_ready_o`` low). So the unit takes an operation exactly in the cycle its
  uop leaves EX, and an accepted operation always enters ME.
* WB: an FP-unit operation commits with its pair (it cannot trap at WB). The unit's
  ``commit_i`` is that commit registered (one cycle later) and ``flush_i`` is the commit
  redirect, which follows a trap, interrupt or halt at WB by one cycle: in that cycle the
  registered commit of the last committed operation and the flush of the younger ones come
  together, as the unit's rule for a commit and a flush in one cycle requires. Committed
  operations always complete, also across traps, interrupts and debug halts; interrupt entry
  does not wait for them.
* FP destinations: the unit's response writes the FP register file (port 0, write-through to
  IS) and clears ``busy_q``; FLW writes port 1 at its commit. Integer destinations: every such
  operation is a misc operation (latency 2), so it completes in its WB cycle at the latest;
  ``ib_core_fp`` captures the result and flags from the unit's completion output
  (``cpl_valid_o``/``cpl_o``: the misc datapath's completion register, so that no other
  datapath's completion selects the WB value) and WB writes the integer register file like a
  multiply result.
  The later response of that operation only accrues its flags.
* Flags accrue into ``fflags`` when a response is taken (both destination kinds). ``mstatus.FS``
  becomes Dirty one cycle after the commit of an FLW or of an FP-unit operation with an FP
  destination, on a nonzero flag accrual, and on a CSR write of ``fflags``, ``frm`` or ``fcsr``.
* Sequence numbers (``fp_tag``): the uncommitted operations hold consecutive numbers from the
  count of committed FP-unit operations (modulo 16); after a flush numbering restarts there.
  This is the unit's own sequence number: the n-th FP-unit operation committed since reset
  (every destination kind, counted from 0) has tag n mod 16. The FP-unit operations of abstract
  commands (debug mode) take numbers too but have neither kind of record (the request tag's
  bit 4 marks them), so the numbers of the records can skip.

* Response forwarding: ``ib_fpu`` announces the response of the next cycle (``nxt_valid_o``,
  ``nxt_rd_o``, from registered state: a committed operation in the stage before a completion
  register while the completion queue is empty and keeps nothing). A register so announced is
  not pending for IS: its reader issues in that cycle, and in its first EX cycle the port takes
  the response (``rsp_o.result``) instead of the value read in IS, captured if EX holds.

Latencies seen by a dependent instruction (by design; the measurements are the FP throughput
tests'): FMA, FDIV or FSQRT to a dependent FP-unit operation (or FSW, FMV.X.W): the consumer's
request is taken in the producer's response cycle, 5 (16) cycles after the producer's, when the
producer has committed by then and the queue is empty; a reader that misses the announcement
issues in the response cycle (the register file passes the written value through to the IS
read), one cycle later. A misc operation with an FP destination completes before its
registered commit, so it responds from the queue one cycle after its WB and its reader issues
in that cycle: its request is taken 4 cycles after the producer's. FLW to an FP reader: 2 bubbles (the reader issues with
the FLW in WB, through the write-through). FP-unit operation with an integer destination to an
integer reader: 1 bubble (as a multiply).

Retirement port
~~~~~~~~~~~~~~~

``ib_retire_t`` gains ``frd_we``, ``frd``, ``frd_wdata`` (FLW, C.FLW, C.FLWSP: the loaded word),
``fp_late`` and ``fp_tag`` (an FP-unit operation with an FP destination: nothing else of its
result is in the record), and ``fflags`` (an FP-unit operation with an integer destination,
which retires like a multiply: ``rd_we``, ``rd``, ``rd_wdata`` and its flags). FSW retires as a
store (``mem_wdata`` the FP register's value). The FP fields are registered with the record and
are zero in channel and in records that are not retired instructions. ``fp_done_o``
(``ib_fp_done_t``: ``valid``, ``tag``, ``frd``, ``frd_wdata``, ``fflags``), an output of
``ib_core`` and ``ib_complex``, reports each response with an FP destination one cycle after
it is taken: at most one per cycle, in the unit's completion order, always after the
retirement record of its instruction (the response comes after the registered commit). Killed
operations give neither record. The trace unit does not see ``fp_done_o``; the lockstep unit
compares the FP fields of the retirement records, not ``fp_done_o``.

CSRs
~~~~

``misa.F`` (bit 5) is set with ``HasFpu``. ``fflags`` (0x001), ``frm`` (0x002) and ``fcsr``
(0x003: ``frm`` in bits 7:5, ``fflags`` in bits 4:0) are read and written by CSR instructions
while FS is not Off (illegal while it is Off, and in channel, where they do not exist).
``mstatus.FS`` (bits 14:13) is written with any of its four values and resets to Off;
``mstatus.SD`` (bit 31, read-only) reads FS = Dirty. See :doc:`csr`.

Debug
~~~~~

Abstract register commands with REGNO 0x1020 to 0x103F read and write f0 to f31 (ftl only; in
channel they are unsupported, ERR 5). The sequences move the value through x1 (saved and
restored) with FMV.X.W and FMV.W.X, so they need ``mstatus.FS`` not Off (else ERR 3, as for
any exception); ``fcsr``, ``frm`` and ``fflags`` are CSRs (REGNO 0x001 to 0x003). See
:doc:`debug`.

Checks of the integration
~~~~~~~~~~~~~~~~~~~~~~~~~~

Run on the integrated source (after the final RTL change, the IS read of a register in its
response cycle, the ftl runs below were repeated; the channel runs are of the source just
before it, which differs only in FP logic that channel does not build): ``make lint`` and
``make elab``
(ftl and channel), ``make test-fpu`` (the unit bench: 1,000,007 operations, 1,372 of 1,372
bins; the new outputs
``cpl_o`` and ``nxt_rd_o`` are not observed by the bench, the assertion on the announced
response held throughout), ``make formal-ib_decoder`` (the decoder's interface proof with the FP
state free: passed). Top level, with the environment's RV32F reference model and FP programs
(each test's default seed): ftl ``rand``, ``ftl_ipc`` (IPC 1.508), ``branch_perf`` (0.391
bubbles per predicted-taken branch, mispredict worst 4, mean 4.000 over 289), ``irq_lat`` (worst
19 cycles), ``dbg_regacc``, ``dbg_fpreg``, ``prog:c_mix``, ``prog:fp_arith``, ``prog:fp_c``,
``prog:fp_off``, ``fp_irq`` passed; channel ``rand``, ``ftl_ipc`` (IPC 1.373), ``branch_perf``
(0.453 bubbles; mispredict worst 4, mean 4.000 over 507), ``irq_lat`` (19), ``dbg_regacc``,
``prog:c_mix``, ``prog:fp_off`` passed: the integer figures are those of the source before the
integration. ``fp_tput`` (ftl, on the final source): independent FMADD stream 1.000 cycles per
FMADD (0.992 on an earlier source), dependent chain 5.000 cycles per FMADD, dot product from DTCM 0.508 FMADD per cycle:
passed. ``fp_rand`` ran without a mismatch (1,354 completion records matched) and failed
its own minimum of 2,000 FP-unit operations retired (1,439).

Channel elaboration (``make elab``): 30,254 cells before optimization against 29,672 for the
source before the integration: no FP unit, register file or FP CSR is instantiated; the
difference is the constant-zero FP fields of the wider uop and retirement structs and their
compares, which the elaboration check does not optimize away (channel was not synthesized).

Development checks
------------------

The committed test of the unit is the unit bench ``make test-fpu`` (:doc:`verification`, *FP
unit bench*), written from this chapter and the specifications against the reference model's
RV32F arithmetic. Run on this source (ftl, seed 1): 1,000,007 operations checked against the
model (result, flags, destination kind, rd), 1,050,538 accepted, 50,484 killed by flushes,
662,786 with the latency of the table checked exactly, 16 resets under traffic, 3,368,897
cycles; in the FMA-only stream phases a request was taken in 125,003 of 125,016 cycles;
442,766 refusals with eight operations in the unit; 117,148 results rounded from an exact tie
(every operation that can meet one, in every rounding mode); no mismatch, every bin of the
bench's covergroup hit (1,372 of 1,372). ``ib_fpu_regfile``:
599,920 reads against an array model (129,579 of them write-through), passed. In channel both
units stop elaboration with their configuration error (Verilator). Port 1 over port 0 of the
register file was not run (the assertion stops the run). Two faults planted in copies of
``ib_fpu_pkg.sv`` (not in the repository), each run for 60,000 operations, were caught: RNE
without ties to even (``guard && sticky``; result mismatches from the first mixed phase) and a
flush that kills nothing (a response for a killed operation in the first flush).

During development the following checks were run; they are not part of the repository:

* ``make lint`` and ``make elab`` with ``ib_fpu`` and ``ib_fpu_regfile`` as tops (ftl): clean.
* A bench driving ``ib_fpu`` with 790,000 operation vectors whose expected results and flags
  came from a model written separately from the RTL in exact rational arithmetic (itself
  compared with the host's IEEE 754 hardware on 60,000 operations in four rounding modes):
  every operation, the five rounding modes (and any rm value for the operations that do not
  round), operands biased to zeros, subnormals, infinities, NaNs, cancellation, ties, results
  near 2^-126 and conversion limits; random issue, commit, flush and response back-pressure,
  each response checked for value, flags, destination kind, rd, tag, a commit before it and
  no response for a killed operation; 690,000 of the vectors one at a time with the latency of
  the table checked exactly; 150,000 FMA-group operations streamed in 150,005 cycles. All
  passed; a planted fault (RNE without ties to even) was caught.
* ``ib_fpu_regfile``: 600,000 reads with write-through against an array model: passed.

Assertions
----------

At the end of each module (simulation only): the request operation is legal and the rounding
mode is one of the five; a request is taken only when ready; at most one datapath completes per
cycle; ``commit_i`` only while an accepted operation is uncommitted; the divider is started
only when free and finishes in exactly 16 cycles; the completion queue never overflows;
``rsp_valid_o`` holds with stable ``rsp_o`` until taken; results are known (no X) when valid;
the register file's write ports do not collide.
