// ib_lockstep: lockstep unit of ib_top_ls: delay lines, compare groups, registered compare,
//   comparator self-test, sticky error, status page and the fatal event.
// Function: chk_in_o is main_in_i (the main complex's synchronized inputs) delayed by LsDelay
//   cycles, for the checker complex in lock mode. main_cmp_i (the main complex's compare-group
//   vectors) is delayed by LsDelay and compared with chk_cmp_i every cycle in LsGroups groups
//   (ib_ls_cmp); a registered mismatch sets ls_err_o (sticky until rst_ni), its group's status
//   bit and one fatal event (err_valid_o, err_o) for the main complex's fault collector
//   (ib_ls_ctrl). In split mode (lock_o low) nothing is compared.
// Latency: a divergent output of the main complex in cycle t raises ls_err_o in cycle
//   t + LsDelay + 2, one of the checker in cycle t + 2 (delay line, compare register, sticky
//   register); the event follows ls_err_o's rise in the same cycle.
// Handshakes: none on the data paths; reg_valid_i[c]/reg_rsp_o[c] as ib_ls_ctrl.
module ib_lockstep
  import ib_pkg::*;
  import ib_ls_pkg::*;
#(
    parameter ib_cfg_t     Cfg       = IbCfgDefault,
    parameter int unsigned LsDelay   = 2,
    parameter int unsigned CmpW      = 8,             // width of the widest compare group
    parameter type         in_t      = logic,         // the complex's inputs
    parameter type         reg_req_t = ib_reg_req_t,
    parameter type         reg_rsp_t = ib_reg_rsp_t
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,       // main complex's core reset
    // Mode
    input  logic                                   ls_lock_i,
    output logic                                   lock_o,
    output logic                                   line_full_o,  // delay lines filled
    // Inputs of the checker complex in lock mode
    input  in_t                                    main_in_i,
    output in_t                                    chk_in_o,
    // Compare groups (bits beyond a group's width are zero)
    input  logic          [LsGroups-1:0][CmpW-1:0] main_cmp_i,
    input  logic          [LsGroups-1:0][CmpW-1:0] chk_cmp_i,
    // Lockstep page of each complex's core-local block
    input  logic          [         1:0]           reg_valid_i,
    input  reg_req_t      [         1:0]           reg_req_i,
    output reg_rsp_t      [         1:0]           reg_rsp_o,
    // Mismatch
    output logic                                   ls_err_o,
    output logic                                   err_valid_o,  // fatal event, one cycle
    output ib_err_event_t                          err_o
);

  if (LsDelay < 1 || LsDelay > 255) begin : g_chk_delay
    $error("ib_lockstep: LsDelay must be 1..255");
  end

  // ---------------------------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------------------------
  logic [LsGroups-1:0][CmpW-1:0] main_cmp_d;

  ib_ls_delay #(
      .W    ($bits(in_t)),
      .Depth(LsDelay)
  ) u_delay_in (
      .clk_i(clk_i),
      .d_i  (main_in_i),
      .q_o  (chk_in_o)
  );

  ib_ls_delay #(
      .W    (LsGroups * CmpW),
      .Depth(LsDelay)
  ) u_delay_out (
      .clk_i(clk_i),
      .d_i  (main_cmp_i),
      .q_o  (main_cmp_d)
  );

  // ---------------------------------------------------------------------------------------------
  // Comparators and control
  // ---------------------------------------------------------------------------------------------
  logic                cmp_en;
  logic [LsGroups-1:0] cmp_force;
  logic [LsGroups-1:0] mis_q;

  ib_ls_cmp #(
      .Groups(LsGroups),
      .W     (CmpW)
  ) u_cmp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (cmp_en),
      .main_i (main_cmp_d),
      .chk_i  (chk_cmp_i),
      .force_i(cmp_force),
      .mis_q_o(mis_q)
  );

  ib_ls_ctrl #(
      .Depth    (LsDelay),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_ctrl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ls_lock_i  (ls_lock_i),
      .lock_o     (lock_o),
      .filled_o   (line_full_o),
      .cmp_en_o   (cmp_en),
      .force_o    (cmp_force),
      .mis_q_i    (mis_q),
      .err_o      (ls_err_o),
      .err_valid_o(err_valid_o),
      .err_ev_o   (err_o),
      .reg_valid_i(reg_valid_i),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o)
  );

endmodule : ib_lockstep
