// ib_fault_log: event input stage, per-class counters, per-port slots and the log queue of the
//   fault collector.
// Function: registers every event port (one per detector of a source; input cycle t+1 for a
//   pulse in t) and exports it for the actions; counts the events of the input cycle per class
//   (any number of ports per cycle, saturating) and the dropped ones; offers each event to its
//   port's one-record slot; a round-robin arbiter moves one slot per cycle into the log queue
//   when it has room. An event whose slot is full and not drained in that cycle counts in the
//   drop counter and sets the overflow flag (log overflow). Also the free-running TIME counter
//   that stamps the records.
// Latency: event pulse in t: input register in t+1 (counted, slot written at the end of t+1),
//   moved into the queue at the end of t+2 at the earliest, readable at the head from t+3.
// Handshakes: pop_i removes the head record (ignored when empty); clear inputs are one-cycle.
module ib_fault_log
  import ib_pkg::*;
  import ib_fault_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Event ports, one per detector (ib_fault_pkg port table)
    input  logic          [  FltPorts-1:0]              ev_valid_i,
    input  ib_err_event_t [  FltPorts-1:0]              ev_i,
    // Input stage, for the actions (registered)
    output logic          [  FltPorts-1:0]              in_valid_o,
    output ib_err_event_t [  FltPorts-1:0]              in_ev_o,
    // Log queue head and control
    output logic                                        head_valid_o,
    output ib_fault_rec_t                               head_o,
    output logic          [FltLogCntW-1:0]              count_o,
    input  logic                                        pop_i,
    // Counters and overflow
    output logic          [FltClasses-1:0][FltCntW-1:0] cnt_o,
    input  logic          [FltClasses-1:0]              cnt_clr_i,
    output logic          [   FltCntW-1:0]              drop_o,
    input  logic                                        drop_clr_i,
    output logic                                        ovf_o,
    input  logic                                        ovf_clr_i,
    // Free-running timestamp
    output logic          [          31:0]              time_o
);

  localparam int unsigned SumW = $clog2(FltPorts + 1);

  if ($bits(ib_err_src_e) != 4 || FltSrcs > 16) begin : g_chk_src
    $error("ib_fault_log: FltSrcs must cover ib_err_src_e");
  end

  // ---------------------------------------------------------------------------------------------
  // Input stage (control reset, payload with enables) and timestamp
  // ---------------------------------------------------------------------------------------------
  logic          [FltPorts-1:0] in_valid_q;
  ib_err_event_t [FltPorts-1:0] in_ev_q;
  logic          [        31:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= '0;
      time_q     <= '0;
    end else begin
      in_valid_q <= ev_valid_i;
      time_q     <= time_q + 32'd1;
    end
  end

  for (genvar s = 0; s < FltPorts; s++) begin : g_in
    always_ff @(posedge clk_i) begin
      if (ev_valid_i[s]) begin
        in_ev_q[s] <= ev_i[s];
      end
    end
  end

  assign in_valid_o = in_valid_q;
  assign in_ev_o    = in_ev_q;
  assign time_o     = time_q;

  // ---------------------------------------------------------------------------------------------
  // Per-port slots and the round-robin drain into the queue
  // ---------------------------------------------------------------------------------------------
  logic          [FltPorts-1:0] slot_valid_q;
  logic          [FltPorts-1:0] slot_valid_d;
  ib_fault_rec_t [FltPorts-1:0] slot_q;
  logic          [FltPorts-1:0] gnt;
  logic          [FltPorts-1:0] drain;  // slot moves into the queue this cycle
  logic          [FltPorts-1:0] take;  // input event enters its slot
  logic          [FltPorts-1:0] drop;  // input event dropped: slot full
  logic                         q_ready;
  logic                         q_push;
  ib_fault_rec_t                q_push_data;

  ib_arb_rr #(
      .N(FltPorts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (slot_valid_q),
      .gnt_o    (gnt),
      .advance_i(q_push)
  );

  assign q_push = (|slot_valid_q) && q_ready;
  assign drain  = q_ready ? gnt : '0;
  assign take   = in_valid_q & (~slot_valid_q | drain);
  assign drop   = in_valid_q & ~take;

  always_comb begin
    slot_valid_d = slot_valid_q;
    for (int unsigned s = 0; s < FltPorts; s++) begin
      if (take[s]) begin
        slot_valid_d[s] = 1'b1;
      end else if (drain[s]) begin
        slot_valid_d[s] = 1'b0;
      end
    end
  end

  // One-hot AND-OR select of the granted slot.
  always_comb begin
    q_push_data = '0;
    for (int unsigned s = 0; s < FltPorts; s++) begin
      q_push_data = q_push_data | (slot_q[s] & {$bits(ib_fault_rec_t) {gnt[s]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_d;
    end
  end

  for (genvar s = 0; s < FltPorts; s++) begin : g_slot
    always_ff @(posedge clk_i) begin
      if (take[s]) begin
        slot_q[s].ev    <= in_ev_q[s];
        slot_q[s].stamp <= time_q;
      end
    end
  end

  ib_fifo #(
      .Depth      (FltLogDepth),
      .T          (ib_fault_rec_t),
      .FallThrough(1'b0)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(q_push),
      .push_ready_o(q_ready),
      .push_data_i (q_push_data),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_o),
      .count_o     (count_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------
  logic [FltClasses-1:0][FltCntW-1:0] cnt_q;
  logic [FltClasses-1:0][   SumW-1:0] cls_sum;
  logic [      SumW-1:0]              drop_sum;
  logic [   FltCntW-1:0]              drop_q;
  logic                               ovf_q;

  // Events of the input cycle per class, and the dropped ones.
  always_comb begin
    cls_sum  = '0;
    drop_sum = '0;
    for (int unsigned s = 0; s < FltPorts; s++) begin
      for (int unsigned c = 0; c < FltClasses; c++) begin
        if (in_valid_q[s] && (in_ev_q[s].cls == ib_err_class_e'(c))) begin
          cls_sum[c] = cls_sum[c] + SumW'(1);
        end
      end
      drop_sum = drop_sum + SumW'(drop[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q  <= '0;
      drop_q <= '0;
      ovf_q  <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < FltClasses; c++) begin
        if (cnt_clr_i[c]) begin
          cnt_q[c] <= '0;
        end else begin
          cnt_q[c] <= sat_add(cnt_q[c], cls_sum[c]);
        end
      end
      if (drop_clr_i) begin
        drop_q <= '0;
      end else begin
        drop_q <= sat_add(drop_q, drop_sum);
      end
      // Set wins over a clear in the same cycle.
      if (drop_sum != '0) begin
        ovf_q <= 1'b1;
      end else if (ovf_clr_i) begin
        ovf_q <= 1'b0;
      end
    end
  end

  assign cnt_o  = cnt_q;
  assign drop_o = drop_q;
  assign ovf_o  = ovf_q;

  // Saturating add of a small increment.
  function automatic logic [FltCntW-1:0] sat_add(logic [FltCntW-1:0] a, logic [SumW-1:0] b);
    logic [FltCntW:0] s;
    s = {1'b0, a} + (FltCntW + 1)'(b);
    return s[FltCntW] ? '1 : s[FltCntW-1:0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The grant is one-hot among the full slots.
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      gnt
  ) && ((gnt & ~slot_valid_q) == '0))
  else $error("ib_fault_log: grant not one-hot among full slots");
  // An event is either taken into its slot or dropped and counted.
  a_take_or_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take & drop) == '0)
  else $error("ib_fault_log: event both taken and dropped");
  // The watchdog entries carry the collector's own events only (checked by source field).
  a_src_field :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!in_valid_q[FltPortRwdt] || in_ev_q[FltPortRwdt].src == ESRC_RETIRE_WDT) &&
    (!in_valid_q[FltPortWdt] || in_ev_q[FltPortWdt].src == ESRC_WDT))
  else $error("ib_fault_log: watchdog event with a wrong source field");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({ev_valid_i, pop_i}))
  else $error("ib_fault_log: control input unknown");
`endif

endmodule : ib_fault_log
