// ib_fpu_fma_add: stage S3 of the FMA pipe.
// Function: adds or subtracts the product and the aligned addend in 79 bits (the 78-bit window
//   and the addend's sticky bit below it). For an effective subtraction both differences are
//   formed in parallel and the non-negative one is taken, which gives the magnitude and the
//   sign without a negation. In parallel the exponent path decodes the normalization limit: the
//   one-hot mask at the window bit that a left shift brings to exponent 1.
// Handshakes: in_valid_i loads the S3 register unless kill_i kills the operation; the pipe
//   never stalls. Latency: one cycle (out_o, out_valid_o registered).
module ib_fpu_fma_add
  import ib_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic           clk_i,
    input  logic           rst_ni,
    // Commit and flush
    input  ib_fpu_kill_t   kill_i,       // commit and flush of this cycle
    // S2 register
    input  logic           in_valid_i,   // the previous register holds an operation
    input  ib_fpu_fma_s2_t in_i,         // the previous stage register
    // S3 register
    output logic           out_valid_o,  // this stage register holds an operation
    output ib_fpu_fma_s3_t out_o         // this stage register
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_fma_add: the configuration has no FPU (HasFpu off)");
  end

  localparam int unsigned SumW = FmaWinW + 1;

  // ---------------------------------------------------------------------------------------------
  // Magnitude and sign of product +/- addend
  // ---------------------------------------------------------------------------------------------
  logic            eff_sub;
  logic [SumW-1:0] op_p;  // product in the window, sticky position zero
  logic [SumW-1:0] op_c;  // aligned addend and its sticky bit
  logic [  SumW:0] add_pc;  // product + addend (the top bit stays zero)
  logic [  SumW:0] sub_pc;  // product - addend; bit SumW set when negative
  logic [SumW-1:0] sub_cp;  // addend - product (used when positive)
  logic            p_less;
  logic [SumW-1:0] sum_v;
  logic            sign;

  assign eff_sub = in_i.ctl.sign_p ^ in_i.ctl.sign_c;
  assign op_p    = {{(SumW - 49 - FmaLowW) {1'b0}}, in_i.prod, {FmaLowW{1'b0}}, 1'b0};
  assign op_c    = {in_i.add_w, in_i.add_st};
  assign add_pc  = {1'b0, op_p} + {1'b0, op_c};
  assign sub_pc  = {1'b0, op_p} - {1'b0, op_c};
  assign sub_cp  = op_c - op_p;
  assign p_less  = sub_pc[SumW];

  always_comb begin
    if (!eff_sub) begin
      sum_v = add_pc[SumW-1:0];
      sign  = in_i.ctl.sign_p;
    end else if (p_less) begin
      sum_v = sub_cp[SumW-1:0];
      sign  = in_i.ctl.sign_c;
    end else begin
      sum_v = sub_pc[SumW-1:0];
      sign  = in_i.ctl.sign_p;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Normalization limit: a left shift by e_top - 1 brings the window top to exponent 1, so the
  // leading-zero count must stop e_top - 1 bits below the top. e_top >= 1 whenever the sum
  // is not far below the subnormal range (S5 handles that case from its flag).
  // ---------------------------------------------------------------------------------------------
  logic signed [FmaExpW-1:0] max_shift;
  logic        [FmaWinW-1:0] limit;
  always_comb begin
    max_shift = in_i.ctl.e_top - FmaExpW'(1);
    limit     = '0;
    if (!max_shift[FmaExpW-1] && (max_shift < FmaExpW'(FmaWinW))) begin
      limit = FmaWinW'(1) << (FmaShiftW'(FmaWinW - 1) - max_shift[FmaShiftW-1:0]);
    end
  end

  ib_fpu_fma_s3_t s3;
  always_comb begin
    s3            = '0;
    s3.ctl        = in_i.ctl;
    s3.ctl.id.cmt = fpu_cmt_next(kill_i, in_i.ctl.id.cmt, in_i.ctl.id.seq);
    s3.sign       = sign;
    s3.sum_mag    = sum_v;
    s3.limit      = limit;
  end

  // ---------------------------------------------------------------------------------------------
  // S3 register
  // ---------------------------------------------------------------------------------------------
  logic load;
  assign load = in_valid_i && !fpu_killed(kill_i, in_i.ctl.id.cmt, in_i.ctl.id.seq);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_o <= s3;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_no_carry_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !eff_sub |-> !add_pc[SumW])
  else $error("ib_fpu_fma_add: sum beyond the window");
  a_limit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> $onehot0(limit))
  else $error("ib_fpu_fma_add: normalization limit not one-hot");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_fma_add
