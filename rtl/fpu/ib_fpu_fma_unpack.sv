// ib_fpu_fma_unpack: stage S1 of the FMA pipe (request cycle).
// Function: maps the operation onto a * b + c (FADD/FSUB: a * 1.0 + b, FMUL: no addend) with
//   the operation's negations, classifies the operands, forms the special result (NaN,
//   infinity, invalid) and its flags, the sign of an exact zero, the product exponent and the
//   addend's alignment distance into the 78-bit window, and the four sub-products of the
//   24 x 24 significand product (16 x 16, 16 x 8, 8 x 16, 8 x 8).
// Handshakes: in_valid_i (request taken, not discarded) loads the S1 register; the pipe never
//   stalls. Latency: one cycle to the S1 register (out_o, out_valid_o registered).
module ib_fpu_fma_unpack
  import ib_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Request
    input  logic                  in_valid_i,   // an FMA-group request is taken
    input  ib_fpu_op_e            op_i,         // operation
    input  ib_fpu_rm_e            rm_i,         // resolved rounding mode
    input  logic           [31:0] a_i,          // operand 1 (rs1)
    input  logic           [31:0] b_i,          // operand 2 (rs2)
    input  logic           [31:0] c_i,          // operand 3 (rs3)
    input  ib_fpu_id_t            id_i,         // sequence number (uncommitted), rd and tag
    // S1 register
    output logic                  out_valid_o,  // this stage register holds an operation
    output ib_fpu_fma_s1_t        out_o         // this stage register
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_fma_unpack: the configuration has no FPU (HasFpu off)");
  end

  localparam logic [31:0] One = 32'h3f80_0000;  // 1.0, multiplicand of FADD and FSUB

  // ---------------------------------------------------------------------------------------------
  // Operand mapping onto a * b + c
  // ---------------------------------------------------------------------------------------------
  logic        is_add;  // FADD, FSUB
  logic        is_mul;  // FMUL: no addend
  logic        neg_p;  // negate the product
  logic        neg_c;  // negate the addend
  logic [31:0] opa;
  logic [31:0] opb;
  logic [31:0] opc;

  assign is_add = (op_i == FPU_FADD) || (op_i == FPU_FSUB);
  assign is_mul = (op_i == FPU_FMUL);
  assign neg_p  = (op_i == FPU_FNMSUB) || (op_i == FPU_FNMADD);
  assign neg_c  = (op_i == FPU_FMSUB) || (op_i == FPU_FNMADD) || (op_i == FPU_FSUB);
  assign opa    = a_i;
  assign opb    = is_add ? One : b_i;
  assign opc    = is_add ? b_i : (is_mul ? 32'd0 : c_i);

  // The classification is one struct per operand; this stage reads some of its fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_fpu_class_t cl_a;
  ib_fpu_class_t cl_b;
  ib_fpu_class_t cl_c;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cl_a = fpu_classify(opa);
  assign cl_b = fpu_classify(opb);
  assign cl_c = fpu_classify(opc);

  logic sign_p;
  logic sign_c;
  assign sign_p = opa[31] ^ opb[31] ^ neg_p;
  assign sign_c = opc[31] ^ neg_c;

  // ---------------------------------------------------------------------------------------------
  // Special results: NaN, invalid, infinity
  // ---------------------------------------------------------------------------------------------
  logic                 any_nan;
  logic                 any_snan;
  logic                 inv_mul;  // 0 * infinity (raised even when the addend is a quiet NaN)
  logic                 prod_inf;
  logic                 inv_add;  // infinite product minus infinite addend
  logic                 spec;
  logic          [31:0] spec_res;
  ib_fpu_flags_t        spec_flags;

  assign any_nan  = cl_a.nan || cl_b.nan || cl_c.nan;
  assign any_snan = cl_a.snan || cl_b.snan || cl_c.snan;
  assign inv_mul  = (cl_a.infinite && cl_b.zero) || (cl_a.zero && cl_b.infinite);
  assign prod_inf = cl_a.infinite || cl_b.infinite;
  assign inv_add  = prod_inf && cl_c.infinite && (sign_p != sign_c) && !any_nan;

  always_comb begin
    spec       = 1'b1;
    spec_res   = FpuCanonNan;
    spec_flags = '0;
    if (any_nan || inv_mul || inv_add) begin
      spec_flags.nv = any_snan || inv_mul || inv_add;
    end else if (prod_inf) begin
      spec_res = {sign_p, FpuInf[30:0]};
    end else if (cl_c.infinite) begin
      spec_res = {sign_c, FpuInf[30:0]};
    end else begin
      spec = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Exponents and alignment
  // ---------------------------------------------------------------------------------------------
  // Biased exponents with the subnormal exponent 1.
  logic signed [  FmaExpW-1:0] ea;
  logic signed [  FmaExpW-1:0] eb;
  logic signed [  FmaExpW-1:0] ec;
  logic signed [  FmaExpW-1:0] e_prod_top;  // exponent of the window top for the product: ep + 27
  logic signed [  FmaExpW-1:0] dist_c;  // addend right shift: e_prod_top - ec
  logic                        prod_zero;
  logic                        clamp;  // addend exponent beyond the window top, or zero product
  logic signed [  FmaExpW-1:0] e_top;
  logic        [FmaShiftW-1:0] shift;

  assign ea         = FmaExpW'({2'b0, opa[30:23]}) | FmaExpW'(cl_a.zero || cl_a.subnormal);
  assign eb         = FmaExpW'({2'b0, opb[30:23]}) | FmaExpW'(cl_b.zero || cl_b.subnormal);
  assign ec         = FmaExpW'({2'b0, opc[30:23]}) | FmaExpW'(cl_c.zero || cl_c.subnormal);
  assign e_prod_top = ea + eb - FmaExpW'(127 - 27);
  assign dist_c     = e_prod_top - ec;
  assign prod_zero  = cl_a.zero || cl_b.zero;
  // A zero addend takes the product's window (shift irrelevant: the addend is zero).
  assign clamp      = !cl_c.zero && (prod_zero || dist_c[FmaExpW-1]);
  assign e_top      = clamp ? ec : e_prod_top;

  always_comb begin
    if (clamp || cl_c.zero) begin
      shift = '0;
    end else if (dist_c > FmaExpW'(FmaWinW)) begin
      shift = FmaShiftW'(FmaWinW);
    end else begin
      shift = dist_c[FmaShiftW-1:0];
    end
  end

  // Exact zero: same signs keep the sign, opposite signs give -0 in RDN only, FMUL the product's.
  logic zero_sign;
  assign zero_sign = (is_mul || (sign_p == sign_c)) ? sign_p : (rm_i == FPU_RDN);

  // ---------------------------------------------------------------------------------------------
  // Sub-products of the significands
  // ---------------------------------------------------------------------------------------------
  logic [23:0] sig_a;
  logic [23:0] sig_b;
  logic [23:0] sig_c;
  assign sig_a = {cl_a.normal, opa[22:0]};
  assign sig_b = {cl_b.normal, opb[22:0]};
  assign sig_c = {cl_c.normal, opc[22:0]};

  ib_fpu_fma_s1_t s1;
  always_comb begin
    s1                = '0;
    s1.ctl.id         = id_i;
    s1.ctl.rm         = rm_i;
    s1.ctl.spec       = spec;
    s1.ctl.spec_res   = spec_res;
    s1.ctl.spec_flags = spec_flags;
    s1.ctl.sign_p     = sign_p;
    s1.ctl.sign_c     = sign_c;
    s1.ctl.zero_sign  = zero_sign;
    s1.ctl.far_tiny   = cl_c.zero && !prod_zero && (e_prod_top < FmaExpW'(1));
    s1.ctl.e_top      = e_top;
    s1.pp_ll          = sig_a[15:0] * sig_b[15:0];
    s1.pp_lh          = sig_a[15:0] * sig_b[23:16];
    s1.pp_hl          = sig_a[23:16] * sig_b[15:0];
    s1.pp_hh          = sig_a[23:16] * sig_b[23:16];
    s1.sig_c          = sig_c;
    s1.shift          = shift;
  end

  // ---------------------------------------------------------------------------------------------
  // S1 register
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      out_o <= s1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_op_fma :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> (fpu_datapath(
      op_i
  ) == FPU_DP_FMA))
  else $error("ib_fpu_fma_unpack: operation %0d is not of the FMA group", op_i);
  a_rm_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> (rm_i <= FPU_RMM))
  else $error("ib_fpu_fma_unpack: reserved rounding mode %0d", rm_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_o))
  else $error("ib_fpu_fma_unpack: unknown S1 register");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_fma_unpack
