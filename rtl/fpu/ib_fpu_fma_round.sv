// ib_fpu_fma_round: stage S5 of the FMA pipe, rounding and the completion register.
// Function: rounds the normalized significand by the rounding mode (one 31-bit increment of
//   {exponent, fraction}: a carry out of the fraction renormalizes, also from the largest
//   subnormal to 2^-126), detects overflow (result infinity or the largest finite number by
//   mode), tininess after rounding (from the 24-bit rounding of the unbounded-exponent result)
//   and inexactness, and selects the special or exact-zero result.
// Handshakes: in_valid_i loads the completion register unless kill_i kills the operation; the
//   pipe never stalls. Latency: one cycle (out_o, out_valid_o registered).
module ib_fpu_fma_round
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
    // S4 register
    input  logic           in_valid_i,   // the previous register holds an operation
    input  ib_fpu_fma_s4_t in_i,         // the previous stage register
    // Completion register
    output logic           out_valid_o,  // this stage register holds an operation
    output ib_fpu_done_t   out_o         // this stage register
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_fma_round: the configuration has no FPU (HasFpu off)");
  end

  // ---------------------------------------------------------------------------------------------
  // Significand, guard and sticky (far below the subnormal range: only the sticky bit)
  // ---------------------------------------------------------------------------------------------
  logic       [23:0] sig;
  logic              guard;
  logic              round;
  logic              sticky;
  logic              sign;
  ib_fpu_rm_e        rm;

  assign rm     = in_i.ctl.rm;
  assign sign   = in_i.sign;
  assign sig    = in_i.ctl.far_tiny ? 24'd0 : in_i.sig;
  assign guard  = in_i.ctl.far_tiny ? 1'b0 : in_i.guard;
  assign round  = in_i.ctl.far_tiny ? 1'b0 : in_i.round;
  assign sticky = in_i.ctl.far_tiny ? 1'b1 : in_i.sticky;

  // ---------------------------------------------------------------------------------------------
  // Rounding at the result's position
  // ---------------------------------------------------------------------------------------------
  logic        inc;
  logic        inexact;
  logic        big_exp;  // exponent of a normalized result beyond the range
  logic [ 7:0] exp_field;
  logic [30:0] rounded;
  logic        overflow;

  assign inc       = fpu_round_up(rm, sign, sig[0], guard, round || sticky);
  assign inexact   = guard || round || sticky;
  assign big_exp   = sig[23] && (in_i.e_res > FmaExpW'(254));
  assign exp_field = sig[23] ? in_i.e_res[7:0] : 8'd0;
  assign rounded   = {exp_field, sig[22:0]} + 31'(inc);
  assign overflow  = big_exp || (rounded[30:23] == 8'hff);

  // Tininess after rounding: a result below 2^-126 whose 24-bit rounding (bits 22..0 and the
  // guard bit kept, the round bit as guard) does not carry up to 2^-126.
  logic to_normal_24;
  logic tiny;
  assign to_normal_24 = (sig[22:0] == '1) && guard && fpu_round_up(rm, sign, guard, round, sticky);
  assign tiny         = !sig[23] && !to_normal_24;

  // ---------------------------------------------------------------------------------------------
  // Result and flags
  // ---------------------------------------------------------------------------------------------
  logic          [31:0] result;
  ib_fpu_flags_t        flags;
  always_comb begin
    flags = '0;
    if (in_i.ctl.spec) begin
      result = in_i.ctl.spec_res;
      flags  = in_i.ctl.spec_flags;
    end else if (in_i.zero) begin
      result = {in_i.ctl.zero_sign, 31'd0};
    end else if (overflow) begin
      result   = fpu_overflow_result(rm, sign);
      flags.of = 1'b1;
      flags.nx = 1'b1;
    end else begin
      result   = {sign, rounded};
      flags.nx = inexact;
      flags.uf = inexact && tiny;
    end
  end

  ib_fpu_done_t done;
  always_comb begin
    done             = '0;
    done.cmt         = fpu_cmt_next(kill_i, in_i.ctl.id.cmt, in_i.ctl.id.seq);
    done.seq         = in_i.ctl.id.seq;
    done.rsp.result  = result;
    done.rsp.fflags  = flags;
    done.rsp.dst_int = 1'b0;
    done.rsp.rd      = in_i.ctl.id.rd;
    done.rsp.tag     = in_i.ctl.id.tag;
  end

  // ---------------------------------------------------------------------------------------------
  // Completion register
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
      out_o <= done;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_subnormal_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_i.ctl.spec && !in_i.zero && !in_i.ctl.far_tiny && !in_i.sig[23]
      |-> (in_i.e_res == FmaExpW'(1)))
  else $error("ib_fpu_fma_round: subnormal significand with exponent %0d", in_i.e_res);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(out_o))
  else $error("ib_fpu_fma_round: unknown result");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_fma_round
