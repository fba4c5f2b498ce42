// ib_icoh_axi_bridge: the I-side's coherent L1 interface to the AXI4 instruction master of a
//   single core (doc/coherence.rst): ReadOnce (line fills) and ReadNoSnoop (uncached fetch)
//   become AXI reads of ib_axi_imaster; nothing is tracked, snooped or acknowledged.
// Function: a request is the master's fill request (ID, address, length, WRAP or INCR, ARCACHE,
//   U-mode); the master's registered R beats are the response channel's data beats, with the
//   RRESP of the beat (SLVERR, DECERR) as their status. The master's per-ID timeouts are passed
//   on as the expire and quarantine vectors beside the response channel (several IDs can
//   expire in one cycle, the response channel carries one beat).
// Latency: none of its own: req_ready_o is the master's AR FIFO not full (registered), a
//   response beat is the master's R register, the cycle after the R handshake.
// Handshakes: coherent channels valid/ready (rsp_ready_i must be high), AXI4 valid/ready.
`include "ib_coh_typedef.svh"
`include "ib_axi_typedef.svh"

module ib_icoh_axi_bridge
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         coh_req_t = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter  type         coh_rsp_t = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter  type         ar_chan_t = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         r_chan_t  = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    localparam int unsigned NumIds    = 2 ** IcAxiIdW,
    localparam int unsigned AxiDw     = Cfg.AxiDataWidth,
    localparam int unsigned Dets      = IbErrAxiIDets
) (
    // Clock and reset
    input  logic                       clk_i,             // clock
    input  logic                       rst_ni,            // asynchronous reset, active low
    // Coherent request (from the I-side L1): ReadOnce or ReadNoSnoop
    input  logic                       req_valid_i,
    input  coh_req_t                   req_i,
    output logic                       req_ready_o,       // the master's AR FIFO not full
    // Coherent response (to the L1): data beats, never back-pressured
    output logic                       rsp_valid_o,
    output coh_rsp_t                   rsp_o,
    input  logic                       rsp_ready_i,
    // Timeouts beside the response channel
    output logic          [NumIds-1:0] rsp_expire_o,      // the ID expired in the previous cycle
    output logic          [NumIds-1:0] rsp_quarantine_o,  // the ID is not to be requested
    // AXI4 instruction master: read address and read data channels
    output logic                       ar_valid_o,
    output ar_chan_t                   ar_o,
    input  logic                       ar_ready_i,
    input  logic                       r_valid_i,
    input  r_chan_t                    r_i,
    output logic                       r_ready_o,
    // Timeout limit and injection
    input  logic          [      31:0] timeout_limit_i,   // cycles without progress
    input  logic                       timeout_force_i,   // next transaction expires at once
    // Error events of the master: port 0 bus error, port 1 + i timeout of ID i
    output logic          [  Dets-1:0] err_valid_o,
    output ib_err_event_t [  Dets-1:0] err_o
);

  localparam logic [2:0] BusSize = 3'($clog2(AxiDw / 8));

  if (Cfg.AxiIdWidth != IcAxiIdW) begin : g_idw_err
    $error("ib_icoh_axi_bridge: AxiIdWidth must be 4");
  end

  // ---------------------------------------------------------------------------------------------
  // Requests: the master's fill request
  // ---------------------------------------------------------------------------------------------
  ic_fill_req_t fill_req;

  always_comb begin
    fill_req       = '0;
    fill_req.id    = req_i.id;
    fill_req.addr  = req_i.addr;
    fill_req.len   = req_i.len;
    fill_req.burst = req_i.wrap ? AXI_BURST_WRAP : AXI_BURST_INCR;
    fill_req.cache = req_i.cache;
    fill_req.user  = req_i.user;
  end

  // ---------------------------------------------------------------------------------------------
  // AXI instruction master
  // ---------------------------------------------------------------------------------------------
  logic          beat_valid;
  ic_fill_beat_t beat;

  ib_axi_imaster #(
      .Cfg      (Cfg),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t)
  ) u_master (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fill_valid_i(req_valid_i),
      .fill_req_i  (fill_req),
      .fill_ready_o(req_ready_o),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .expire_o    (rsp_expire_o),
      .quarantine_o(rsp_quarantine_o),
      .ar_valid_o  (ar_valid_o),
      .ar_o        (ar_o),
      .ar_ready_i  (ar_ready_i),
      .r_valid_i   (r_valid_i),
      .r_i         (r_i),
      .r_ready_o   (r_ready_o),
      .limit_i     (timeout_limit_i),
      .force_i     (timeout_force_i),
      .err_valid_o (err_valid_o),
      .err_o       (err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Responses: the master's registered beat, with the RRESP registered beside it. The master
  // registers a beat in the cycle of its R handshake; RRESP is registered in every R handshake,
  // so in the cycle a beat is passed on both hold that handshake's values.
  // ---------------------------------------------------------------------------------------------
  logic [1:0] resp_q;

  always_ff @(posedge clk_i) begin
    if (r_valid_i) begin
      resp_q <= r_i.resp;
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.kind  = ib_coh_pkg::COH_RSP_DATA;
    rsp_o.id    = beat.id;
    rsp_o.data  = beat.data[AxiDw-1:0];
    rsp_o.last  = beat.last;
    rsp_o.resp  = ib_coh_pkg::coh_resp_e'(resp_q);
    rsp_o.grant = ib_coh_pkg::COH_GRANT_SHARED;  // a snapshot: not tracked
  end

  assign rsp_valid_o = beat_valid;

  logic unused_req;
  assign unused_req = ^{req_i.op, req_i.size};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The L1 takes every response beat (the master's R is always ready).
  a_rsp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_ready_i)
  else $error("ib_icoh_axi_bridge: response beat not taken");
  // Only the two read operations of the I-side, each of the bus width.
  a_req_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i |-> (req_i.op inside {ib_coh_pkg::COH_READ_ONCE,
                                                     ib_coh_pkg::COH_READ_NO_SNOOP})
                                   && (req_i.size == BusSize))
  else $error("ib_icoh_axi_bridge: request %0d not a read of the bus width", req_i.op);
  // The registered status agrees with the master's error bit of the beat.
  a_rsp_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> (resp_q[1] == beat.err))
  else $error("ib_icoh_axi_bridge: response status differs from the beat's error");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_icoh_axi_bridge
