// ib_fpu_fma: the fused multiply-add pipe (FMADD, FMSUB, FNMSUB, FNMADD, FADD, FSUB, FMUL).
// Function: five stages, S1 unpack and sub-products (request cycle), S2 product and addend
//   alignment, S3 add, S4 normalize, S5 round into the completion register; each a module of
//   its own. One operation per cycle; the pipe never stalls. A flush removes the uncommitted
//   operations as they pass from one stage register to the next.
// Handshakes: in_valid_i (a taken, not discarded FMA-group request) enters S1; done_valid_o is
//   high for one cycle when the operation is in the completion register.
// Latency: 5 cycles from the request cycle to done_valid_o (registered outputs).
module ib_fpu_fma
  import ib_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Commit and flush
    input  ib_fpu_kill_t        kill_i,        // commit and flush of this cycle
    // Request
    input  logic                in_valid_i,    // an FMA-group request is taken
    input  ib_fpu_op_e          op_i,          // operation
    input  ib_fpu_rm_e          rm_i,          // resolved rounding mode
    input  logic         [31:0] a_i,           // operand 1 (rs1)
    input  logic         [31:0] b_i,           // operand 2 (rs2)
    input  logic         [31:0] c_i,           // operand 3 (rs3)
    input  ib_fpu_id_t          id_i,          // sequence number (uncommitted), rd and tag
    // Completion
    output logic                done_valid_o,  // completion register holds an operation
    output ib_fpu_done_t        done_o,        // its result, commit state and sequence number
    // Status
    output logic         [ 4:0] busy_o,        // valid bit of each stage register (S1..S5)
    output logic         [ 3:0] busy_next_o,   // S2..S5 in the next cycle (S1: in_valid_i)
    // Next completion: S4 holds an operation committed after this cycle's commit (it is in the
    // completion register in the next cycle), and its destination
    output logic                next_valid_o,
    output logic         [ 4:0] next_rd_o
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_fma: the configuration has no FPU (HasFpu off)");
  end

  logic           s1_valid;
  ib_fpu_fma_s1_t s1;
  logic           s2_valid;
  ib_fpu_fma_s2_t s2;
  logic           s3_valid;
  ib_fpu_fma_s3_t s3;
  logic           s4_valid;
  ib_fpu_fma_s4_t s4;

  ib_fpu_fma_unpack #(
      .Cfg(Cfg)
  ) u_unpack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .op_i       (op_i),
      .rm_i       (rm_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .c_i        (c_i),
      .id_i       (id_i),
      .out_valid_o(s1_valid),
      .out_o      (s1)
  );

  ib_fpu_fma_mul #(
      .Cfg(Cfg)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (s1_valid),
      .in_i       (s1),
      .out_valid_o(s2_valid),
      .out_o      (s2)
  );

  ib_fpu_fma_add #(
      .Cfg(Cfg)
  ) u_add (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (s2_valid),
      .in_i       (s2),
      .out_valid_o(s3_valid),
      .out_o      (s3)
  );

  ib_fpu_fma_norm #(
      .Cfg(Cfg)
  ) u_norm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (s3_valid),
      .in_i       (s3),
      .out_valid_o(s4_valid),
      .out_o      (s4)
  );

  ib_fpu_fma_round #(
      .Cfg(Cfg)
  ) u_round (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .in_valid_i (s4_valid),
      .in_i       (s4),
      .out_valid_o(done_valid_o),
      .out_o      (done_o)
  );

  assign busy_o         = {done_valid_o, s4_valid, s3_valid, s2_valid, s1_valid};
  // Each stage register's valid of the next cycle (its load), without the new request.
  assign busy_next_o[0] = s1_valid && !fpu_killed(kill_i, s1.ctl.id.cmt, s1.ctl.id.seq);
  assign busy_next_o[1] = s2_valid && !fpu_killed(kill_i, s2.ctl.id.cmt, s2.ctl.id.seq);
  assign busy_next_o[2] = s3_valid && !fpu_killed(kill_i, s3.ctl.id.cmt, s3.ctl.id.seq);
  assign busy_next_o[3] = s4_valid && !fpu_killed(kill_i, s4.ctl.id.cmt, s4.ctl.id.seq);
  assign next_valid_o   = s4_valid && fpu_cmt_next(kill_i, s4.ctl.id.cmt, s4.ctl.id.seq);
  assign next_rd_o      = s4.ctl.id.rd;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Without a flush an operation reaches the completion register four cycles after S1.
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid && !kill_i.flush ##1 !kill_i.flush [*3] |=> done_valid_o)
  else $error("ib_fpu_fma: an operation left the pipe early or late");
  a_done_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !$isunknown(done_o))
  else $error("ib_fpu_fma: unknown completion");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_fma
