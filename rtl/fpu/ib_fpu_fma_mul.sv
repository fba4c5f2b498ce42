// ib_fpu_fma_mul: stage S2 of the FMA pipe.
// Function: reduces the four weighted sub-products of S1 (two carry-save levels, one 48-bit
//   carry-propagate adder) to the 48-bit significand product, and in parallel shifts the
//   addend significand right by the alignment distance into the 78-bit window; the bits shifted
//   out of the window form the addend's sticky bit.
// Handshakes: in_valid_i loads the S2 register unless kill_i kills the operation; the pipe
//   never stalls. Latency: one cycle (out_o, out_valid_o registered).
module ib_fpu_fma_mul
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
    // S1 register
    input  logic           in_valid_i,   // the previous register holds an operation
    input  ib_fpu_fma_s1_t in_i,         // the previous stage register
    // S2 register
    output logic           out_valid_o,  // this stage register holds an operation
    output ib_fpu_fma_s2_t out_o         // this stage register
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_fma_mul: the configuration has no FPU (HasFpu off)");
  end

  // ---------------------------------------------------------------------------------------------
  // Product: sum of the weighted sub-products (the product is below 2^48)
  // ---------------------------------------------------------------------------------------------
  logic [47:0] term_ll;
  logic [47:0] term_lh;
  logic [47:0] term_hl;
  logic [47:0] term_hh;
  logic [47:0] csa1_sum;
  logic [47:0] csa1_carry;
  logic [47:0] csa2_sum;
  logic [47:0] csa2_carry;
  logic [47:0] prod;

  assign term_ll = {16'd0, in_i.pp_ll};
  assign term_lh = {8'd0, in_i.pp_lh, 16'd0};
  assign term_hl = {8'd0, in_i.pp_hl, 16'd0};
  assign term_hh = {in_i.pp_hh, 32'd0};

  // Two 3:2 levels; the carries out of bit 47 are zero because the sum is below 2^48.
  assign csa1_sum = term_ll ^ term_lh ^ term_hl;
  assign csa1_carry = {
    (term_ll[46:0] & term_lh[46:0]) | (term_ll[46:0] & term_hl[46:0])
        | (term_lh[46:0] & term_hl[46:0]),
    1'b0
  };
  assign csa2_sum = csa1_sum ^ csa1_carry ^ term_hh;
  assign csa2_carry = {
    (csa1_sum[46:0] & csa1_carry[46:0]) | (csa1_sum[46:0] & term_hh[46:0])
        | (csa1_carry[46:0] & term_hh[46:0]),
    1'b0
  };
  assign prod = csa2_sum + csa2_carry;

  // ---------------------------------------------------------------------------------------------
  // Addend alignment: {sig_c, 54 zeros} shifted right by 0..78; 24 extra bits catch the bits
  // shifted out of the window (at a shift of 78 the whole addend lies in them).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned AlignW = FmaWinW + 24;
  logic [AlignW-1:0] align_in;
  logic [AlignW-1:0] align_out;
  assign align_in  = {in_i.sig_c, {(AlignW - 24) {1'b0}}};
  assign align_out = align_in >> in_i.shift;

  ib_fpu_fma_s2_t s2;
  always_comb begin
    s2            = '0;
    s2.ctl        = in_i.ctl;
    s2.ctl.id.cmt = fpu_cmt_next(kill_i, in_i.ctl.id.cmt, in_i.ctl.id.seq);
    s2.prod       = prod;
    s2.add_w      = align_out[AlignW-1-:FmaWinW];
    s2.add_st     = |align_out[23:0];
  end

  // ---------------------------------------------------------------------------------------------
  // S2 register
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
      out_o <= s2;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> (in_i.shift <= FmaShiftW'(FmaWinW)))
  else $error("ib_fpu_fma_mul: alignment shift %0d beyond the window", in_i.shift);
  a_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> (prod == (48'(in_i.pp_ll) + (48'(in_i.pp_lh) << 16) + (48'(in_i.pp_hl) << 16)
          + (48'(in_i.pp_hh) << 32))))
  else $error("ib_fpu_fma_mul: product reduction wrong");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_fma_mul
