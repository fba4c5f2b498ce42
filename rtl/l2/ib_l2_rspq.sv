// ib_l2_rspq: response queue of one L2 bank toward one core (doc/l2.rst, pipeline).
// Function: holds up to two responses (lines or completions) pushed by the bank's data check;
//   sends the head as beats: a line from its critical beat on in wrap order, a beat per cycle
//   while the core's response channel is granted to this queue; a completion as one beat.
//   free_o pulses when the head's last beat leaves (the bank returns the slot's credit).
// Latency: a pushed response is at the head the cycle after the push.
// Handshakes: push without ready (the bank reserves a slot before it pushes); beat valid/ready.
module ib_l2_rspq
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic     clk_i,         // clock
    input  logic     rst_ni,        // asynchronous reset, active low
    // Push side
    input  logic     push_i,        // a response (a slot was reserved)
    input  l2_rsp_t  push_data_i,
    // Beats toward the core's response channel
    output logic     beat_valid_o,
    output l2_beat_t beat_o,
    input  logic     beat_ready_i,
    output logic     free_o         // the head's last beat left: a slot is free
);

  localparam int unsigned Beats = l2_beats(Cfg);

  logic          head_valid;
  l2_rsp_t       head;
  logic          push_ready;
  logic          pop;
  logic    [2:0] cnt_q;  // beats of the head sent
  logic    [2:0] pos;
  logic          last;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .Depth      (2),
      .T          (l2_rsp_t),
      .FallThrough(1'b0)
  ) u_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pos  = head.crit + cnt_q;
  assign last = (head.kind == COH_RSP_COMP) || (32'(cnt_q) == Beats - 1);
  assign pop  = head_valid && beat_ready_i && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cnt_q <= '0;
    else if (pop) cnt_q <= '0;
    else if (head_valid && beat_ready_i) cnt_q <= cnt_q + 3'd1;
  end

  always_comb begin
    beat_valid_o = head_valid;
    beat_o       = '0;
    beat_o.kind  = head.kind;
    beat_o.id    = head.id;
    beat_o.data  = (head.kind == COH_RSP_DATA) ? l2_line_beat(Cfg, head.data, pos) : '0;
    beat_o.last  = last;
    beat_o.resp  = head.resp;
    beat_o.grant = head.grant;
  end

  assign free_o = pop;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> push_ready)
  else $error("ib_l2_rspq: push without a free slot");
  a_beat_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("ib_l2_rspq: beat changed before it was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_rspq
