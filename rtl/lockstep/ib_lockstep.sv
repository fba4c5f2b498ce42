// ib_lockstep: lockstep unit of ib_top_ls: input delay line and the checker's reset delays,
//   compare groups, output delay line, registered compare, comparator self-test, sticky error,
//   status page and the fatal event.
// Function: chk_in_o is main_in_i (the main complex's synchronized inputs) delayed by LsDelay
//   cycles, for the checker complex in lock mode, except its two resets: each is the main's
//   reset (rst_ni, rst_dbg_ni) with its assertion passed at once and its release delayed by
//   LsDelay cycles (ib_ls_rst_delay, flops reset by the reset they delay). The compare-group
//   vectors of main_out_i (ib_ls_pkg::ls_groups), delayed by LsDelay, are compared with those of
//   chk_out_i every cycle (ib_ls_cmp); a registered mismatch sets ls_err_o (sticky until
//   rst_ni), its group's status bit and one fatal event (err_valid_o, err_o) for the main
//   complex's fault collector (ib_ls_ctrl). lock_o is the mode (ls_lock_i in reset). In split
//   mode nothing is compared.
// Latency: a divergent output of the main complex in cycle t raises ls_err_o in cycle
//   t + LsDelay + 2, one of the checker in cycle t + 2 (delay line, compare register, sticky
//   register); the event follows ls_err_o's rise in the same cycle. chk_in_o's resets assert
//   combinationally with rst_ni / rst_dbg_ni (asynchronous reset of their delay flops).
// Handshakes: none on the data paths; reg_valid_i[c]/reg_rsp_o[c] as ib_ls_ctrl.
module ib_lockstep
  import ib_pkg::*;
  import ib_ls_pkg::*;
#(
    parameter int unsigned LsDelay   = 2,
    parameter type         reg_req_t = ib_reg_req_t,
    parameter type         reg_rsp_t = ib_reg_rsp_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,       // main complex's core reset
    input  logic                rst_dbg_ni,   // main complex's debug reset
    // Mode
    input  logic                ls_lock_i,
    output logic                lock_o,
    // Inputs of the checker complex in lock mode
    input  ib_ls_in_t           main_in_i,
    output ib_ls_in_t           chk_in_o,
    // Outputs of the two complexes
    input  ib_ls_out_t          main_out_i,
    input  ib_ls_out_t          chk_out_i,
    // Lockstep page of each complex's core-local block
    input  logic          [1:0] reg_valid_i,
    input  reg_req_t      [1:0] reg_req_i,
    output reg_rsp_t      [1:0] reg_rsp_o,
    // Mismatch
    output logic                ls_err_o,
    output logic                err_valid_o,  // fatal event, one cycle
    output ib_err_event_t       err_o
);

  localparam int unsigned BitW = (LsCmpW > 1) ? $clog2(LsCmpW) : 1;

  if (LsDelay < 1 || LsDelay > 255) begin : g_chk_delay
    $error("ib_lockstep: LsDelay must be 1..255");
  end

  // ---------------------------------------------------------------------------------------------
  // Delay lines: the checker's inputs and resets, the main complex's compare groups
  // ---------------------------------------------------------------------------------------------
  ib_ls_in_t  in_d;
  logic       chk_rst_core_n;
  logic       chk_rst_dbg_n;
  ib_ls_cmp_t main_cmp;
  ib_ls_cmp_t main_cmp_d;
  ib_ls_cmp_t chk_cmp;

  ib_ls_delay #(
      .W    ($bits(ib_ls_in_t)),
      .Depth(LsDelay)
  ) u_delay_in (
      .clk_i(clk_i),
      .d_i  (main_in_i),
      .q_o  (in_d)
  );

  ib_ls_rst_delay #(
      .Depth(LsDelay)
  ) u_rst_core (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(chk_rst_core_n)
  );

  ib_ls_rst_delay #(
      .Depth(LsDelay)
  ) u_rst_dbg (
      .clk_i (clk_i),
      .rst_ni(rst_dbg_ni),
      .rst_no(chk_rst_dbg_n)
  );

  always_comb begin
    chk_in_o                = in_d;
    chk_in_o.rst_core_n     = chk_rst_core_n;
    chk_in_o.rst_dbg_core_n = chk_rst_dbg_n;
  end

  assign main_cmp = ls_groups(main_out_i);
  assign chk_cmp  = ls_groups(chk_out_i);

  ib_ls_delay #(
      .W    ($bits(ib_ls_cmp_t)),
      .Depth(LsDelay)
  ) u_delay_out (
      .clk_i(clk_i),
      .d_i  (main_cmp),
      .q_o  (main_cmp_d)
  );

  // ---------------------------------------------------------------------------------------------
  // Comparators and control
  // ---------------------------------------------------------------------------------------------
  logic                cmp_en;
  logic [LsGroups-1:0] cmp_force;
  logic [    BitW-1:0] cmp_force_bit;
  logic [LsGroups-1:0] mis_q;
  logic [LsGroups-1:0] rest_q;

  ib_ls_cmp #(
      .Groups(LsGroups),
      .W     (LsCmpW)
  ) u_cmp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (cmp_en),
      .main_i     (main_cmp_d),
      .chk_i      (chk_cmp),
      .force_i    (cmp_force),
      .force_bit_i(cmp_force_bit),
      .mis_q_o    (mis_q),
      .rest_q_o   (rest_q)
  );

  ib_ls_ctrl #(
      .Depth    (LsDelay),
      .CmpW     (LsCmpW),
      .GroupW   (LsGroupW),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ls_lock_i  (ls_lock_i),
      .lock_o     (lock_o),
      .cmp_en_o   (cmp_en),
      .force_o    (cmp_force),
      .force_bit_o(cmp_force_bit),
      .mis_q_i    (mis_q),
      .rest_q_i   (rest_q),
      .err_o      (ls_err_o),
      .err_valid_o(err_valid_o),
      .err_ev_o   (err_o),
      .reg_valid_i(reg_valid_i),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The checker complex is in reset whenever the main complex is (its reset asserts with the
  // main's, without a clock edge).
  a_chk_rst_with_main :
  assert property (@(posedge clk_i) !rst_ni |-> !chk_rst_core_n);
  a_chk_dbg_rst_with_main :
  assert property (@(posedge clk_i) !rst_dbg_ni |-> !chk_rst_dbg_n);
`endif

endmodule : ib_lockstep
