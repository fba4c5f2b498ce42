Decode and issue
================

``ib_idu`` holds the DE and IS stages of both slots: two decoders with RVC expansion, the
direct-JAL redirect, the two-slot IS register, the pairing rules, the scoreboard, the register
file and the forwarding selects. Its ports are given in :doc:`interfaces` (``ib_idu``).

Structure
---------

::

   fe_instr_i[0] --> ib_decoder (ib_rvc_expand) --+--> JAL redirect --> de_redirect_o (reg)
   fe_instr_i[1] --> ib_decoder (ib_rvc_expand) --+          |
                                                  v          v
                                     ib_issue: IS register (2 slots)
                                       pairing, scoreboard, forwarding selects
                                       ib_regfile (4 read, 2 write ports)
                                                  |
                                                  v
                                        is_valid_o[1:0], is_o[1:0] --> EX

==================  =========================================================================
module              function
==================  =========================================================================
``ib_idu``          DE stage: two decoders, direct-JAL detection and registered redirect;
                    instantiates ``ib_issue``
``ib_decoder``      one instruction: RVC expansion, decode into ``ib_uop_t``, exceptions
``ib_decoder_fp``   RV32F computational instructions (FMA group, OP-FP) for ``ib_decoder``
``ib_rvc_expand``   RV32C instruction to its 32-bit equivalent, reserved encodings flagged
``ib_issue``        IS stage: IS register, take count, pairing, scoreboard, forwarding selects
``ib_regfile``      32 x 32 flops, x0 hard zero, 4 read ports with write-through, 2 write ports
==================  =========================================================================

DE stage
--------

DE has no register of its own. The two instructions at the head of the instruction queue
(``fe_valid_i``, ``fe_instr_i``) are decoded in the cycle they are presented and written into the
IS register when there is room. ``de_take_o`` tells fetch how many were taken: as many as the IS
register has free slots after this cycle's issue, in order (thermometer, a subset of
``fe_valid_i``). Nothing is taken while ``flush_i`` or the decode redirect is asserted.

Decoded micro-operation
~~~~~~~~~~~~~~~~~~~~~~~

Every field of ``ib_uop_t`` is driven for every instruction. Fields that an instruction class
does not use carry these defaults: ``alu_op = ALU_ADD``, ``opa_sel = OPA_RS1``,
``opb_sel = OPB_RS2``, ``br_op = BR_NONE``, ``cf_type = CF_BRANCH``, ``md_op = MD_MUL``,
``mem_op = MEM_NONE``, ``mem_size = SIZE_W``, ``mem_unsigned = 0``, ``amo_op = AMO_SWAP``,
``csr_op = CSR_OP_NONE``, ``csr_imm = 0``, ``sys_op = SYS_NONE``, ``serialize = 0``,
``exc = 0``, ``imm = 0``. ``csr_addr`` is always instruction bits [31:20]. ``pc``, ``is_rvc``
and ``bp`` come from fetch; ``insn`` is the original encoding (compressed ones in [15:0], upper
half zero).

* ``rs1_en``/``rs2_en``: the instruction format reads the register (also when it is x0).
  ``rs1``/``rs2`` are always the register fields of the (expanded) instruction, so for the CSR
  immediate forms ``rs1`` is the immediate's five bits. The issue logic never forwards or holds
  for x0.
* ``rd_en``: the instruction writes ``rd`` and ``rd`` is not x0.
* ``imm``: sign-extended I, S, B, U or J immediate by format; zero-extended 5-bit immediate for
  CSRRWI/CSRRSI/CSRRCI; zero for AMO, LR, SC and CBO (address = rs1) and for the unary OP-IMM
  operations (CLZ, CTZ, CPOP, SEXT.B, SEXT.H, ORC.B, REV8, BREV8, ZIP, UNZIP).

==================  ======  =========  =======  =========  ==========================================
class               fu      alu_op     opa_sel  opb_sel    other fields
==================  ======  =========  =======  =========  ==========================================
LUI                 ALU     PASS_B     ZERO     IMM
AUIPC               ALU     ADD        PC       IMM
OP-IMM, OP          ALU     per table  RS1      IMM / RS2  shift amount is operand b [4:0]
branch              BR      ADD        PC       IMM        ``br_op``; ``cf_type = CF_BRANCH``
JAL                 BR      ADD        PC       IMM        ``br_op = BR_JAL``; link pc + 2/4
JALR                BR      ADD        RS1      IMM        ``br_op = BR_JALR``; target bit 0 cleared
load                LSU     ADD        RS1      IMM        ``mem_op = MEM_LOAD``, size, unsigned
store               LSU     ADD        RS1      IMM        ``mem_op = MEM_STORE``; rs2 = store data
LR.W, SC.W, AMO     LSU     ADD        RS1      IMM (0)    ``mem_op``, ``amo_op``, ``serialize``
FENCE, FENCE.I      LSU     ADD        RS1      IMM        ``mem_op``, ``serialize``; no registers
CBO.*               LSU     ADD        RS1      IMM (0)    ``mem_op = MEM_CBO_*``
MUL .. MULHU        MUL                RS1      RS2        ``md_op``
DIV .. REMU         DIV                RS1      RS2        ``md_op``
CSR*                CSR                                    ``csr_op``, ``csr_imm``, ``serialize``
ECALL .. WFI        SYS                                    ``sys_op``, ``serialize``
illegal, fetch err  NONE                                   ``exc``, cause, tval; no registers
==================  ======  =========  =======  =========  ==========================================

For ``FU_BR`` the ALU fields describe the target computation (``opa + imm``); the branch compare
uses rs1 and rs2 as given by ``br_op``, and the link value is pc + 2 (compressed) or pc + 4.

``cf_type`` follows the return-address-stack hints of the RISC-V unprivileged specification
(section "Unconditional Jumps"), with link registers x1 and x5:

==================================================  ===========
instruction                                         cf_type
==================================================  ===========
conditional branch                                  CF_BRANCH
JAL or JALR with rd a link register                 CF_CALL
JALR with rs1 a link register, rd not a link        CF_RET
any other JAL or JALR                               CF_JUMP
==================================================  ===========

A JALR whose rd and rs1 are both link registers (equal or not) is a call.

Decode table (32-bit instructions)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every encoding not listed is illegal. Fields written ``-`` are free (any value is legal).

==========  ======  ===========================================================================
opcode      funct3  decoded (funct7 or imm[11:0] given where it selects)
==========  ======  ===========================================================================
LUI         -       LUI
AUIPC       -       AUIPC
JAL         -       JAL
JALR        000     JALR
BRANCH      000     BEQ; 001 BNE; 100 BLT; 101 BGE; 110 BLTU; 111 BGEU (010, 011 illegal)
LOAD        000     LB; 001 LH; 010 LW; 100 LBU; 101 LHU (011, 110, 111 illegal)
STORE       000     SB; 001 SH; 010 SW (others illegal)
OP-IMM      000     ADDI; 010 SLTI; 011 SLTIU; 100 XORI; 110 ORI; 111 ANDI
OP-IMM      001     funct7 0000000 SLLI; 0010100 BSETI; 0100100 BCLRI; 0110100 BINVI;
                    imm 0x600 CLZ, 0x601 CTZ, 0x602 CPOP, 0x604 SEXT.B, 0x605 SEXT.H,
                    0x08F ZIP
OP-IMM      101     funct7 0000000 SRLI; 0100000 SRAI; 0110000 RORI; 0100100 BEXTI;
                    imm 0x287 ORC.B, 0x698 REV8, 0x687 BREV8, 0x08F UNZIP
OP          -       funct7 0000000: ADD SLL SLT SLTU XOR SRL OR AND (funct3 000..111)
OP          -       funct7 0100000: 000 SUB; 101 SRA; 111 ANDN; 110 ORN; 100 XNOR
OP          -       funct7 0000001: MUL MULH MULHSU MULHU DIV DIVU REM REMU (000..111)
OP          -       funct7 0010000: 010 SH1ADD; 100 SH2ADD; 110 SH3ADD
OP          -       funct7 0000101: 100 MIN; 101 MINU; 110 MAX; 111 MAXU
OP          -       funct7 0110000: 001 ROL; 101 ROR
OP          -       funct7 0100100: 001 BCLR; 101 BEXT. 0110100: 001 BINV. 0010100: 001 BSET
OP          -       funct7 0000100: 100 PACK (ZEXT.H when rs2 = x0); 111 PACKH
OP          -       funct7 0000111: 101 CZERO.EQZ; 111 CZERO.NEZ
AMO         010     funct5 00010 LR.W (rs2 must be x0); 00011 SC.W; 00001 AMOSWAP; 00000
                    AMOADD; 00100 AMOXOR; 01100 AMOAND; 01000 AMOOR; 10000 AMOMIN; 10100
                    AMOMAX; 11000 AMOMINU; 11100 AMOMAXU; aq and rl free
MISC-MEM    000     FENCE (fm, pred, succ, rs1, rd free: FENCE.TSO and PAUSE are fences)
MISC-MEM    001     FENCE.I (imm, rs1, rd free)
MISC-MEM    010     rd = x0 and imm 0x000 CBO.INVAL, 0x001 CBO.CLEAN, 0x002 CBO.FLUSH
SYSTEM      000     exact: 0x00000073 ECALL, 0x00100073 EBREAK, 0x30200073 MRET,
                    0x70200073 MNRET, 0x10500073 WFI
SYSTEM      001     CSRRW; 010 CSRRS; 011 CSRRC; 101 CSRRWI; 110 CSRRSI; 111 CSRRCI
LOAD-FP     010     FLW (``HasFpu``; others illegal)
STORE-FP    010     FSW (``HasFpu``; others illegal)
MADD        rm      FMADD.S (fmt = insn[26:25] = 00; ``HasFpu``); MSUB, NMSUB, NMADD: FMSUB.S,
                    FNMSUB.S, FNMADD.S
OP-FP       rm      funct7 0000000 FADD.S, 0000100 FSUB.S, 0001000 FMUL.S, 0001100 FDIV.S,
                    0101100 FSQRT.S (rs2 = 0), 1100000 FCVT.W.S / FCVT.WU.S (rs2 0 / 1),
                    1101000 FCVT.S.W / FCVT.S.WU (rs2 0 / 1) (``HasFpu``)
OP-FP       -       funct7 0010000: 000 FSGNJ.S, 001 FSGNJN.S, 010 FSGNJX.S; 0010100: 000
                    FMIN.S, 001 FMAX.S; 1010000: 010 FEQ.S, 001 FLT.S, 000 FLE.S; 1110000 (rs2
                    = 0): 000 FMV.X.W, 001 FCLASS.S; 1111000 (rs2 = 0): 000 FMV.W.X
                    (``HasFpu``)
==========  ======  ===========================================================================

RV32F (``HasFpu``, ftl): every F instruction above, and C.FLW, C.FSW, C.FLWSP, C.FSWSP, is
illegal while ``mstatus.FS`` is Off (``fs_off_i``); one whose funct3 is a rounding mode (rm) is
illegal when rm is 101 or 110, or 111 (DYN) while ``frm`` (``frm_i``) holds 101 to 111; DYN is
resolved from ``frm`` into ``fpu_rm``. ``frm_i`` and ``fs_off_i`` come from CSR registers whose
writes refetch, so the instructions behind such a write are decoded again. Without ``HasFpu``
all of them are illegal. FLW and FSW decode to ``FU_LSU`` word loads and stores with
``frd_en`` (FLW) or ``frs2_en`` (FSW data); the others to ``FU_FPU`` with ``fpu_op``,
``fpu_rm``, ``frs1_en``, ``frs2_en``, ``frs3_en`` (``rs3`` = insn[31:27]) and ``frd_en``, or
``rs1_en`` for the integer source of FMV.W.X and FCVT.S.W[U] and ``rd_en`` for the integer
destination of FEQ, FLT, FLE, FCLASS, FMV.X.W and FCVT.W[U].S. A CSR instruction on
``fflags``, ``frm``, ``fcsr`` or ``mstatus`` has ``fp_csr`` set.

The shift-immediate forms require the exact funct7 shown, so an RV32 shift amount with bit 5
set is illegal. Whether a CSR address exists, is writable or is accessible in the current
privilege mode, and whether MRET, MNRET or WFI is allowed in U-mode, is checked by the CSR unit,
not here: the decoder has no privilege or CSR-map state. A CSRRS/CSRRC (or immediate form)
writes only when ``rs1`` is not zero, a CSRRW reads only when ``rd_en``; the CSR unit applies
these rules from ``rs1`` and ``rd_en``. ECALL and EBREAK do not set ``exc``: their cause depends
on the privilege mode and on debug state, so commit raises them from ``sys_op``.

Exceptions
~~~~~~~~~~

* ``fetch_err``: ``exc = 1``, ``exc_cause = EXC_INSN_ACCESS``, ``exc_tval = pc`` (pc + 2 when
  ``fetch_err_hi``). This has priority over an illegal encoding.
* Illegal instruction (32-bit or RVC): ``exc = 1``, ``exc_cause = EXC_ILLEGAL_INSN``,
  ``exc_tval`` = the instruction bits (the 16-bit original, zero-extended, for a compressed one).
* An excepting uop has ``fu = FU_NONE``, no register reads or writes, no memory, control,
  multiply, CSR or system operation and ``serialize = 0``; it travels to WB and traps there.

RVC expansion
~~~~~~~~~~~~~

Each RV32C instruction becomes its 32-bit equivalent, which the 32-bit decoder then decodes.
Registers written ``rd'``, ``rs1'``, ``rs2'`` are x8 + the 3-bit field. HINT encodings (for
example C.NOP with a non-zero immediate, C.LI/C.MV/C.ADD/C.SLLI with rd = x0, C.LUI with rd =
x0, shift amount zero) are legal and expand like the instruction they resemble, which writes
nothing or writes rd with its own value.

=========  ======  ===========================================  ===================================
quadrant   funct3  instruction and expansion                    illegal (reserved or not RV32C)
=========  ======  ===========================================  ===================================
C0         000     C.ADDI4SPN: addi rd', x2, nzuimm             nzuimm = 0 (includes 0x0000)
C0         001     C.FLD                                        always (no D)
C0         010     C.LW: lw rd', uimm(rs1')
C0         011     C.FLW: flw rd', uimm(rs1')                   without ``HasFpu``
C0         100     reserved                                     always
C0         101     C.FSD                                        always
C0         110     C.SW: sw rs2', uimm(rs1')
C0         111     C.FSW: fsw rs2', uimm(rs1')                  without ``HasFpu``
C1         000     C.NOP / C.ADDI: addi rd, rd, imm
C1         001     C.JAL: jal x1, offset
C1         010     C.LI: addi rd, x0, imm
C1         011     C.ADDI16SP (rd = x2): addi x2, x2, nzimm     nzimm = 0
C1         011     C.LUI (rd != x2): lui rd, nzimm              nzimm = 0
C1         100     C.SRLI, C.SRAI: srli/srai rd', rd', shamt    shamt[5] = 1
C1         100     C.ANDI: andi rd', rd', imm
C1         100     C.SUB, C.XOR, C.OR, C.AND                    bit 12 = 1 (C.SUBW, C.ADDW,
                                                                reserved)
C1         101     C.J: jal x0, offset
C1         110     C.BEQZ: beq rs1', x0, offset
C1         111     C.BNEZ: bne rs1', x0, offset
C2         000     C.SLLI: slli rd, rd, shamt                   shamt[5] = 1
C2         001     C.FLDSP                                      always
C2         010     C.LWSP: lw rd, uimm(x2)                      rd = x0
C2         011     C.FLWSP: flw rd, uimm(x2) (rd = f0 legal)    without ``HasFpu``
C2         100     C.JR: jalr x0, 0(rs1)                        rs1 = x0
C2         100     C.MV: add rd, x0, rs2
C2         100     C.EBREAK (bit 12, rs1 = rs2 = x0): ebreak
C2         100     C.JALR: jalr x1, 0(rs1)
C2         100     C.ADD: add rd, rd, rs2
C2         101     C.FSDSP                                      always
C2         110     C.SWSP: sw rs2, uimm(x2)
C2         111     C.FSWSP: fsw rs2, uimm(x2)                   without ``HasFpu``
=========  ======  ===========================================  ===================================

Direct-JAL redirect
~~~~~~~~~~~~~~~~~~~

A JAL, C.J or C.JAL without a fetch error whose ``bp.pred_taken`` is 0 (the BTB missed it) is
detected from the raw bits of each slot, in parallel with the decoder; its target pc + imm and
return address pc + 2/4 are computed by two adders per slot. When DE takes such a JAL into the
IS register:

* the redirect is registered: ``de_redirect_valid_o`` is high for one cycle in the next cycle
  with ``pc`` = the target, ``is_call`` when rd is x1 or x5, ``ret_addr`` = pc + 2/4;
* the JAL enters IS with ``bp.pred_taken = 1`` and ``bp.pred_target`` = the target, so EX sees a
  correctly predicted jump (the BTB is updated from EX as for any jump that missed);
* the younger instruction presented with it (when the JAL is in slot 0) is not taken;
  fetch drops its queue in the redirect cycle, when it presents nothing.

When both slots hold such a JAL only the older one redirects (the younger is not taken). The
registered redirect is dropped by ``flush_i`` (its output is masked in a flush cycle and it is
not set in one). A BTB hit with a wrong target, a JALR and a branch are resolved in EX.
An instruction that fetch predicted taken but is not a control transfer (BTB alias) keeps its
``bp`` and is corrected by EX.

IS stage
--------

IS register and take count
~~~~~~~~~~~~~~~~~~~~~~~~~~

The IS register holds up to two uops (valid bits thermometer: slot 1 valid implies slot 0
valid). In a cycle, ``n`` of them issue (0, 1 or 2). What stays moves down to slot 0 (slot 1
moves to slot 0 when only slot 0 issued), and DE fills the free slots behind it in order:

==================  ===============  ===============  ============
left after issue    IS slot 0 next   IS slot 1 next   DE may take
==================  ===============  ===============  ============
2 (none issued)     slot 0           slot 1           0
1                   left one         DE slot 0        1
0                   DE slot 0        DE slot 1        2
==================  ===============  ===============  ============

On ``flush_i`` both valid bits clear and nothing is taken. An instruction therefore spends at
least one cycle in IS (decode in DE, register read and issue in IS). ``ex_ready_i`` comes late
(behind ME's stall), so the take is formed for both of its values (the offered slots leave IS,
or every valid slot stays) and ``ex_ready_i`` selects one at the end, as do the two issue
events (``perf_dual_issue_o``, ``perf_issue_stall_o``); the rest of the issue decision depends
on registered state only (IS register, the destination tags of EX, ME and WB). The decode
redirect's target is chosen by the JAL bits alone (slot 0 when its JAL redirects), not behind
the take: it is loaded only when a redirecting JAL is taken, and then slot 0 is taken.

Issue decision
~~~~~~~~~~~~~~

``is_valid_o`` offers the pair to EX; it does not depend on ``ex_ready_i`` (valid never depends
on ready), and the pair is taken when ``ex_ready_i`` is high. ``is_valid_o`` is zero while
``flush_i`` is asserted.

Slot 0 of IS is offered when it is valid and no source operand depends on a late producer in EX
(scoreboard below). Slot 1 is offered with it only when slot 0 is offered and none of these hold:

* slot 1 reads a register (not x0) that slot 0 writes (intra-pair RAW);
* both are memory operations (``fu = FU_LSU``);
* both are multiply or divide (``FU_MUL`` or ``FU_DIV``);
* both are control transfers (``FU_BR``);
* slot 1 is a divide and slot 0 is a control transfer or was predicted taken: a divide holds EX
  while it iterates, and the branch beside it would resolve (and redirect) only when the divide
  ends;
* slot 0 or slot 1 has ``serialize`` set (CSR, FENCE, FENCE.I, ECALL, EBREAK, MRET, MNRET, WFI,
  AMO, LR, SC), or slot 0 has ``exc`` set;
* ``single_issue_i``;
* slot 1 itself depends on a late producer in EX;
* ``fp_hold_i[1]`` (``ib_core_fp``, with ``HasFpu``): both are FP-unit operations, both read an
  FP rs2, slot 1 is an FP-unit operation behind a control transfer or predicted-taken slot 0,
  slot 1 reads or writes an FP register slot 0 writes, or slot 1's FP source or destination is
  pending in the FP scoreboard.

Slot 0 is also held by ``fp_hold_i[0]``: its FP source or destination is pending, or it is a CSR
instruction with ``fp_csr`` while an FP operation is in flight (:doc:`fpu`, *Core integration*).
The FP holds come from the IS register and registered state only.

A held slot 1 issues as slot 0 of a later pair. In-order issue follows from the structure: slot 1
never issues without slot 0.

``ex_ready_i`` must mean "EX advances into ME in this cycle" (or EX is empty *and* ME advances):
the forwarding selects are computed on the assumption that the producers in EX and ME move on
with the issued pair. An empty EX in front of a stalled ME must not take a pair, or a consumer
would be issued with ``FWD_WB*`` for a producer that is still in ME.

Scoreboard and forwarding selects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each source operand (enabled, not x0) of each IS slot the destination tags ``ex_dst_i``,
``me_dst_i`` are compared with the register number. The youngest producer wins: EX slot 1, EX
slot 0, ME slot 1, ME slot 0, then the register file (which includes WB by write-through).

======================  ===========  ==================================================
youngest producer       select       note
======================  ===========  ==================================================
EX slot 1 / slot 0      FWD_ME1/0    it will be in ME when the consumer is in EX
ME slot 1 / slot 0      FWD_WB1/0    it will be in WB when the consumer is in EX
WB, or none             FWD_RF       register file read with write-through
======================  ===========  ==================================================

If the youngest producer in EX has ``late`` set (load, LR, SC, AMO, multiply, CSR read, FP-unit
operation with an integer destination: its
result is not ready in ME) the consumer is held in IS for that cycle: one bubble for a
load-use or multiply-use pair. A producer in ME or WB is always forwardable. The selects assume
that EX, ME and WB advance together with the issued pair, which holds whenever EX takes it.
``wb_dst_i`` is not needed for the selects (WB values come through the write-through); it is
used by the assertions that check register-file writes against the WB tags.

Register file
~~~~~~~~~~~~~

``ib_regfile``: x1 to x31 in flops without reset (x0 reads zero and is never written), two
write ports from WB (slot 1 wins when both write the same register), four combinational read
ports (IS slot 0 rs1/rs2, IS slot 1 rs1/rs2). A read of a register that WB writes in the same
cycle returns the value being written (write-through; slot 1's value when both write it).

Parameters
~~~~~~~~~~

``ib_idu``, ``ib_decoder``, ``ib_issue`` and ``ib_regfile`` take the configuration struct
``Cfg`` (``ib_idu`` passes its own to the others). ``ib_idu`` uses ``IqEntries`` and checks at
elaboration that the instruction queue presents two instructions (``IqEntries >= 2``); the
others use no field (the ISA and the two slots are the same in every configuration).
``ib_regfile`` also has ``NumRead`` (4) and ``NumWrite`` (2), checked to be at least 1.
``ib_rvc_expand`` is a leaf function of the decoder (a combinational mapping of 16 instruction
bits) and takes no ``Cfg`` parameter; its header says so.

Performance events
~~~~~~~~~~~~~~~~~~

====================  ==========================================================
output                counts a cycle in which
====================  ==========================================================
perf_dual_issue_o     EX took two instructions
perf_issue_stall_o    IS slot 0 was valid but EX did not take it (scoreboard or
                      back-end)
perf_issue_empty_o    IS slot 0 was empty
perf_load_use_o       IS slot 0 was held for a late producer in EX
====================  ==========================================================

All four are zero in a flush cycle.

Timing
------

* DE: queue head -> RVC expansion -> decode -> IS register input mux. The JAL target adders run
  from the raw bits in parallel with the decoder.
* IS: IS register -> register-file read mux (32:1) and write-through -> ``is_o`` -> EX stage
  register. Selects and the scoreboard are compares of registered fields. The write-through adds
  the WB result path (``rf_wdata_i``) to this path.
* ``ex_ready_i`` -> the take's final selection -> ``de_take_o`` -> fetch queue pointers and
  room check is the only combinational path out of IS into another stage (``de_take_o`` due at
  83 % of the cycle in ``syn/ib_unit.sdc``, measured by ``make synth-unit IB_UNIT=ib_idu
  IB_CFG=channel``). ``de_take_o`` also depends combinationally
  on ``fe_valid_i``, the JAL bits of ``fe_instr_i`` and ``flush_i``, so ``fe_valid_i`` must not
  depend on ``de_take_o``; ``is_valid_o`` does not depend on ``ex_ready_i``.

Assertions
----------

At the end of the modules (simulation only): ``fe_valid_i``, ``de_take_o``, ``is_valid_o`` and
the IS valid bits are thermometer codes; ``de_take_o`` is a subset of ``fe_valid_i``; an issued
pair has at most one memory, one multiply/divide and one control-transfer operation and no
serializing or intra-pair-dependent slot 1; no issued operand's youngest EX producer is late;
selects never point at x0 producers; nothing is offered or taken in a flush cycle; the decode
redirect lasts one cycle; register-file writes match a valid WB destination tag; the decoder's
output has ``rd_en`` only for rd != x0 and ``fu = FU_NONE`` exactly when ``exc``. In
``ib_regfile`` (against a one-hot decode of each write port, simulation only): the array is
written exactly at the registers other than x0 that a port writes; a read of x0 returns zero; a
read of a register written in the same cycle returns the highest writing port's value; the
register holds that value in the next cycle.

Verification status
-------------------

The committed tests of this unit are the top-level tests (see :doc:`testplan`). During
development the following checks were run; they are not part of the repository:

* Verilator ``--lint-only -Wall`` and slang on ``ib_idu`` in both configurations, and a Yosys
  ``read_slang`` elaboration with the latch and ``check -assert`` tests: clean.
* Decoder against the GNU binutils disassembler (``objdump -M no-aliases,numeric`` with the
  implemented extensions in the ELF attributes) on all 49,152 compressed encodings and about
  70,000 structured random 32-bit encodings: legality and mnemonic match, and for the 17,104
  legal 32-bit words the register fields and immediates match, except the differences listed
  in this chapter (RV32 shift amounts with bit 5 set, C.ADDI16SP with a zero immediate, reserved
  fields of FENCE and FENCE.I, S-mode, hypervisor and debug-mode returns, MNRET, which that
  disassembler does not know). Every compressed encoding was also compared with the reference
  model's expander: same legality and same uop as its expansion.
* ``ib_idu`` against a cycle model of fetch, the IS register, pairing, scoreboard, forwarding and
  EX/ME/WB with random stalls, flushes, single-issue cycles, fetch errors, illegal
  instructions and direct JALs (4 seeds x 200,000 cycles): every issued uop, offer, take,
  select, operand value, decode redirect and performance event as predicted; the unit's
  assertions were on. Planted faults (forwarding priority, intra-pair RAW, write-through,
  dropped younger instruction after a JAL, redirect masking, take count) were caught.
