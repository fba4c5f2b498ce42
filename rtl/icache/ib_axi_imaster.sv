// ib_axi_imaster: AXI4 instruction master (AR and R only) of the I-cache fill buffers.
// AR: fill requests enter a two-entry FIFO (fill_ready_o = not full, registered); the FIFO head
// drives the AR channel from registers. ARSIZE is the bus width, ARPROT = {instruction, secure,
// privileged for an M-mode fetch}.
// R: r_ready_o is always high (every fill buffer has room for its whole burst); a beat is
// registered and passed on in the next cycle (beat_valid_o), except a late beat of a quarantined
// ID or a beat of an ID with nothing outstanding, which is dropped.
// Timeout: ib_axi_id_timeout on the pin handshakes (AR starts, every R beat is progress, RLAST
// is done). An expiry is passed on registered (expire_o, the cycle after it), the ID stays
// quarantined (quarantine_o) until its late RLAST. Error events (registered), each with its
// ARADDR: the first SLVERR/DECERR beat of a transaction on port 0 (one R beat per cycle), the
// timeout of ID i on port 1 + i, so that events of one cycle are all reported.
`include "ib_axi_typedef.svh"

module ib_axi_imaster
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         ar_chan_t = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         r_chan_t  = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    localparam int unsigned NumIds    = 2 ** IcAxiIdW,
    localparam int unsigned IdsUsed   = Cfg.AxiMaxReads,
    localparam int unsigned BeatW     = Cfg.AxiDataWidth,
    localparam int unsigned Dets      = IbErrAxiIDets
) (
    // Clock and reset
    input  logic                       clk_i,         // clock
    input  logic                       rst_ni,        // asynchronous reset, active low
    // Fill buffers
    input  logic                       fill_valid_i,  // read request
    input  ic_fill_req_t               fill_req_i,
    output logic                       fill_ready_o,  // AR FIFO not full
    output logic                       beat_valid_o,  // R beat, the cycle after its handshake
    output ic_fill_beat_t              beat_o,
    output logic          [NumIds-1:0] expire_o,      // the ID expired in the previous cycle
    output logic          [NumIds-1:0] quarantine_o,  // the ID is quarantined
    // AXI4 read address and read data channels
    output logic                       ar_valid_o,
    output ar_chan_t                   ar_o,
    input  logic                       ar_ready_i,
    input  logic                       r_valid_i,
    input  r_chan_t                    r_i,
    output logic                       r_ready_o,
    // Timeout configuration and injection
    input  logic          [      31:0] limit_i,       // cycles without progress
    input  logic                       force_i,       // next transaction expires at once
    // Error events: port 0 bus error, port 1 + i timeout of ID i
    output logic          [  Dets-1:0] err_valid_o,   // one cycle per event
    output ib_err_event_t [  Dets-1:0] err_o
);

  if (Cfg.AxiIdWidth != IcAxiIdW) begin : g_idw_err
    $error("ib_axi_imaster: AxiIdWidth must be 4");
  end
  if (BeatW != 32 && BeatW != 64) begin : g_beat_err
    $error("ib_axi_imaster: AxiDataWidth must be 32 or 64");
  end
  if (IdsUsed < 1 || IdsUsed > NumIds || IdsUsed > IbErrAxiIDets - 1) begin : g_ids_err
    $error(
        "ib_axi_imaster: AxiMaxReads must be 1 to %0d (one timeout event port each)",
        IbErrAxiIDets - 1
    );
  end

  localparam logic [2:0] ArSize = 3'($clog2(BeatW / 8));

  // ---------------------------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------------------------
  ar_chan_t       ar_push;
  logic           ar_fire;
  logic     [1:0] ar_count;  // entries in the AR FIFO (not used)

  always_comb begin
    ar_push       = '0;
    ar_push.id    = fill_req_i.id;
    ar_push.addr  = fill_req_i.addr;
    ar_push.len   = fill_req_i.len;
    ar_push.size  = ArSize;
    ar_push.burst = fill_req_i.burst;
    ar_push.lock  = 1'b0;
    ar_push.cache = fill_req_i.cache;
    ar_push.prot  = {1'b1, 1'b0, !fill_req_i.user};
    ar_push.qos   = 4'd0;
  end

  ib_fifo #(
      .Depth      (2),
      .T          (ar_chan_t),
      .FallThrough(1'b0)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(fill_valid_i),
      .push_ready_o(fill_ready_o),
      .push_data_i (ar_push),
      .pop_valid_o (ar_valid_o),
      .pop_ready_i (ar_ready_i),
      .pop_data_o  (ar_o),
      .count_o     (ar_count)
  );

  assign ar_fire = ar_valid_o && ar_ready_i;

  logic unused_ar_count;
  assign unused_ar_count = ^ar_count;

  // ARADDR per ID for the error events (datapath, written at the address handshake).
  logic [31:0] addr_q[IdsUsed];

  for (genvar i = 0; i < IdsUsed; i++) begin : g_addr
    always_ff @(posedge clk_i) begin
      if (ar_fire && (ar_o.id == IcAxiIdW'(i))) begin
        addr_q[i] <= ar_o.addr;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Timeout
  // ---------------------------------------------------------------------------------------------
  logic              r_fire;
  logic [NumIds-1:0] expire;
  logic [NumIds-1:0] quarantine;
  logic [NumIds-1:0] busy;

  assign r_ready_o = 1'b1;
  assign r_fire    = r_valid_i;

  ib_axi_id_timeout #(
      .Cfg    (Cfg),
      .IdW    (IcAxiIdW),
      .IdsUsed(IdsUsed)
  ) u_timeout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (ar_fire),
      .start_id_i      (ar_o.id),
      .progress_valid_i(r_fire),
      .progress_id_i   (r_i.id),
      .done_valid_i    (r_fire && r_i.last),
      .done_id_i       (r_i.id),
      .limit_i         (limit_i),
      .force_i         (force_i),
      .expire_o        (expire),
      .quarantine_o    (quarantine),
      .busy_o          (busy)
  );

  assign quarantine_o = quarantine;

  // ---------------------------------------------------------------------------------------------
  // R: register the beats of outstanding transactions
  // ---------------------------------------------------------------------------------------------
  logic          r_accept;  // beat of an outstanding, not quarantined transaction
  logic          beat_valid_q;
  ic_fill_beat_t beat_q;
  logic          r_err;

  assign r_accept = r_fire && busy[r_i.id] && !quarantine[r_i.id];
  assign r_err    = r_i.resp[1];  // SLVERR or DECERR

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= r_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_accept) begin
      beat_q.id   <= r_i.id;
      beat_q.data <= IcMaxBeatW'(r_i.data);
      beat_q.err  <= r_err;
      beat_q.last <= r_i.last;
    end
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o       = beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expire_o <= '0;
    end else begin
      expire_o <= expire;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------------------------
  logic          [NumIds-1:0] err_seen_q;  // the transaction of the ID has reported a bus error
  logic                       bus_ev;  // first error beat of a transaction in this cycle
  logic          [  Dets-1:0] ev_valid_d;
  ib_err_event_t [  Dets-1:0] ev_d;
  logic          [  Dets-1:0] err_valid_q;
  ib_err_event_t [  Dets-1:0] err_q;

  assign bus_ev = r_accept && r_err && !err_seen_q[r_i.id];

  for (genvar i = 0; i < NumIds; i++) begin : g_seen
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_seen_q[i] <= 1'b0;
      end else if (ar_fire && (ar_o.id == IcAxiIdW'(i))) begin
        err_seen_q[i] <= 1'b0;
      end else if (bus_ev && (r_i.id == IcAxiIdW'(i))) begin
        err_seen_q[i] <= 1'b1;
      end
    end
  end

  always_comb begin
    ev_valid_d            = '0;
    ev_d                  = '0;
    ev_valid_d[0]         = bus_ev;
    ev_d[0].src           = ESRC_AXI_I;
    ev_d[0].requester     = EREQ_CORE_A;
    ev_d[0].kind          = EKIND_BUS;
    ev_d[0].cls           = ECLS_UNCORRECTED;
    ev_d[0].addr          = id_addr(r_i.id);
    ev_d[0].syndrome[1:0] = r_i.resp;
    for (int unsigned i = 0; i < IdsUsed; i++) begin
      ev_valid_d[1+i]     = expire[i];
      ev_d[1+i].src       = ESRC_AXI_I;
      ev_d[1+i].requester = EREQ_CORE_A;
      ev_d[1+i].kind      = EKIND_TIMEOUT;
      ev_d[1+i].cls       = ECLS_FATAL;
      ev_d[1+i].addr      = id_addr(IcAxiIdW'(i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= ev_valid_d;
    end
  end

  for (genvar p = 0; p < IbErrAxiIDets; p++) begin : g_err
    always_ff @(posedge clk_i) begin
      if (ev_valid_d[p]) begin
        err_q[p] <= ev_d[p];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  function automatic logic [31:0] id_addr(logic [IcAxiIdW-1:0] id);
    logic [31:0] a;
    a = '0;
    for (int unsigned i = 0; i < IdsUsed; i++) begin
      if (id == IcAxiIdW'(i)) begin
        a = addr_q[i];
      end
    end
    return a;
  endfunction

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_fire |-> (32'(ar_o.id) < IdsUsed) && !busy[ar_o.id] && !quarantine[ar_o.id])
  else $error("ib_axi_imaster: AR with ID %0d that is outstanding or quarantined", ar_o.id);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("ib_axi_imaster: AR changed before its handshake");
  a_r_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_fire |-> busy[r_i.id] || quarantine[r_i.id])
  else $error("ib_axi_imaster: R beat of ID %0d with nothing outstanding", r_i.id);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {ar_valid_o, ar_ready_i, r_valid_i, fill_valid_i}
  ))
  else $error("ib_axi_imaster: control unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_imaster
