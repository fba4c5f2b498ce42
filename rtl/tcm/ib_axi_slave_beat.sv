// ib_axi_slave_beat: beat register of one path of the TCM slave port (write or read).
// Function: two entries between a path's burst logic and its TCM request; the older one is the
//   held beat. A beat of a TCM burst is presented as a request (req_valid_o) until granted; a
//   beat of an error burst leaves at once. The TCM grant comes late in the cycle (the bank
//   arbitration behind the core requests), so it only sets one flop (leave_q): the granted entry
//   is removed at the end of the next cycle, in which the entry behind it is already the held
//   beat. No entry register and no ready depends on the grant of the same cycle.
//   The write path may hold a TCM beat back for a cycle (out_wait_i) or drop it without a request
//   (out_skip_i: a failed exclusive write), both decided from the held beat and registers.
// Latency: a beat taken in t is presented from t+1; one beat per cycle while granted.
// Handshakes: in_valid_i/in_ready_o (ready from registers); req_valid_o/gnt_i; issue_o is high in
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

  beat_t       in_beat;
  beat_t [1:0] ent_q;  // entry 0 the older (datapath)
  logic  [1:0] ent_valid_q;
  logic        leave_q;  // entry 0 left (was issued) in the last cycle: removed in this cycle
  beat_t       out_beat;  // the held beat: the oldest entry that has not left
  logic        out_valid;
  logic        second_valid;  // a beat behind the held one
  logic        head_valid;  // after the removal: entry 0 valid
  logic        push;  // the offered beat is taken
  logic        push_0;  // ... into entry 0
  logic        push_1;  // ... into entry 1

  assign in_beat.tcm  = in_tcm_i;
  assign in_beat.data = in_data_i;

  assign out_valid    = leave_q ? ent_valid_q[1] : ent_valid_q[0];
  assign out_beat     = leave_q ? ent_q[1] : ent_q[0];
  assign second_valid = !leave_q && ent_valid_q[1];
  assign in_ready_o   = !second_valid;
  assign push         = in_valid_i && in_ready_o;
  assign head_valid   = out_valid;
  assign push_0       = push && !head_valid;
  assign push_1       = push && head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q <= '0;
      leave_q     <= 1'b0;
    end else begin
      ent_valid_q[0] <= head_valid || push_0;
      ent_valid_q[1] <= second_valid || push_1;
      leave_q        <= issue_o;
    end
  end

  // Entry 0 takes entry 1 when the leaving entry is removed; a push writes the first free entry.
  always_ff @(posedge clk_i) begin
    if (push_0) ent_q[0] <= in_beat;
    else if (leave_q) ent_q[0] <= ent_q[1];
    if (push_1) ent_q[1] <= in_beat;
  end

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
