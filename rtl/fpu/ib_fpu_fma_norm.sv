// ib_fpu_fma_norm: stage S4 of the FMA pipe.
// Function: counts the leading zeros of the sum's window ORed with the normalization limit (so
//   the count stops at the shift that reaches exponent 1: subnormal results keep their
//   position), shifts the sum left by the count and takes the 24-bit significand, the guard
//   and round bits and the sticky bit; the result exponent is the window exponent less the
//   count.
// Handshakes: in_valid_i loads the S4 register unless kill_i kills the operation; the pipe
//   never stalls. Latency: one cycle (out_o, out_valid_o registered).
module ib_fpu_fma_norm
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
    // S3 register
    input  logic           in_valid_i,   // the previous register holds an operation
    input  ib_fpu_fma_s3_t in_i,         // the previous stage register
    // S4 register
    output logic           out_valid_o,  // this stage register holds an operation
    output ib_fpu_fma_s4_t out_o         // this stage register
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_fma_norm: the configuration has no FPU (HasFpu off)");
  end

  localparam int unsigned SumW = FmaWinW + 1;
  localparam int unsigned CntW = $clog2(FmaWinW) + 1;

  // ---------------------------------------------------------------------------------------------
  // Leading-zero count with the limit, and the normalizing shift
  // ---------------------------------------------------------------------------------------------
  logic [FmaWinW-1:0] lzc_in;
  logic [   CntW-1:0] lz;
  logic               lz_empty;
  logic [   SumW-1:0] shifted;
  logic               zero;

  assign lzc_in = in_i.sum_mag[SumW-1:1] | in_i.limit;

  ib_lzc #(
      .Width   (FmaWinW),
      .Trailing(1'b0)
  ) u_lzc (
      .in_i   (lzc_in),
      .cnt_o  (lz),
      .empty_o(lz_empty)
  );

  assign shifted = in_i.sum_mag << lz;
  assign zero    = (in_i.sum_mag == '0);

  ib_fpu_fma_s4_t s4;
  always_comb begin
    s4            = '0;
    s4.ctl        = in_i.ctl;
    s4.ctl.id.cmt = fpu_cmt_next(kill_i, in_i.ctl.id.cmt, in_i.ctl.id.seq);
    s4.sign       = in_i.sign;
    s4.zero       = zero;
    s4.sig        = shifted[SumW-1-:24];
    s4.guard      = shifted[SumW-25];
    s4.round      = shifted[SumW-26];
    s4.sticky     = |shifted[SumW-27:0];
    s4.e_res      = in_i.ctl.e_top - FmaExpW'(lz);
  end

  // ---------------------------------------------------------------------------------------------
  // S4 register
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
      out_o <= s4;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A nonzero sum is normalized (leading one at the top) or stopped at exponent 1.
  a_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !zero && !in_i.ctl.far_tiny && !in_i.ctl.spec
      |-> (shifted[SumW-1] || (s4.e_res == FmaExpW'(1))))
  else $error("ib_fpu_fma_norm: sum neither normalized nor at the subnormal position");
  a_empty_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && lz_empty |-> (in_i.sum_mag[SumW-1:1] == '0))
  else $error("ib_fpu_fma_norm: empty count with a nonzero window");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_fma_norm
