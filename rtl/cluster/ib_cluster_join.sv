// ib_cluster_join: one core's D-side and I-side L1 onto one coherent port of the L2
//   (doc/cluster.rst, doc/l2.rst: requester IDs).
// Function: request channel: round-robin between the two L1s, the choice held while its
//   request waits for ready (a request is held until taken, doc/coherence.rst); the requester
//   ID widened by bit 4: 0 the D-side, 1 the I-side. Response channel: routed by ID bit 4, the
//   L1's ID passed down. Completion acknowledge: the D-side's, widened with bit 4 clear (the
//   I-side acknowledges nothing). Request data, snoop and snoop response are the D-side's alone
//   and do not pass here.
// Latency: combinational on every channel (no register on the request or response path); the
//   round-robin state and the held choice are registers.
// Handshakes: valid/ready on every channel; the L1s and the L2 keep their response and
//   acknowledge channels always ready.
`include "ib_coh_typedef.svh"

module ib_cluster_join
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg      = IbCfgDefault,
    // L1 side (ib_coh_typedef.svh): requester IDs Cfg.AxiIdWidth
    parameter type     l1_req_t = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter type     l1_rsp_t = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter type     l1_ack_t = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    // L2 side: requester IDs one bit wider (ib_l2_pkg::L2ReqIdW)
    parameter type     l2_req_t = `IB_COH_REQ_T(Cfg.AxiIdWidth + 1),
    parameter type     l2_rsp_t = `IB_COH_RSP_T(Cfg.AxiIdWidth + 1, Cfg.AxiDataWidth),
    parameter type     l2_ack_t = `IB_COH_ACK_T(Cfg.AxiIdWidth + 1)
) (
    // Core clock and reset
    input  logic    clk_i,
    input  logic    rst_ni,
    // D-side L1: request, response, completion acknowledge
    input  logic    dc_req_valid_i,
    input  l1_req_t dc_req_i,
    output logic    dc_req_ready_o,
    output logic    dc_rsp_valid_o,
    output l1_rsp_t dc_rsp_o,
    input  logic    dc_rsp_ready_i,
    input  logic    dc_ack_valid_i,
    input  l1_ack_t dc_ack_i,
    output logic    dc_ack_ready_o,
    // I-side L1: request, response
    input  logic    ic_req_valid_i,
    input  l1_req_t ic_req_i,
    output logic    ic_req_ready_o,
    output logic    ic_rsp_valid_o,
    output l1_rsp_t ic_rsp_o,
    input  logic    ic_rsp_ready_i,
    // L2 port of the core: request, response, completion acknowledge
    output logic    req_valid_o,
    output l2_req_t req_o,
    input  logic    req_ready_i,
    input  logic    rsp_valid_i,
    input  l2_rsp_t rsp_i,
    output logic    rsp_ready_o,
    output logic    ack_valid_o,
    output l2_ack_t ack_o,
    input  logic    ack_ready_i
);

  localparam int unsigned L1IdW = Cfg.AxiIdWidth;
  localparam int unsigned CacheBit = L1IdW;  // the bit above the L1's ID: 1 for the I-side

  if ($bits(l2_ack_t) != $bits(l1_ack_t) + 1) begin : g_chk_ids
    $error("ib_cluster_join: the L2's requester IDs must be one bit wider than the L1's");
  end

  // ---------------------------------------------------------------------------------------------
  // Request: round-robin, the choice held while the chosen request waits
  // ---------------------------------------------------------------------------------------------
  logic sel_ic;  // the I-side's request goes to the L2 this cycle
  logic prio_ic_q;  // the I-side has priority when both request
  logic held_q;  // a request was offered and not taken: keep its source
  logic held_ic_q;

  always_comb begin
    if (held_q) begin
      sel_ic = held_ic_q;
    end else if (dc_req_valid_i && ic_req_valid_i) begin
      sel_ic = prio_ic_q;
    end else begin
      sel_ic = ic_req_valid_i;
    end
  end

  always_comb begin
    req_o       = '0;
    req_o.op    = sel_ic ? ic_req_i.op : dc_req_i.op;
    req_o.id    = {sel_ic, sel_ic ? ic_req_i.id : dc_req_i.id};
    req_o.addr  = sel_ic ? ic_req_i.addr : dc_req_i.addr;
    req_o.len   = sel_ic ? ic_req_i.len : dc_req_i.len;
    req_o.size  = sel_ic ? ic_req_i.size : dc_req_i.size;
    req_o.wrap  = sel_ic ? ic_req_i.wrap : dc_req_i.wrap;
    req_o.cache = sel_ic ? ic_req_i.cache : dc_req_i.cache;
    req_o.user  = sel_ic ? ic_req_i.user : dc_req_i.user;
  end

  assign req_valid_o    = sel_ic ? ic_req_valid_i : dc_req_valid_i;
  assign dc_req_ready_o = !sel_ic && req_ready_i;
  assign ic_req_ready_o = sel_ic && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_ic_q <= 1'b0;
      held_q    <= 1'b0;
      held_ic_q <= 1'b0;
    end else begin
      held_q    <= req_valid_o && !req_ready_i;
      held_ic_q <= sel_ic;
      // After a handshake the other side has priority.
      if (req_valid_o && req_ready_i) prio_ic_q <= !sel_ic;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response: routed by ID bit CacheBit
  // ---------------------------------------------------------------------------------------------
  logic rsp_ic;

  assign rsp_ic = rsp_i.id[CacheBit];

  always_comb begin
    dc_rsp_o       = '0;
    dc_rsp_o.kind  = rsp_i.kind;
    dc_rsp_o.id    = rsp_i.id[L1IdW-1:0];
    dc_rsp_o.data  = rsp_i.data;
    dc_rsp_o.last  = rsp_i.last;
    dc_rsp_o.resp  = rsp_i.resp;
    dc_rsp_o.grant = rsp_i.grant;
    ic_rsp_o       = dc_rsp_o;
  end

  assign dc_rsp_valid_o = rsp_valid_i && !rsp_ic;
  assign ic_rsp_valid_o = rsp_valid_i && rsp_ic;
  assign rsp_ready_o    = rsp_ic ? ic_rsp_ready_i : dc_rsp_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Completion acknowledge: the D-side's
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    ack_o    = '0;
    ack_o.id = {1'b0, dc_ack_i.id};
  end

  assign ack_valid_o    = dc_ack_valid_i;
  assign dc_ack_ready_o = ack_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A request offered to the L2 stays until it is taken (coherence: payload held until ready).
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("ib_cluster_join: request withdrawn or changed before ready");
  // The I-side sends no data-carrying request (ReadOnce and ReadNoSnoop only).
  a_ic_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ic_req_valid_i |-> !ib_coh_pkg::coh_req_has_data(
      ic_req_i.op
  ))
  else $error("ib_cluster_join: I-side request with data");
  // The L1s and the L2 keep their response and acknowledge channels ready (rule 4).
  a_always_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dc_rsp_ready_i && ic_rsp_ready_i && ack_ready_i)
  else $error("ib_cluster_join: response or acknowledge channel not ready");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_cluster_join
