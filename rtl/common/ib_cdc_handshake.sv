// ib_cdc_handshake: data crossing between two unrelated clocks by a four-phase request /
// acknowledge handshake.
// Source side: src_valid_i/src_ready_o; src_ready_o (registered) is high while the cell is idle.
// A transfer captures src_data_i into a source register that stays stable while the request is
// up; the request crosses through ib_sync.
// Destination side: dst_valid_o/dst_ready_i; on the rising synchronized request the data is
// captured into a destination register and dst_valid_o rises; dst_data_o holds until taken.
// Taking it raises the acknowledge; the source drops the request on the synchronized
// acknowledge, the destination drops the acknowledge on the synchronized low request, and the
// source becomes ready again on the synchronized low acknowledge.
// Latency: about 2 to 3 destination cycles to dst_valid_o; the next transfer can start about
// 4 to 6 cycles of each clock after the first was taken.
// Resets: assert both resets together; the data register is not reset.
module ib_cdc_handshake #(
    parameter type T = logic [31:0]
) (
    // Source domain
    input  logic src_clk_i,    // source clock
    input  logic src_rst_ni,   // source reset, asynchronous, active low
    input  logic src_valid_i,  // src_data_i is valid
    output logic src_ready_o,  // cell idle: takes src_data_i
    input  T     src_data_i,   // transfer in
    // Destination domain
    input  logic dst_clk_i,    // destination clock
    input  logic dst_rst_ni,   // destination reset, asynchronous, active low
    output logic dst_valid_o,  // dst_data_o is valid
    input  logic dst_ready_i,  // consumer takes dst_data_o
    output T     dst_data_o    // transfer out
);

  // Source domain state
  logic src_req_q;  // request to the destination
  logic src_busy_q;  // transfer in flight (request up or acknowledge not yet low)
  T     src_data_q;  // data held stable while the request is up
  logic src_ack;  // acknowledge synchronized to src_clk_i
  logic src_fire;  // source handshake
  // Destination domain state
  logic dst_req;  // request synchronized to dst_clk_i
  logic dst_ack_q;  // acknowledge to the source
  logic dst_valid_q;  // destination register full
  T     dst_data_q;
  logic dst_capture;  // new request seen: capture the data
  logic dst_fire;  // destination handshake

  // ---------------------------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------------------------
  assign src_ready_o = !src_busy_q;
  assign src_fire    = src_valid_i && src_ready_o;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q <= 1'b0;
    end else if (src_fire) begin
      src_req_q <= 1'b1;
    end else if (src_ack) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_busy_q <= 1'b0;
    end else if (src_fire) begin
      src_busy_q <= 1'b1;
    end else if (!src_req_q && !src_ack) begin
      src_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_fire) begin
      src_data_q <= src_data_i;
    end
  end

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (1)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack)
  );

  // ---------------------------------------------------------------------------------------------
  // Destination
  // ---------------------------------------------------------------------------------------------
  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (1)
  ) u_sync_req (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req)
  );

  assign dst_capture = dst_req && !dst_ack_q && !dst_valid_q;
  assign dst_fire    = dst_valid_q && dst_ready_i;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_valid_q <= 1'b0;
    end else if (dst_capture) begin
      dst_valid_q <= 1'b1;
    end else if (dst_fire) begin
      dst_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_ack_q <= 1'b0;
    end else if (dst_fire) begin
      dst_ack_q <= 1'b1;
    end else if (!dst_req) begin
      dst_ack_q <= 1'b0;
    end
  end

  // The source register is stable here: the request rose at least two destination cycles after
  // src_data_q was written and stays up until this capture has been acknowledged.
  always_ff @(posedge dst_clk_i) begin
    if (dst_capture) begin
      dst_data_q <= src_data_q;
    end
  end

  assign dst_valid_o = dst_valid_q;
  assign dst_data_o  = dst_data_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_src_data_stable :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_req_q && $past(
      src_req_q
  ) |-> $stable(
      src_data_q
  ))
  else $error("ib_cdc_handshake: source data changed while the request is up");
  a_src_req_busy :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_req_q |-> src_busy_q)
  else $error("ib_cdc_handshake: request up while idle");
  a_dst_stable :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
                   dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("ib_cdc_handshake: destination output changed before it was taken");
  a_dst_no_capture_while_ack :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) dst_ack_q |-> !dst_capture)
  else $error("ib_cdc_handshake: second capture of one request");
  a_src_ctrl_known :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) !$isunknown(src_valid_i))
  else $error("ib_cdc_handshake: src_valid_i unknown");
  a_dst_ctrl_known :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni) !$isunknown(dst_ready_i))
  else $error("ib_cdc_handshake: dst_ready_i unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_cdc_handshake
