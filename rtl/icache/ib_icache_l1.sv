// ib_icache_l1: the I-side L1 with the coherent memory side (doc/coherence.rst): the I-cache
//   (ib_icache) whose fill buffers' reads are the coherent request channel and whose beats come
//   from the response channel. No snoop, no acknowledge: a line fill is a ReadOnce (a snapshot
//   no directory tracks), an uncached fetch (cache disabled, device or non-cacheable memory
//   attribute region) a ReadNoSnoop of one transfer.
// Function: a fill buffer's read (ID = buffer) is a request: ReadOnce with wrap set (demand
//   from the critical block, prefetch from the line start, len = beats per line - 1) when its
//   ARCACHE is write-back, else ReadNoSnoop without wrap (len 0); size is the bus width. A
//   data beat of the response channel is a fill beat (status SLVERR or DECERR: the beat's
//   error). The expire and quarantine vectors beside the response channel are the memory
//   side's per-ID timeouts (an agent without timeouts ties them low).
// Latency: as ib_icache (no register of its own: the request is the fill buffer's read, the
//   response beat the fill beat).
// Handshakes: fetch port as ib_icache; coherent channels valid/ready (rsp_ready_o high).
`include "ib_coh_typedef.svh"

module ib_icache_l1
  import ib_pkg::*;
  import ib_icache_pkg::*;
  import ib_pmp_pkg::ib_pmp_entry_t;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         imem_req_t = ib_pkg::ib_imem_req_t,
    parameter  type         mem_rsp_t  = ib_pkg::ib_mem_rsp_t,
    parameter  type         coh_req_t  = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter  type         coh_rsp_t  = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    localparam int unsigned NumIds     = 2 ** IcAxiIdW,
    localparam int unsigned AxiDw      = Cfg.AxiDataWidth,
    localparam int unsigned Dets       = IbErrIcDets,
    localparam int unsigned PmpW       = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input  logic                       clk_i,                 // clock
    input  logic                       rst_ni,                // asynchronous reset, active low
    // Fetch port (as ib_icache)
    input  logic                       req_valid_i,           // request of a 64-bit block
    input  imem_req_t                  req_i,
    input  logic                       req_dbl_i,             // the following block is asked too
    input  logic                       req_dbl_use_i,         // and used
    input  logic                       req_deny_i,            // PMP: not executable
    output logic                       gnt_o,                 // request taken
    output logic                       dbl_gnt_o,             // both blocks taken
    input  logic                       flush_i,               // drop the requests not answered
    output logic                       rsp_valid_o,           // response of the oldest request
    output mem_rsp_t                   rsp_o,
    output mem_rsp_t                   rsp_hi_o,              // following block
    output logic                       rsp_hi_valid_o,        // rsp_hi_o holds it
    output logic                       idle_o,                // no request held (registered)
    // Speculation and PMP state of the core
    input  logic                       nonspec_i,             // no older instruction in flight
    input  ib_pmp_entry_t [  PmpW-1:0] pmp_entry_i,           // decoded PMP entries
    // Cache control and status
    input  ib_cache_ctl_t              ctl_i,                 // enable and maintenance pulses
    input  ib_pma_t                    pma_i,                 // memory attribute regions
    output logic                       busy_o,                // walk or line invalidate running
    // Coherent request (ReadOnce, ReadNoSnoop) and response (data beats)
    output logic                       coh_req_valid_o,
    output coh_req_t                   coh_req_o,
    input  logic                       coh_req_ready_i,
    input  logic                       coh_rsp_valid_i,
    input  coh_rsp_t                   coh_rsp_i,
    output logic                       coh_rsp_ready_o,       // always high
    input  logic          [NumIds-1:0] coh_rsp_expire_i,      // the ID's transaction expired
    input  logic          [NumIds-1:0] coh_rsp_quarantine_i,  // the ID must not be requested
    // Error events
    output logic          [  Dets-1:0] err_valid_o,           // parity error (corrected), per way
    output ib_err_event_t [  Dets-1:0] err_o,
    // Performance events (registered)
    output logic                       perf_miss_o,           // a demand miss took a fill buffer
    output logic                       perf_fill_wait_o,      // L waits for a fill
    // Error injection: parity flip on the next allocated tag entry
    input  logic                       inject_arm_i,
    output logic                       inject_done_o
);

  localparam logic [2:0] BusSize = 3'($clog2(AxiDw / 8));
  localparam logic [7:0] LineLen = 8'(ic_beats(AxiDw) - 1);

  // Fill buffers <-> coherent channels
  logic          fill_valid;
  ic_fill_req_t  fill_req;
  logic          beat_valid;
  ic_fill_beat_t beat;

  ib_icache #(
      .Cfg       (Cfg),
      .imem_req_t(imem_req_t),
      .mem_rsp_t (mem_rsp_t)
  ) u_icache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .req_dbl_i       (req_dbl_i),
      .req_dbl_use_i   (req_dbl_use_i),
      .req_deny_i      (req_deny_i),
      .gnt_o           (gnt_o),
      .dbl_gnt_o       (dbl_gnt_o),
      .flush_i         (flush_i),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .rsp_hi_o        (rsp_hi_o),
      .rsp_hi_valid_o  (rsp_hi_valid_o),
      .idle_o          (idle_o),
      .nonspec_i       (nonspec_i),
      .pmp_entry_i     (pmp_entry_i),
      .ctl_i           (ctl_i),
      .pma_i           (pma_i),
      .busy_o          (busy_o),
      .fill_valid_o    (fill_valid),
      .fill_req_o      (fill_req),
      .fill_ready_i    (coh_req_ready_i),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .expire_i        (coh_rsp_expire_i),
      .quarantine_i    (coh_rsp_quarantine_i),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .perf_miss_o     (perf_miss_o),
      .perf_fill_wait_o(perf_fill_wait_o),
      .inject_arm_i    (inject_arm_i),
      .inject_done_o   (inject_done_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Request: a write-back ARCACHE marks a line fill (ReadOnce, WRAP), any other an uncached
  // fetch (ReadNoSnoop, INCR). The operation is decoded from registered fill-buffer fields;
  // the bridge to AXI does not read it, so no gate is added to the AR path.
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    coh_req_o = '0;
    coh_req_o.op    = (fill_req.cache == IcArCacheWb) ? ib_coh_pkg::COH_READ_ONCE
                                                      : ib_coh_pkg::COH_READ_NO_SNOOP;
    coh_req_o.id = fill_req.id;
    coh_req_o.addr = fill_req.addr;
    coh_req_o.len = fill_req.len;
    coh_req_o.size = BusSize;
    coh_req_o.wrap = (fill_req.burst == AXI_BURST_WRAP);
    coh_req_o.cache = fill_req.cache;
    coh_req_o.user = fill_req.user;
  end

  assign coh_req_valid_o = fill_valid;

  // ---------------------------------------------------------------------------------------------
  // Response: data beats are fill beats
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    beat      = '0;
    beat.id   = coh_rsp_i.id;
    beat.data = IcMaxBeatW'(coh_rsp_i.data);
    beat.err  = coh_rsp_i.resp[1];  // SLVERR or DECERR
    beat.last = coh_rsp_i.last;
  end

  assign beat_valid      = coh_rsp_valid_i && (coh_rsp_i.kind == ib_coh_pkg::COH_RSP_DATA);
  assign coh_rsp_ready_o = 1'b1;

  logic unused_rsp;
  assign unused_rsp = ^{coh_rsp_i.grant};

  // ---------------------------------------------------------------------------------------------
  // Assertions at the interface
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Bookkeeping of the checks only (not synthesized): the IDs with a transaction in flight,
  // their length and the data beats received. An expired transaction is over for the L1 (the
  // memory side drops its late beats while the ID is quarantined).
  logic [NumIds-1:0]      chk_busy_q;
  logic [NumIds-1:0][7:0] chk_len_q;
  logic [NumIds-1:0][7:0] chk_cnt_q;
  logic                   req_fire;

  assign req_fire = coh_req_valid_o && coh_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_busy_q <= '0;
      chk_len_q  <= '0;
      chk_cnt_q  <= '0;
    end else begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        if (req_fire && (coh_req_o.id == IcAxiIdW'(i))) begin
          chk_busy_q[i] <= 1'b1;
          chk_len_q[i]  <= coh_req_o.len;
          chk_cnt_q[i]  <= '0;
        end else if (coh_rsp_expire_i[i]) begin
          chk_busy_q[i] <= 1'b0;
        end else if (beat_valid && (coh_rsp_i.id == IcAxiIdW'(i))) begin
          chk_busy_q[i] <= !coh_rsp_i.last;
          chk_cnt_q[i]  <= chk_cnt_q[i] + 8'd1;
        end
      end
    end
  end

  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // One transaction per ID, and never on a quarantined ID.
  a_one_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_fire |-> !chk_busy_q[coh_req_o.id] && !coh_rsp_quarantine_i[coh_req_o.id])
  else $error("ib_icache_l1: request on ID %0d with a transaction in flight", coh_req_o.id);
  // A line fill is a whole-line WRAP ReadOnce, an uncached fetch one ReadNoSnoop transfer.
  a_req_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_req_valid_o |->
                   (coh_req_o.op == ib_coh_pkg::COH_READ_ONCE)
                   ? (coh_req_o.wrap && (coh_req_o.len == LineLen))
                   : (!coh_req_o.wrap && (coh_req_o.len == 8'd0)))
  else $error("ib_icache_l1: request of op %0d with wrong burst", coh_req_o.op);
  // Responses are data beats of a transaction in flight; len + 1 beats, the last one marked.
  a_rsp_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_rsp_valid_i |-> (coh_rsp_i.kind == ib_coh_pkg::COH_RSP_DATA)
                                       && chk_busy_q[coh_rsp_i.id])
  else $error("ib_icache_l1: response for ID %0d with nothing in flight", coh_rsp_i.id);
  a_rsp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   coh_rsp_valid_i && chk_busy_q[coh_rsp_i.id] |->
                   coh_rsp_i.last == (chk_cnt_q[coh_rsp_i.id] == chk_len_q[coh_rsp_i.id]))
  else $error("ib_icache_l1: ID %0d: last beat not beat len + 1", coh_rsp_i.id);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {coh_req_valid_o, coh_req_ready_i, coh_rsp_valid_i}
  ))
  else $error("ib_icache_l1: coherent channel control unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_icache_l1
