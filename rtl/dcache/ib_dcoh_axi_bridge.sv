// ib_dcoh_axi_bridge: the D-side's coherent L1 interface to the AXI4 data master of a single
//   core (doc/coherence.rst): the memory behind it is the only other agent, so every
//   ReadShared and ReadUnique is granted Exclusive, CleanUnique and Evict are completed at once
//   without a bus transaction, and no snoop is ever sent.
// Function: a read request (ReadShared, ReadUnique, ReadNoSnoop) or write request (WriteBack,
//   WriteNoSnoop) goes to ib_axi_dmaster as the requester of its ID (MSHR i: ID i, the
//   uncached read, the write-back lines, the uncached write), parked in that requester's slot
//   while the master's AR or AW register is busy or the ID is quarantined; request data are
//   the W beats of the write that owns W. R beats, B responses, timeouts and the completions
//   of CleanUnique and Evict share the response channel: an R beat goes out in its cycle (the
//   master's R register), a B or an expiry in its cycle (the master's registers) when no R
//   beat competes, else held per ID and sent, lowest ID first, in the next free cycle; the
//   completion of a CleanUnique or Evict is held from its request and sent from the next cycle.
// Latency: none of its own on the way to AR/AW (the master registers them) and on the way back
//   (R and B as the master's registers, one cycle after their handshakes, unless held); a
//   CleanUnique or Evict completes one cycle after its request at the earliest. The response
//   channel depends on registers only (no request or AXI input reaches it combinationally).
// Handshakes: coherent channels valid/ready (req_ready_o high: one transaction per ID, so the
//   slot of a new request is free; rsp_ready_i must be high), AXI4 valid/ready.
`include "ib_coh_typedef.svh"
`include "ib_axi_typedef.svh"

module ib_dcoh_axi_bridge
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         coh_req_t  = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter  type         coh_wdat_t = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter  type         coh_rsp_t  = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter  type         coh_snp_t  = `IB_COH_SNP_T(4),
    parameter  type         coh_srsp_t = `IB_COH_SRSP_T(4, Cfg.AxiDataWidth),
    parameter  type         coh_ack_t  = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    parameter  type         aw_chan_t  = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         w_chan_t   = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter  type         b_chan_t   = `IB_AXI_B_T(Cfg.AxiIdWidth),
    parameter  type         ar_chan_t  = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         r_chan_t   = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    localparam int unsigned AxiDw      = Cfg.AxiDataWidth
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Coherent request and request data (from the L1)
    input  logic             req_valid_i,
    input  coh_req_t         req_i,
    output logic             req_ready_o,
    input  logic             wdat_valid_i,
    input  coh_wdat_t        wdat_i,
    output logic             wdat_ready_o,
    // Coherent response (to the L1); rsp_timeout_o: the error is a progress timeout
    output logic             rsp_valid_o,
    output coh_rsp_t         rsp_o,
    input  logic             rsp_ready_i,
    output logic             rsp_timeout_o,
    // Snoop and snoop response (never used: no other cache)
    output logic             snp_valid_o,
    output coh_snp_t         snp_o,
    input  logic             snp_ready_i,
    input  logic             srsp_valid_i,
    input  coh_srsp_t        srsp_i,
    output logic             srsp_ready_o,
    // Completion acknowledge (taken and dropped: no directory)
    input  logic             ack_valid_i,
    input  coh_ack_t         ack_i,
    output logic             ack_ready_o,
    // AXI4 data master
    output logic             aw_valid_o,
    output aw_chan_t         aw_o,
    input  logic             aw_ready_i,
    output logic             w_valid_o,
    output w_chan_t          w_o,
    input  logic             w_ready_i,
    input  logic             b_valid_i,
    input  b_chan_t          b_i,
    output logic             b_ready_o,
    output logic             ar_valid_o,
    output ar_chan_t         ar_o,
    input  logic             ar_ready_i,
    input  logic             r_valid_i,
    input  r_chan_t          r_i,
    output logic             r_ready_o,
    // Timeout
    input  logic      [31:0] timeout_limit_i,
    input  logic             timeout_force_i   // injection: the next transaction expires
);

  localparam int unsigned Mshrs = Cfg.DcacheMshrs;
  localparam int unsigned WbN = dc_wb_lines(Cfg);
  localparam int unsigned NRd = Mshrs + 1;  // MSHRs, then the uncached read
  localparam int unsigned NWr = WbN + 1;  // write-back lines, then the uncached write
  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam int unsigned IdLoW = $clog2(32'(DcMaxId) + 1);  // IDs 0 .. DcMaxId are used
  localparam int unsigned NIds = 2 ** IdLoW;

  if (IdW != 4) begin : g_chk_id
    $error("ib_dcoh_axi_bridge: AxiIdWidth must be 4");
  end

  function automatic logic [IdW-1:0] rd_id(int unsigned i);
    return (i < Mshrs) ? IdW'(i) : DcUcReadId;
  endfunction

  function automatic logic [IdW-1:0] wr_id(int unsigned i);
    if (i >= WbN) return DcUcWriteId;
    return (i == 0) ? DcWbId : DcWb1Id;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Requests: decoded by operation and ID, parked per requester until the master takes them
  // ---------------------------------------------------------------------------------------------
  logic                     req_rd;
  logic                     req_wr;
  logic                     req_comp;  // CleanUnique or Evict: completed at once
  logic     [NRd-1:0]       rd_new;
  logic     [NWr-1:0]       wr_new;
  logic     [NRd-1:0]       rd_slot_q;
  coh_req_t [NRd-1:0]       rd_slot_req_q;
  logic     [NWr-1:0]       wr_slot_q;
  coh_req_t [NWr-1:0]       wr_slot_req_q;
  coh_req_t [NRd-1:0]       rd_req;
  coh_req_t [NWr-1:0]       wr_req;
  logic     [NRd-1:0]       rq_valid;
  logic     [NRd-1:0][31:0] rq_addr;
  logic     [NRd-1:0][ 7:0] rq_len;
  logic     [NRd-1:0][ 2:0] rq_size;
  logic     [NRd-1:0][ 1:0] rq_burst;
  logic     [NRd-1:0][ 3:0] rq_cache;
  logic     [NRd-1:0]       rq_user;
  logic     [NRd-1:0]       rq_lock;
  logic     [NRd-1:0]       rq_gnt;
  logic     [NWr-1:0]       wq_valid;
  logic     [NWr-1:0][31:0] wq_addr;
  logic     [NWr-1:0][ 7:0] wq_len;
  logic     [NWr-1:0][ 2:0] wq_size;
  logic     [NWr-1:0][ 3:0] wq_cache;
  logic     [NWr-1:0]       wq_user;
  logic     [NWr-1:0]       wq_lock;
  logic     [NWr-1:0]       wq_gnt;

  assign req_ready_o = 1'b1;
  assign req_rd = req_valid_i && ib_coh_pkg::coh_req_reads(req_i.op);
  assign req_wr = req_valid_i && ib_coh_pkg::coh_req_has_data(req_i.op);
  assign req_comp = req_valid_i && (req_i.op inside {ib_coh_pkg::COH_CLEAN_UNIQUE,
                                                     ib_coh_pkg::COH_EVICT});

  always_comb begin
    for (int unsigned i = 0; i < NRd; i++) rd_new[i] = req_rd && (req_i.id == rd_id(i));
    for (int unsigned i = 0; i < NWr; i++) wr_new[i] = req_wr && (req_i.id == wr_id(i));
  end

  // A requester's request: its parked one, else the new one of this cycle. The exclusive
  // variants set AxLOCK (rq_lock, wq_lock).
  always_comb begin
    for (int unsigned i = 0; i < NRd; i++) begin
      rd_req[i]   = rd_slot_q[i] ? rd_slot_req_q[i] : req_i;
      rq_valid[i] = rd_slot_q[i] || rd_new[i];
      rq_addr[i]  = rd_req[i].addr;
      rq_len[i]   = rd_req[i].len;
      rq_size[i]  = rd_req[i].size;
      rq_burst[i] = rd_req[i].wrap ? AXI_BURST_WRAP : AXI_BURST_INCR;
      rq_cache[i] = rd_req[i].cache;
      rq_user[i]  = rd_req[i].user;
      rq_lock[i]  = (rd_req[i].op == ib_coh_pkg::COH_READ_NO_SNOOP_EXCL);
    end
    for (int unsigned i = 0; i < NWr; i++) begin
      wr_req[i]   = wr_slot_q[i] ? wr_slot_req_q[i] : req_i;
      wq_valid[i] = wr_slot_q[i] || wr_new[i];
      wq_addr[i]  = wr_req[i].addr;
      wq_len[i]   = wr_req[i].len;
      wq_size[i]  = wr_req[i].size;
      wq_cache[i] = wr_req[i].cache;
      wq_user[i]  = wr_req[i].user;
      wq_lock[i]  = (wr_req[i].op == ib_coh_pkg::COH_WRITE_NO_SNOOP_EXCL);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= '0;
      wr_slot_q <= '0;
    end else begin
      rd_slot_q <= rq_valid & ~rq_gnt;
      wr_slot_q <= wq_valid & ~wq_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NRd; i++) begin
      if (rd_new[i]) rd_slot_req_q[i] <= req_i;
    end
    for (int unsigned i = 0; i < NWr; i++) begin
      if (wr_new[i]) wr_slot_req_q[i] <= req_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI data master
  // ---------------------------------------------------------------------------------------------
  logic [  NRd-1:0] rd_valid;
  logic [AxiDw-1:0] rd_data;
  logic             rd_err;
  logic             rd_exok;
  logic             rd_last;
  logic [  NRd-1:0] rd_exp;
  logic [  NWr-1:0] wr_valid;
  logic             wr_err;
  logic             wr_exok;
  logic [  NWr-1:0] wr_exp;
  logic [  NWr-1:0] wd_gnt;
  logic             timeout;

  ib_axi_dmaster #(
      .Cfg      (Cfg),
      .aw_chan_t(aw_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t)
  ) u_master (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .aw_valid_o     (aw_valid_o),
      .aw_o           (aw_o),
      .aw_ready_i     (aw_ready_i),
      .w_valid_o      (w_valid_o),
      .w_o            (w_o),
      .w_ready_i      (w_ready_i),
      .b_valid_i      (b_valid_i),
      .b_i            (b_i),
      .b_ready_o      (b_ready_o),
      .ar_valid_o     (ar_valid_o),
      .ar_o           (ar_o),
      .ar_ready_i     (ar_ready_i),
      .r_valid_i      (r_valid_i),
      .r_i            (r_i),
      .r_ready_o      (r_ready_o),
      .rq_valid_i     (rq_valid),
      .rq_addr_i      (rq_addr),
      .rq_len_i       (rq_len),
      .rq_size_i      (rq_size),
      .rq_burst_i     (rq_burst),
      .rq_cache_i     (rq_cache),
      .rq_user_i      (rq_user),
      .rq_lock_i      (rq_lock),
      .rq_gnt_o       (rq_gnt),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .rd_err_o       (rd_err),
      .rd_exok_o      (rd_exok),
      .rd_last_o      (rd_last),
      .rd_exp_o       (rd_exp),
      .wq_valid_i     (wq_valid),
      .wq_addr_i      (wq_addr),
      .wq_len_i       (wq_len),
      .wq_size_i      (wq_size),
      .wq_cache_i     (wq_cache),
      .wq_user_i      (wq_user),
      .wq_lock_i      (wq_lock),
      .wq_gnt_o       (wq_gnt),
      .wd_valid_i     ({NWr{wdat_valid_i}}),
      .wd_data_i      ({NWr{wdat_i.data}}),
      .wd_strb_i      ({NWr{wdat_i.strb}}),
      .wd_last_i      ({NWr{wdat_i.last}}),
      .wd_gnt_o       (wd_gnt),
      .wr_valid_o     (wr_valid),
      .wr_err_o       (wr_err),
      .wr_exok_o      (wr_exok),
      .wr_exp_o       (wr_exp),
      .timeout_limit_i(timeout_limit_i),
      .timeout_force_i(timeout_force_i),
      .timeout_o      (timeout)
  );

  // The request data are the beats of the write that owns W in the master (the L1 sends the
  // beats of one write at a time, in request order).
  assign wdat_ready_o = (wd_gnt != '0);

  // The expiries are reported through the completions below.
  logic unused_timeout;
  assign unused_timeout = timeout;

  // ---------------------------------------------------------------------------------------------
  // Responses: an R beat first; completions and expiries held per ID when they meet one
  // ---------------------------------------------------------------------------------------------
  // Per ID at most one completion is owed (one transaction per ID): a read expiry (a last data
  // beat with an error), a B, a write expiry, or the completion of a CleanUnique or Evict. The
  // master's completions come from its registers; the completion of a CleanUnique or Evict is
  // registered at its request (comp_new into pend_q) and sent from the next cycle on, so that no
  // request reaches the response channel in its own cycle. The response channel is thus driven
  // from registers through the selection below only.
  logic [NIds-1:0] comp_new;
  logic [NIds-1:0] ev;
  logic [NIds-1:0] ev_data;  // the completion is a read's (a data beat)
  logic [NIds-1:0] ev_err;
  logic [NIds-1:0] ev_to;
  logic [NIds-1:0] ev_exok;  // the completion is an exclusive write's EXOKAY
  logic [NIds-1:0] pend_q;
  logic [NIds-1:0] pend_data_q;
  logic [NIds-1:0] pend_err_q;
  logic [NIds-1:0] pend_to_q;
  logic [NIds-1:0] pend_exok_q;
  logic [NIds-1:0] want;
  logic [NIds-1:0] want_data;
  logic [NIds-1:0] want_err;
  logic [NIds-1:0] want_to;
  logic [NIds-1:0] want_exok;
  logic [NIds-1:0] sent;
  logic            r_beat;

  always_comb begin
    ev      = '0;
    ev_data = '0;
    ev_err  = '0;
    ev_to   = '0;
    ev_exok = '0;
    for (int unsigned i = 0; i < NRd; i++) begin
      if (rd_exp[i]) begin
        ev[IdLoW'(rd_id(i))]      = 1'b1;
        ev_data[IdLoW'(rd_id(i))] = 1'b1;
        ev_err[IdLoW'(rd_id(i))]  = 1'b1;
        ev_to[IdLoW'(rd_id(i))]   = 1'b1;
      end
    end
    for (int unsigned i = 0; i < NWr; i++) begin
      if (wr_valid[i] || wr_exp[i]) begin
        ev[IdLoW'(wr_id(i))]      = 1'b1;
        ev_err[IdLoW'(wr_id(i))]  = wr_exp[i] || wr_err;
        ev_to[IdLoW'(wr_id(i))]   = wr_exp[i];
        ev_exok[IdLoW'(wr_id(i))] = wr_valid[i] && wr_exok && !wr_exp[i];
      end
    end
  end

  always_comb begin
    comp_new = '0;
    if (req_comp) comp_new[req_i.id[IdLoW-1:0]] = 1'b1;
  end

  assign want      = pend_q | ev;
  assign want_data = pend_q & pend_data_q | ~pend_q & ev_data;
  assign want_err  = pend_q & pend_err_q | ~pend_q & ev_err;
  assign want_to   = pend_q & pend_to_q | ~pend_q & ev_to;
  assign want_exok = pend_q & pend_exok_q | ~pend_q & ev_exok;
  assign r_beat    = (rd_valid != '0);

  always_comb begin
    rsp_valid_o   = 1'b0;
    rsp_o         = '0;
    rsp_o.grant   = ib_coh_pkg::COH_GRANT_EXCLUSIVE;
    rsp_timeout_o = 1'b0;
    sent          = '0;
    if (r_beat) begin
      rsp_valid_o = 1'b1;
      rsp_o.kind  = ib_coh_pkg::COH_RSP_DATA;
      for (int unsigned i = 0; i < NRd; i++) begin
        if (rd_valid[i]) rsp_o.id = rd_id(i);
      end
      rsp_o.data = rd_data;
      rsp_o.last = rd_last;
      rsp_o.resp = rd_err ? ib_coh_pkg::COH_SLVERR
                 : (rd_exok ? ib_coh_pkg::COH_EXOKAY : ib_coh_pkg::COH_OKAY);
    end else begin
      for (int i = NIds - 1; i >= 0; i--) begin
        if (want[i]) begin
          rsp_valid_o = 1'b1;
          rsp_o.kind = want_data[i] ? ib_coh_pkg::COH_RSP_DATA : ib_coh_pkg::COH_RSP_COMP;
          rsp_o.id = IdW'(i);
          rsp_o.data = '0;
          rsp_o.last = 1'b1;
          rsp_o.resp    = want_err[i] ? ib_coh_pkg::COH_SLVERR
                        : (want_exok[i] ? ib_coh_pkg::COH_EXOKAY : ib_coh_pkg::COH_OKAY);
          rsp_timeout_o = want_to[i];
          sent = NIds'(1) << i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= '0;
      pend_data_q <= '0;
      pend_err_q  <= '0;
      pend_to_q   <= '0;
      pend_exok_q <= '0;
    end else begin
      // A new completion (no transaction of its ID is owed anything: asserted) is OKAY.
      pend_q      <= (want & ~sent) | comp_new;
      pend_data_q <= want_data & ~comp_new;
      pend_err_q  <= want_err & ~comp_new;
      pend_to_q   <= want_to & ~comp_new;
      pend_exok_q <= want_exok & ~comp_new;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Snoops and acknowledges: no other cache, no directory
  // ---------------------------------------------------------------------------------------------
  assign snp_valid_o  = 1'b0;
  assign snp_o        = '0;
  assign srsp_ready_o = 1'b1;
  assign ack_ready_o  = 1'b1;

  logic unused_coh;
  assign unused_coh = ^{snp_ready_i, srsp_valid_i, srsp_i, ack_valid_i, ack_i};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The L1 takes every response beat (the master's R and B are always ready).
  a_rsp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_ready_i);
  // A request names a requester of its kind whose slot is free (one transaction per ID).
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i |-> (rd_new != '0) || (wr_new != '0) || req_comp);
  a_rd_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_new & rd_slot_q) == '0);
  a_wr_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_new & wr_slot_q) == '0);
  // One completion per ID is owed at a time.
  a_one_comp_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pend_q & ev) == '0);
  a_comp_new_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (want & comp_new) == '0);
  // At most one R beat per cycle.
  a_r_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_valid));
  // Only the uncached path's requests are exclusive: ib_axi_dmaster's a_lock_uc_only checks
  // rq_lock and wq_lock under their valids.
  // A write's data beats are taken only while the L1 offers one.
  a_wdat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wdat_ready_o |-> wdat_valid_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcoh_axi_bridge
