// ib_fp_cov: functional coverage of the FP instructions at the top level (the test plan's
// floating-point cover points), sampled by the scoreboard: cg_fp_op (operation), cg_fp_rm
// (operation x rounding mode), cg_fp_cls (operation x class of the first FP operand), cg_fp_flag
// (operation x each flag raised), from
// the reference model's view of every FP-unit op that retired and matched, and cg_fp_pipe
// (pairings, hazards through both register files, fflags reads behind FP ops, FS-Off traps,
// interrupts and completions around FP ops). Built only where the core has the FP unit and its
// retirement interface, so that a configuration without F has no bins to hit. Crosses are
// computed codes with explicit bins (Verilator ignores binsof).
class ib_fp_cov;

  // Operation codes of the reference model (ib_fpu_pkg::ib_fpu_op_e)
  localparam int unsigned OpFmadd = 0, OpFsqrt = 8, OpFmin = 12, OpFmax = 13, OpFeq = 14;
  localparam int unsigned OpFlt = 15, OpFle = 16, OpFmvWX = 19, OpFcvtWS = 20, OpFcvtWuS = 21;
  localparam int unsigned OpFcvtSW = 22, OpFcvtSWu = 23, OpFdiv = 7, OpFmul = 6;
  // Flag bits
  localparam int unsigned FlNx = 0, FlUf = 1, FlOf = 2, FlDz = 3, FlNv = 4;

  int op;
  int op_rm;  // rounding op index (0..12) * 5 + rm
  int op_cls;  // FP-source op index (0..20) * 6 + class of a
  int op_flag;  // op * 5 + flag bit
  int ev;

  typedef enum int {
    EV_FP_SLOT0    = 0,   // an FP-unit op retired in slot 0 of a pair
    EV_FP_SLOT1    = 1,   // ... in slot 1
    EV_FP_MEM      = 2,   // an FP-unit op paired with FLW or FSW
    EV_FP_FP       = 3,   // an FP-unit op reads an FP register an FP-unit op wrote (<= 3 back)
    EV_FP_INT      = 4,   // an instruction reads an integer result of an FP-unit op (<= 3 back)
    EV_LOAD_FP     = 5,   // an FP-unit op reads an FP register FLW wrote (<= 3 back)
    EV_FP_STORE    = 6,   // FSW stores an FP register an FP-unit op wrote (<= 3 back)
    EV_FFLAGS_RD   = 7,   // a CSR access to fflags, frm or fcsr within 3 of an FP-unit op
    EV_FS_OFF      = 8,   // an F instruction trapped as illegal (FS Off or reserved rm)
    EV_INTR_FLIGHT = 9,   // an interrupt taken with completion records still owed
    EV_DONE_SAME   = 10,  // a completion record in the cycle of its retirement record
    EV_DONE_LATE   = 11   // a completion record behind a younger retirement
  } ev_e;

  covergroup cg_fp_op;
    cp_op: coverpoint op {bins o[] = {[0 : 23]};}
  endgroup

  covergroup cg_fp_rm;
    cp_op_rm: coverpoint op_rm {bins r[] = {[0 : 64]};}
  endgroup

  covergroup cg_fp_cls;
    cp_op_cls: coverpoint op_cls {bins c[] = {[0 : 125]};}
  endgroup

  covergroup cg_fp_flag;
    cp_op_flag: coverpoint op_flag {
      // FMA-pipe ops: NV, OF, UF, NX (the four fused ops, FADD, FSUB, FMUL)
      bins fma_nv[] = {0 * 5 + 4, 1 * 5 + 4, 2 * 5 + 4, 3 * 5 + 4, 4 * 5 + 4, 5 * 5 + 4, 6 * 5 + 4};
      bins fma_of[] = {0 * 5 + 2, 1 * 5 + 2, 2 * 5 + 2, 3 * 5 + 2, 4 * 5 + 2, 5 * 5 + 2, 6 * 5 + 2};
      // FADD and FSUB never raise UF: a sum that is tiny is exact (IEEE 754-2008 7.5)
      bins fma_uf[] = {0 * 5 + 1, 1 * 5 + 1, 2 * 5 + 1, 3 * 5 + 1, 6 * 5 + 1};
      bins fma_nx[] = {0 * 5 + 0, 1 * 5 + 0, 2 * 5 + 0, 3 * 5 + 0, 4 * 5 + 0, 5 * 5 + 0, 6 * 5 + 0};
      bins div[] = {7 * 5 + 0, 7 * 5 + 1, 7 * 5 + 2, 7 * 5 + 3, 7 * 5 + 4};
      bins sqrt[] = {8 * 5 + 0, 8 * 5 + 4};
      bins minmax_nv[] = {12 * 5 + 4, 13 * 5 + 4};
      bins cmp_nv[] = {14 * 5 + 4, 15 * 5 + 4, 16 * 5 + 4};
      bins cvt_w[] = {20 * 5 + 0, 20 * 5 + 4, 21 * 5 + 0, 21 * 5 + 4};
      bins cvt_s[] = {22 * 5 + 0, 23 * 5 + 0};
    }
  endgroup

  covergroup cg_fp_pipe;
    cp_ev: coverpoint ev {
      bins e[] = {[0 : 9], 11};
      // The interface allows a completion record in its op's retirement cycle; the core reports
      // each one a cycle after the unit's response at the earliest, which follows the
      // registered commit (floating-point chapter, retirement port): never in that cycle.
      ignore_bins done_same = {10};
    }
  endgroup

  // Producers: retirement index of the last write of each FP register (by an FP-unit op or FLW)
  // and of each integer register by an FP-unit op; index of the last FP-unit op.
  local longint unsigned idx;
  local longint unsigned fw_idx        [32];
  local bit              fw_valid      [32];
  local bit              fw_by_load    [32];
  local longint unsigned xw_idx        [32];
  local bit              xw_valid      [32];
  local longint unsigned last_fp_idx;
  local bit              last_fp_valid;

  function new();
    cg_fp_op   = new();
    cg_fp_rm   = new();
    cg_fp_cls  = new();
    cg_fp_flag = new();
    cg_fp_pipe = new();
  endfunction

  static function int fp_class(bit [31:0] x);
    if (x[30:23] == 8'hff) return (x[22:0] == 0) ? 3 : (x[22] ? 4 : 5);
    if (x[30:23] == 8'h00) return (x[22:0] == 0) ? 0 : 1;
    return 2;
  endfunction

  function void reset();
    last_fp_valid = 1'b0;
    for (int r = 0; r < 32; r++) begin
      fw_valid[r] = 1'b0;
      xw_valid[r] = 1'b0;
    end
  endfunction

  local function void event_hit(ev_e e);
    ev = int'(e);
    cg_fp_pipe.sample();
  endfunction

  // An FP-unit op matched by the model: operation, resolved rounding mode, first operand.
  function void sample_op(int unsigned o, int unsigned rm, bit [31:0] a);
    int j = -1;
    op = int'(o);
    cg_fp_op.sample();
    if (o <= OpFsqrt) j = int'(o);
    else if (o >= OpFcvtWS) j = 9 + int'(o - OpFcvtWS);
    if (j >= 0) begin
      op_rm = j * 5 + int'(rm);
      cg_fp_rm.sample();
    end
    // Ops with an FP first operand: 0..18, FCVT.W.S and FCVT.WU.S
    j = -1;
    if (o <= 18) j = int'(o);
    else if (o == OpFcvtWS || o == OpFcvtWuS) j = 19 + int'(o - OpFcvtWS);
    if (j >= 0) begin
      op_cls = j * 6 + fp_class(a);
      cg_fp_cls.sample();
    end
  endfunction

  function void sample_flags(int unsigned o, bit [4:0] flags);
    for (int b = 0; b < 5; b++) begin
      if (flags[b]) begin
        op_flag = int'(o) * 5 + b;
        cg_fp_flag.sample();
      end
    end
  endfunction

  // One retired record of slot s (RET_INSN or RET_EXC or an interrupt), in program order;
  // owed: completion records still owed before this record; pair: the other slot's decode when
  // both retired an instruction this cycle (null otherwise).
  function void sample_retire(int s, ib_pkg::ib_retire_t r, int unsigned owed, ib_insn_info pair);
    ib_insn_info d;
    if (r.kind == ib_pkg::RET_INTR) begin
      if (owed != 0) event_hit(EV_INTR_FLIGHT);
      return;
    end
    d = ib_insn_info::decode(r.insn);
    if (r.kind == ib_pkg::RET_EXC) begin
      if (r.cause == 32'd2 && (d.cls == ib_insn_info::CL_FP || d.frd_used || d.frs2_used))
        event_hit(EV_FS_OFF);
      return;
    end
    if (r.kind != ib_pkg::RET_INSN) return;
    idx++;
    if (d.cls == ib_insn_info::CL_FP) begin
      if (pair != null) begin
        event_hit(s == 0 ? EV_FP_SLOT0 : EV_FP_SLOT1);
        if (pair.cls inside {ib_insn_info::CL_LOAD, ib_insn_info::CL_STORE} &&
            (pair.frd_used || pair.frs2_used))
          event_hit(EV_FP_MEM);
      end
      for (int k = 0; k < 3; k++) begin
        bit [4:0] fr = (k == 0) ? d.frs1 : (k == 1) ? d.frs2 : d.frs3;
        bit       u = (k == 0) ? d.frs1_used : (k == 1) ? d.frs2_used : d.frs3_used;
        if (u && fw_valid[fr] && idx - fw_idx[fr] <= 3)
          event_hit(fw_by_load[fr] ? EV_LOAD_FP : EV_FP_FP);
      end
    end
    if (d.cls == ib_insn_info::CL_STORE && d.frs2_used && fw_valid[d.frs2] && !fw_by_load[d.frs2]
        && idx - fw_idx[d.frs2] <= 3)
      event_hit(EV_FP_STORE);
    if ((d.rs1_used && xw_valid[d.rs1] && idx - xw_idx[d.rs1] <= 3) ||
        (d.rs2_used && xw_valid[d.rs2] && idx - xw_idx[d.rs2] <= 3))
      event_hit(EV_FP_INT);
    if (d.cls == ib_insn_info::CL_CSR && r.insn[31:20] inside {12'h001, 12'h002, 12'h003} &&
        last_fp_valid && idx - last_fp_idx <= 3)
      event_hit(EV_FFLAGS_RD);
    // Producers
    if (r.rd_we && r.rd != 0) xw_valid[r.rd] = (d.cls == ib_insn_info::CL_FP);
    if (r.rd_we && r.rd != 0) xw_idx[r.rd] = idx;
    if (d.frd_used) begin
      fw_valid[d.frd]   = 1'b1;
      fw_idx[d.frd]     = idx;
      fw_by_load[d.frd] = (d.cls == ib_insn_info::CL_LOAD);
    end
    if (d.cls == ib_insn_info::CL_FP) begin
      last_fp_valid = 1'b1;
      last_fp_idx   = idx;
    end
  endfunction

  // A completion record matched its owner: in the owner's retirement cycle or later, and
  // whether younger instructions retired before it.
  function void sample_done(bit same_cycle, bit behind_younger);
    if (same_cycle) event_hit(EV_DONE_SAME);
    if (behind_younger) event_hit(EV_DONE_LATE);
  endfunction

endclass : ib_fp_cov
