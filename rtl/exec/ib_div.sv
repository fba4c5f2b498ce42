// ib_div: early-out iterative divider (DIV, DIVU, REM, REMU) in the EX stage.
// Function: radix-2 restoring division of the operand magnitudes. The divisor is normalized
//   (shifted left until its leading one lines up with the dividend's), so only as many quotient
//   bits are iterated as the operands need. Division by zero (quotient all ones, remainder the
//   dividend) and signed overflow (-2^31 / -1: quotient -2^31, remainder 0) finish without
//   iterating. States: IDLE -> NORM -> ITER x (d + 1) -> DONE, or IDLE -> DONE for the special
//   cases, or IDLE -> NORM -> DONE when the divisor is larger than the dividend.
// Handshakes: start_i (one cycle, first EX cycle of the divide) samples op_i, a_i, b_i; busy_o is
//   high from start_i until the cycle before done_o; done_o is high for one cycle and result_o
//   holds from then until the next start_i. kill_i abandons the division in any state.
// Latency: start_i to done_o inclusive 2 cycles (zero divisor, overflow), 3 (|b| > |a|), else
//   d + 4 with d = lz(|b|) - lz(|a|), at most 35.
module ib_div
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Request (EX)
    input  logic             start_i,  // start a division (first EX cycle)
    input  ib_md_op_e        op_i,     // MD_DIV .. MD_REMU
    input  logic      [31:0] a_i,      // dividend (rs1, forwarded)
    input  logic      [31:0] b_i,      // divisor (rs2, forwarded)
    input  logic             kill_i,   // abandon (trap, interrupt, flush)
    // Status and result
    output logic             busy_o,   // division started or iterating: EX holds
    output logic             done_o,   // one cycle: result_o valid
    output logic      [31:0] result_o  // quotient or remainder
);

  // The divider has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned MaxCycles = 35;  // start_i to done_o inclusive

  typedef enum logic [1:0] {
    DIV_IDLE = 2'd0,
    DIV_NORM = 2'd1,
    DIV_ITER = 2'd2,
    DIV_DONE = 2'd3
  } div_state_e;

  div_state_e        state_q;
  div_state_e        state_d;

  // Datapath registers (no reset)
  logic       [31:0] rem_q;  // partial remainder (magnitude)
  logic       [31:0] dvs_q;  // divisor magnitude, then the aligned divisor
  logic       [31:0] quo_q;  // quotient bits (magnitude)
  logic       [ 4:0] cnt_q;  // quotient bits still to produce, minus one
  logic              neg_quo_q;  // negate the quotient
  logic              neg_rem_q;  // negate the remainder
  logic              is_rem_q;  // REM, REMU
  logic       [31:0] rem_d;
  logic       [31:0] dvs_d;
  logic       [31:0] quo_d;
  logic       [ 4:0] cnt_d;
  logic              neg_quo_d;
  logic              neg_rem_d;
  logic              is_rem_d;
  logic              dp_en;

  // ---------------------------------------------------------------------------------------------
  // Start: magnitudes, result signs and the cases that need no iteration
  // ---------------------------------------------------------------------------------------------
  logic              op_signed;
  logic              a_neg;
  logic              b_neg;
  logic       [31:0] a_abs;
  logic       [31:0] b_abs;
  logic              b_zero;
  logic              overflow;
  logic              start;

  assign start     = start_i && !kill_i;
  assign op_signed = (op_i == MD_DIV) || (op_i == MD_REM);
  assign a_neg     = op_signed && a_i[31];
  assign b_neg     = op_signed && b_i[31];
  assign a_abs     = a_neg ? (32'd0 - a_i) : a_i;
  assign b_abs     = b_neg ? (32'd0 - b_i) : b_i;
  assign b_zero    = (b_i == 32'd0);
  assign overflow  = op_signed && (a_i == 32'h8000_0000) && (b_i == 32'hFFFF_FFFF);

  // ---------------------------------------------------------------------------------------------
  // Normalization: leading zeros of both magnitudes
  // ---------------------------------------------------------------------------------------------
  logic [5:0] lz_rem;  // 32 when the dividend is zero
  logic [5:0] lz_dvs;  // the divisor is not zero in NORM
  logic       lz_dvs_empty;
  logic [4:0] lz_diff;  // used only when the divisor is not larger: both counts below 32
  logic       dvs_larger;

  ib_lzc #(
      .Width   (32),
      .Trailing(1'b0)
  ) u_lzc_rem (
      .in_i   (rem_q),
      .cnt_o  (lz_rem),
      // A zero dividend counts 32 leading zeros, so the divisor is larger: no flag needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ib_lzc #(
      .Width   (32),
      .Trailing(1'b0)
  ) u_lzc_dvs (
      .in_i   (dvs_q),
      .cnt_o  (lz_dvs),
      .empty_o(lz_dvs_empty)
  );

  assign dvs_larger = (lz_dvs < lz_rem);
  assign lz_diff    = lz_dvs[4:0] - lz_rem[4:0];

  // ---------------------------------------------------------------------------------------------
  // Iteration: one quotient bit per cycle
  // ---------------------------------------------------------------------------------------------
  logic [32:0] trial;  // remainder - aligned divisor
  logic        fits;
  assign trial = {1'b0, rem_q} - {1'b0, dvs_q};
  assign fits  = !trial[32];

  // ---------------------------------------------------------------------------------------------
  // Next state and datapath
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d   = state_q;
    rem_d     = rem_q;
    dvs_d     = dvs_q;
    quo_d     = quo_q;
    cnt_d     = cnt_q;
    neg_quo_d = neg_quo_q;
    neg_rem_d = neg_rem_q;
    is_rem_d  = is_rem_q;
    dp_en     = 1'b0;
    if (kill_i) begin
      state_d = DIV_IDLE;
    end else if (start) begin
      dp_en     = 1'b1;
      is_rem_d  = (op_i == MD_REM) || (op_i == MD_REMU);
      neg_rem_d = a_neg;
      neg_quo_d = a_neg ^ b_neg;
      rem_d     = a_abs;
      dvs_d     = b_abs;
      quo_d     = '0;
      cnt_d     = '0;
      state_d   = DIV_NORM;
      if (b_zero) begin
        quo_d     = 32'hFFFF_FFFF;
        neg_quo_d = 1'b0;
        state_d   = DIV_DONE;
      end else if (overflow) begin
        quo_d     = 32'h8000_0000;
        rem_d     = '0;
        neg_quo_d = 1'b0;
        neg_rem_d = 1'b0;
        state_d   = DIV_DONE;
      end
    end else begin
      unique case (state_q)
        DIV_NORM: begin
          dp_en = 1'b1;
          if (dvs_larger) begin
            state_d = DIV_DONE;  // quotient 0, remainder = dividend
          end else begin
            dvs_d   = dvs_q << lz_diff;
            cnt_d   = lz_diff;
            state_d = DIV_ITER;
          end
        end
        DIV_ITER: begin
          dp_en = 1'b1;
          rem_d = fits ? trial[31:0] : rem_q;
          quo_d = {quo_q[30:0], fits};
          dvs_d = {1'b0, dvs_q[31:1]};
          cnt_d = cnt_q - 5'd1;
          if (cnt_q == 5'd0) begin
            state_d = DIV_DONE;
          end
        end
        DIV_DONE: state_d = DIV_IDLE;
        default:  state_d = DIV_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dp_en) begin
      rem_q     <= rem_d;
      dvs_q     <= dvs_d;
      quo_q     <= quo_d;
      cnt_q     <= cnt_d;
      neg_quo_q <= neg_quo_d;
      neg_rem_q <= neg_rem_d;
      is_rem_q  <= is_rem_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs: sign correction of the selected magnitude
  // ---------------------------------------------------------------------------------------------
  logic [31:0] res_mag;
  logic        res_neg;
  assign res_mag  = is_rem_q ? rem_q : quo_q;
  assign res_neg  = is_rem_q ? neg_rem_q : neg_quo_q;
  assign result_o = (res_mag ^ {32{res_neg}}) + {31'd0, res_neg};

  assign busy_o   = start_i || (state_q == DIV_NORM) || (state_q == DIV_ITER);
  assign done_o   = (state_q == DIV_DONE);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Cycles since the last accepted start, for the latency bound.
  int unsigned run_cycles;
  logic        running;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running    <= 1'b0;
      run_cycles <= 0;
    end else if (kill_i || done_o) begin
      running    <= start;
      run_cycles <= start ? 1 : 0;
    end else if (start) begin
      running    <= 1'b1;
      run_cycles <= 1;
    end else if (running) begin
      run_cycles <= run_cycles + 1;
    end
  end

  a_start_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && !kill_i |-> (state_q == DIV_IDLE))
  else $error("ib_div: start_i while a division is in progress");
  a_op_is_div :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (op_i inside {MD_DIV, MD_DIVU, MD_REM, MD_REMU}))
  else $error("ib_div: multiply operation given to the divider");
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("ib_div: done_o longer than one cycle");
  a_done_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !busy_o)
  else $error("ib_div: done_o and busy_o together");
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running |-> (run_cycles < MaxCycles))
  else $error("ib_div: division not finished within %0d cycles", MaxCycles);
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !$isunknown(result_o))
  else $error("ib_div: unknown result");
  a_dvs_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == DIV_NORM) |-> !lz_dvs_empty)
  else $error("ib_div: zero divisor reached normalization");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_div
