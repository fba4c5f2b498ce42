// ib_axi_slave_beat: beat register of one path of the TCM slave port (write or read).
// Function: a two-entry register slice (ib_spill_reg) between a path's burst logic and its TCM
//   request. A beat of a TCM burst is presented as a request (req_valid_o) until granted; a beat
//   of an error burst leaves at once. The TCM grant follows the core's requests of the same cycle
//   through the bank arbitration, so it reaches only this register's output side: the burst
//   state behind in_ready_o advances on a registered ready.
//   The write path may hold a TCM beat back for a cycle (out_wait_i) or drop it without a request
//   (out_skip_i: a failed exclusive write), both decided from the held beat and registers.
// Latency: a beat taken in t is presented from t+1; one beat per cycle while granted.
// Handshakes: in_valid_i/in_ready_o (registered ready); req_valid_o/gnt_i; issue_o is high in
//   the cycle the held beat leaves (granted, or discarded for an error burst or by out_skip_i).
module ib_axi_slave_beat #(
    parameter type T = logic [31:0]
) (
    // Clock and reset
    input  logic clk_i,        // clock
    input  logic rst_ni,       // asynchronous reset, active low
    // Beat in (from the burst logic)
    input  logic in_valid_i,   // a beat is offered
    input  logic in_tcm_i,     // its burst accesses a TCM
    input  T     in_data_i,    // the beat
    output logic in_ready_o,   // the beat is taken (registered)
    // Beat out (to the TCM request)
    output logic req_valid_o,  // a TCM beat is presented
    input  logic out_wait_i,   // do not present the held TCM beat in this cycle
    input  logic out_skip_i,   // the held TCM beat leaves without a request (wins over wait)
    input  logic gnt_i,        // it is granted in this cycle
    output logic issue_o,      // the held beat leaves in this cycle
    output logic out_valid_o,  // a beat is held
    output logic out_tcm_o,    // the held beat's burst accesses a TCM
    output T     out_data_o    // the held beat
);

  typedef struct packed {
    logic tcm;   // the burst accesses a TCM (else the beat leaves without a request)
    T     data;  // the beat
  } beat_t;

  beat_t in_beat;
  beat_t out_beat;
  logic  out_valid;

  assign in_beat.tcm  = in_tcm_i;
  assign in_beat.data = in_data_i;

  ib_spill_reg #(
      .T(beat_t)
  ) u_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_beat),
      .out_valid_o(out_valid),
      .out_ready_i(issue_o),
      .out_data_o (out_beat)
  );

  assign req_valid_o = out_valid && out_beat.tcm && !out_skip_i && !out_wait_i;
  assign issue_o     = out_valid && (!out_beat.tcm || out_skip_i || gnt_i);
  assign out_valid_o = out_valid;
  assign out_tcm_o   = out_beat.tcm;
  assign out_data_o  = out_beat.data;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_valid_o)
  else $error("ib_axi_slave_beat: grant without a request");
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !gnt_i |=> out_valid && $stable(
      out_beat
  ))
  else $error("ib_axi_slave_beat: request changed before its grant");
  a_req_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_o && !gnt_i |=> req_valid_o || out_wait_i || out_skip_i)
  else $error("ib_axi_slave_beat: request withdrawn without a wait or skip");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_slave_beat
