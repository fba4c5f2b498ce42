// ib_spill_reg: register slice with full throughput that registers both the forward path
// (valid, data) and the ready path. Two entries: the output register and a spill register that
// catches the one transfer accepted while the output stalls.
// Input side: in_valid_i/in_ready_o, in_ready_o = spill register empty (registered).
// Output side: out_valid_o/out_ready_i from the output register (registered).
// Latency: one cycle from input to output; one transfer per cycle when out_ready_i stays high.
// flush_i drops both entries and a transfer accepted in the same cycle.
// out_data_o holds while out_valid_o is high and out_ready_i low.
module ib_spill_reg #(
    parameter type T = logic [31:0]
) (
    // Clock and reset
    input  logic clk_i,        // clock
    input  logic rst_ni,       // asynchronous reset, active low
    input  logic flush_i,      // drop all entries
    // Input side
    input  logic in_valid_i,   // in_data_i is valid
    output logic in_ready_o,   // slice accepts in_data_i
    input  T     in_data_i,    // transfer in
    // Output side
    output logic out_valid_o,  // out_data_o is valid
    input  logic out_ready_i,  // consumer takes out_data_o
    output T     out_data_o    // transfer out
);

  logic out_valid_q;  // output register full
  T     out_data_q;
  logic spill_valid_q;  // spill register full
  T     spill_data_q;
  logic in_fire;  // input handshake
  logic out_free;  // output register empty or emptied in this cycle
  logic out_load;  // output register takes a new entry
  logic spill_load;  // spill register takes the input
  logic spill_drain;  // spill register moves to the output register

  assign in_ready_o  = !spill_valid_q;
  assign in_fire     = in_valid_i && in_ready_o;
  assign out_free    = !out_valid_q || out_ready_i;
  assign spill_drain = spill_valid_q && out_free;
  assign out_load    = out_free && (spill_valid_q || in_fire);
  assign spill_load  = in_fire && !out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= spill_valid_q || in_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_valid_q <= 1'b0;
    end else if (flush_i) begin
      spill_valid_q <= 1'b0;
    end else if (spill_load) begin
      spill_valid_q <= 1'b1;
    end else if (spill_drain) begin
      spill_valid_q <= 1'b0;
    end
  end

  // Data registers: datapath, no reset. The spill entry is older than the input.
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= spill_valid_q ? spill_data_q : in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill_load) begin
      spill_data_q <= in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_spill_implies_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_valid_q |-> out_valid_q)
  else $error("ib_spill_reg: spill register full while output register empty");
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("ib_spill_reg: output changed before it was taken");
  a_no_spill_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spill_load |-> !spill_valid_q)
  else $error("ib_spill_reg: spill register overwritten");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, out_ready_i, flush_i}
  ))
  else $error("ib_spill_reg: control input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_spill_reg
