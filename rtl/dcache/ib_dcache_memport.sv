// ib_dcache_memport: the coherent memory side of the D-side L1 (doc/coherence.rst): puts the
//   requests of the MSHRs, the write-back lines and the uncached path on the request channel,
//   the beats of the write that owns it on the request-data channel, routes the responses to
//   their requesters by ID, sends the completion acknowledge of every refill and forms the
//   memory-side error events.
// Function: fixed priority (uncached read, MSHR 0 .. Mshrs-1, then, while no write owes data
//   beats, write-back line 0 .. WbN-1 and the uncached write); the pick is held until ready.
//   Data beats to the read requesters, completions to the write requesters; an error
//   completion of the write that owns the request-data channel releases it.
// Latency: combinational from a requester to the request and request-data channels and from
//   the response channel to the requester; the acknowledge leaves in the cycle of the fill's
//   end (held while ack_ready_i is low, and the MSHR's next request with it).
// Handshakes: requesters *_valid_i with *_gnt_o (held until granted); coherent channels
//   valid/ready, rsp_ready_o high. The snoop channels are ib_dcache_snoop's.
`include "ib_coh_typedef.svh"

module ib_dcache_memport
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter type coh_req_t = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter type coh_wdat_t = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter type coh_rsp_t = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    parameter type coh_ack_t = `IB_COH_ACK_T(Cfg.AxiIdWidth),
    localparam int unsigned Mshrs = Cfg.DcacheMshrs,
    localparam int unsigned WbN = dc_wb_lines(Cfg),
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw = AxiDw / 8,
    localparam int unsigned NRd = Mshrs + 1,  // MSHRs, then the uncached read
    localparam int unsigned NWr = WbN + 1  // write-back lines, uncached write
) (
    input logic clk_i,
    input logic rst_ni,
    // Refills of the MSHRs
    input logic [Mshrs-1:0] ms_ar_valid_i,
    input logic [Mshrs-1:0][31:0] ms_ar_addr_i,
    input logic [Mshrs-1:0] ms_ar_user_i,
    input ib_coh_pkg::coh_req_op_e [Mshrs-1:0] ms_ar_op_i,  // ReadShared, ReadUnique, CleanUnique
    input logic [Mshrs-1:0] fill_done_i,  // the engine ended MSHR i's fill
    input logic [Mshrs-1:0] ms_beat_err_i,
    input logic [Mshrs-1:0] ms_has_store_i,
    input logic [Mshrs-1:0] ms_st_wait_i,  // a drained store waits for MSHR i's upgrade
    input logic [Mshrs-1:0][DcLineW-1:0] ms_line_i,
    // Write-back lines
    input logic [WbN-1:0] wb_aw_valid_i,
    input logic [WbN-1:0][31:0] wb_aw_addr_i,
    input logic [WbN-1:0] wb_w_valid_i,
    input logic [WbN-1:0][AxiDw-1:0] wb_w_data_i,
    input logic [WbN-1:0] wb_w_last_i,
    input logic [WbN-1:0] wb_b_err_i,
    input logic [WbN-1:0][DcLineW-1:0] wb_line_i,
    // Evict line: the Evict of a clean line leaving the cache
    input logic ev_valid_i,
    input logic [31:0] ev_addr_i,
    output logic ev_gnt_o,
    output logic ev_done_o,  // its completion
    // Uncached path
    input logic uc_ar_valid_i,
    input logic [31:0] uc_ar_addr_i,
    input logic [2:0] uc_ar_size_i,
    input logic [3:0] uc_ar_cache_i,
    input logic uc_ar_user_i,
    input logic uc_ar_lock_i,  // exclusive read (ReadNoSnoopExcl)
    input logic uc_aw_valid_i,
    input logic [31:0] uc_aw_addr_i,
    input logic [2:0] uc_aw_size_i,
    input logic [3:0] uc_aw_cache_i,
    input logic uc_aw_user_i,
    input logic uc_aw_lock_i,  // exclusive write (WriteNoSnoopExcl)
    input logic uc_w_valid_i,
    input logic [AxiDw-1:0] uc_w_data_i,
    input logic [AxiSw-1:0] uc_w_strb_i,
    input logic uc_err_i,
    input logic uc_err_posted_i,
    input logic uc_xerr_i,  // an exclusive access ended without EXOKAY (its event)
    input logic [1:0] uc_xerr_synd_i,  // its syndrome
    input logic [31:0] uc_err_addr_i,
    // Grants and answers to the requesters (reads: MSHR 0 .. Mshrs-1, uncached; writes:
    // write-back line 0 .. WbN-1, uncached); data fields shared
    output logic [NRd-1:0] rq_gnt_o,
    output logic [NWr-1:0] wq_gnt_o,
    output logic [NWr-1:0] wd_gnt_o,
    output logic [NRd-1:0] rd_valid_o,
    output logic [AxiDw-1:0] rd_data_o,
    output logic rd_err_o,
    output logic rd_exok_o,  // the read beat is answered EXOKAY
    output logic rd_last_o,
    output logic rd_mod_o,  // the read is granted Modified
    output logic rd_shared_o,  // the read is granted Shared
    output logic rd_comp_o,  // the answer is a completion (an MSHR's upgrade)
    output logic [NWr-1:0] wr_valid_o,
    output logic wr_err_o,
    output logic wr_exok_o,  // the write is answered EXOKAY
    // Coherent request and request data (L1 to L2)
    output logic req_valid_o,
    output coh_req_t req_o,
    input logic req_ready_i,
    output logic wdat_valid_o,
    output coh_wdat_t wdat_o,
    input logic wdat_ready_i,
    // Coherent response (L2 to L1); rsp_timeout_i qualifies an error as a progress timeout
    input logic rsp_valid_i,
    input coh_rsp_t rsp_i,
    output logic rsp_ready_o,
    input logic rsp_timeout_i,
    // Completion acknowledge (L1 to L2)
    output logic ack_valid_o,
    output coh_ack_t ack_o,
    input logic ack_ready_i,
    // Memory-side error events (ESRC_AXI_D: MSHR 0, MSHR 1, uncached path, write-back)
    output logic [3:0] mem_err_valid_o,
    output ib_err_event_t [3:0] mem_err_o
);

  localparam int unsigned Beats = (DcLineBytes * 8) / AxiDw;
  localparam logic [2:0] FullSize = 3'($clog2(AxiSw));
  localparam int unsigned NReq = NRd + NWr + 1;  // reads, writes, the Evict
  localparam int unsigned IdW = Cfg.AxiIdWidth;

  if (IdW != 4) begin : g_chk_id
    $error("ib_dcache_memport: AxiIdWidth must be 4");
  end
  if (Mshrs < 1 || Mshrs > 2 || WbN < 1 || WbN > 2) begin : g_chk_req
    $error("ib_dcache_memport: one or two MSHRs and write-back lines");
  end

  // Requester IDs (ib_dcache_pkg): reads 0 .. Mshrs-1 (the MSHRs) and Mshrs (the uncached
  // read); writes 0 .. WbN-1 (the write-back lines) and WbN (the uncached write).
  function automatic logic [IdW-1:0] rd_id(int unsigned i);
    return (i < Mshrs) ? IdW'(i) : DcUcReadId;
  endfunction

  function automatic logic [IdW-1:0] wr_id(int unsigned i);
    if (i >= WbN) return DcUcWriteId;
    return (i == 0) ? DcWbId : DcWb1Id;
  endfunction

  logic [NRd-1:0] rd_to;  // the read answer is a timeout
  logic [NWr-1:0] wr_to;  // the write completion is a timeout

  // ---------------------------------------------------------------------------------------------
  // Request channel: one requester per cycle, fixed priority, held until ready
  // ---------------------------------------------------------------------------------------------
  // Candidates in priority order: 0 the uncached read, 1 .. Mshrs the MSHRs' refills (one line,
  // critical beat first), then the write-back lines (one line, ascending) and the uncached
  // write. A write is a candidate only while no earlier write owes data beats, so the beats on
  // the request-data channel follow the requests in order. An MSHR asks the operation it was
  // allocated with (ReadShared, ReadUnique, or CleanUnique with the shape of a line read, since
  // the L2 may answer it with the line's data). Each requester holds its request until
  // granted, so the held pick stays valid.
  localparam int unsigned CUcRd = 0;
  localparam int unsigned CMs0 = 1;
  localparam int unsigned CWb0 = NRd;
  localparam int unsigned CUcWr = NRd + WbN;
  localparam int unsigned CEv = NRd + NWr;
  localparam int unsigned PickW = $clog2(NReq);

  logic     [ NReq-1:0] cand_valid;
  coh_req_t [ NReq-1:0] cand;
  logic                 pick_valid;
  logic     [PickW-1:0] pick;
  logic                 lock_q;
  logic     [PickW-1:0] lock_sel_q;
  logic                 req_hs;
  logic                 wown_valid_q;  // a write owes data beats
  logic     [  NWr-1:0] wown_q;  // its requester (write-back line 0 .. WbN-1, uncached)
  logic     [Mshrs-1:0] ack_pend_q;

  always_comb begin
    cand_valid = '0;
    cand = '0;
    // Uncached read
    cand_valid[CUcRd] = uc_ar_valid_i;
    cand[CUcRd].op    = uc_ar_lock_i ? ib_coh_pkg::COH_READ_NO_SNOOP_EXCL
                                     : ib_coh_pkg::COH_READ_NO_SNOOP;
    cand[CUcRd].id = rd_id(Mshrs);
    cand[CUcRd].addr = uc_ar_addr_i;
    cand[CUcRd].size = uc_ar_size_i;
    cand[CUcRd].cache = uc_ar_cache_i;
    cand[CUcRd].user = uc_ar_user_i;
    // Refills (an MSHR whose last fill is not yet acknowledged waits)
    for (int unsigned i = 0; i < Mshrs; i++) begin
      cand_valid[CMs0+i] = ms_ar_valid_i[i] && !ack_pend_q[i];
      cand[CMs0+i].op    = ms_ar_op_i[i];
      cand[CMs0+i].id    = rd_id(i);
      cand[CMs0+i].addr  = ms_ar_addr_i[i];
      cand[CMs0+i].len   = 8'(Beats - 1);
      cand[CMs0+i].size  = FullSize;
      cand[CMs0+i].wrap  = 1'b1;
      cand[CMs0+i].cache = AxCacheWriteBack;
      cand[CMs0+i].user  = ms_ar_user_i[i];
    end
    // Write-backs
    for (int unsigned i = 0; i < WbN; i++) begin
      cand_valid[CWb0+i] = wb_aw_valid_i[i] && !wown_valid_q;
      cand[CWb0+i].op    = ib_coh_pkg::COH_WRITE_BACK;
      cand[CWb0+i].id    = wr_id(i);
      cand[CWb0+i].addr  = wb_aw_addr_i[i];
      cand[CWb0+i].len   = 8'(Beats - 1);
      cand[CWb0+i].size  = FullSize;
      cand[CWb0+i].cache = AxCacheWriteBack;
    end
    // Uncached write
    cand_valid[CUcWr] = uc_aw_valid_i && !wown_valid_q;
    cand[CUcWr].op    = uc_aw_lock_i ? ib_coh_pkg::COH_WRITE_NO_SNOOP_EXCL
                                     : ib_coh_pkg::COH_WRITE_NO_SNOOP;
    cand[CUcWr].id = wr_id(WbN);
    cand[CUcWr].addr = uc_aw_addr_i;
    cand[CUcWr].size = uc_aw_size_i;
    cand[CUcWr].cache = uc_aw_cache_i;
    cand[CUcWr].user = uc_aw_user_i;
    // Evict (no data: not behind the write that owes beats)
    cand_valid[CEv] = ev_valid_i;
    cand[CEv].op = ib_coh_pkg::COH_EVICT;
    cand[CEv].id = DcEvictId;
    cand[CEv].addr = ev_addr_i;
    cand[CEv].size = FullSize;
    cand[CEv].cache = AxCacheWriteBack;
  end

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int i = NReq - 1; i >= 0; i--) begin
      if (cand_valid[i]) begin
        pick_valid = 1'b1;
        pick       = PickW'(i);
      end
    end
    if (lock_q) begin
      pick_valid = 1'b1;
      pick       = lock_sel_q;
    end
  end

  assign req_valid_o = pick_valid;
  assign req_o       = cand[pick];
  assign req_hs      = req_valid_o && req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lock_q <= 1'b0;
    else lock_q <= req_valid_o && !req_ready_i;
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_o) lock_sel_q <= pick;
  end

  always_comb begin
    rq_gnt_o = '0;
    wq_gnt_o = '0;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      rq_gnt_o[i] = req_hs && (pick == PickW'(CMs0 + i));
    end
    ev_gnt_o        = req_hs && (pick == PickW'(CEv));
    rq_gnt_o[Mshrs] = req_hs && (pick == PickW'(CUcRd));
    for (int unsigned i = 0; i < NWr; i++) begin
      wq_gnt_o[i] = req_hs && (pick == PickW'(CWb0 + i));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request-data channel: the beats of the write that owns it
  // ---------------------------------------------------------------------------------------------
  // The owner is set at its request's handshake and released with its last beat, or by its
  // completion when that arrives first (an error completion ends the write: a write-back line
  // or the uncached path sends no further beats once completed).
  logic [NWr-1:0]            wd_valid;
  logic [NWr-1:0][AxiDw-1:0] wd_data;
  logic [NWr-1:0][AxiSw-1:0] wd_strb;
  logic [NWr-1:0]            wd_last;
  logic                      wdat_hs;
  logic                      wown_end;

  always_comb begin
    for (int unsigned i = 0; i < WbN; i++) begin
      wd_valid[i] = wb_w_valid_i[i];
      wd_data[i]  = wb_w_data_i[i];
      wd_strb[i]  = {AxiSw{1'b1}};
      wd_last[i]  = wb_w_last_i[i];
    end
    wd_valid[WbN] = uc_w_valid_i;
    wd_data[WbN]  = uc_w_data_i;
    wd_strb[WbN]  = uc_w_strb_i;
    wd_last[WbN]  = 1'b1;
  end

  always_comb begin
    wdat_valid_o = 1'b0;
    wdat_o       = '0;
    for (int unsigned i = 0; i < NWr; i++) begin
      if (wown_q[i]) begin
        wdat_valid_o = wown_valid_q && wd_valid[i];
        wdat_o.data  = wd_data[i];
        wdat_o.strb  = wd_strb[i];
        wdat_o.last  = wd_last[i];
      end
    end
  end

  assign wdat_hs  = wdat_valid_o && wdat_ready_i;
  assign wd_gnt_o = wdat_hs ? wown_q : '0;
  assign wown_end = (wdat_hs && wdat_o.last) || ((wr_valid_o & wown_q) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wown_valid_q <= 1'b0;
      wown_q       <= '0;
    end else if (wq_gnt_o != '0) begin
      wown_valid_q <= 1'b1;
      wown_q       <= wq_gnt_o;
    end else if (wown_end) begin
      wown_valid_q <= 1'b0;
      wown_q       <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response channel: routed by ID, always ready
  // ---------------------------------------------------------------------------------------------
  logic rsp_data;
  logic rsp_comp;
  logic rsp_err;

  assign rsp_ready_o = 1'b1;
  assign rsp_data = rsp_valid_i && (rsp_i.kind == ib_coh_pkg::COH_RSP_DATA);
  assign rsp_comp = rsp_valid_i && (rsp_i.kind == ib_coh_pkg::COH_RSP_COMP);
  assign rsp_err = (rsp_i.resp == ib_coh_pkg::COH_SLVERR) || (rsp_i.resp == ib_coh_pkg::COH_DECERR);

  // An MSHR's upgrade (CleanUnique) is answered by a completion or by data beats.
  always_comb begin
    for (int unsigned i = 0; i < NRd; i++) begin
      rd_valid_o[i] = (rsp_data || (rsp_comp && i < Mshrs)) && (rsp_i.id == rd_id(i));
      rd_to[i]      = rd_valid_o[i] && rsp_timeout_i;
    end
    for (int unsigned i = 0; i < NWr; i++) begin
      wr_valid_o[i] = rsp_comp && (rsp_i.id == wr_id(i));
      wr_to[i]      = wr_valid_o[i] && rsp_timeout_i;
    end
  end

  assign rd_data_o   = rsp_i.data;
  assign rd_err_o    = rsp_err;
  assign rd_exok_o   = (rsp_i.resp == ib_coh_pkg::COH_EXOKAY);
  assign rd_last_o   = rsp_i.last;
  assign rd_mod_o    = (rsp_i.grant == ib_coh_pkg::COH_GRANT_MODIFIED);
  assign ev_done_o   = rsp_comp && (rsp_i.id == DcEvictId);
  assign wr_err_o    = rsp_err;
  assign wr_exok_o   = (rsp_i.resp == ib_coh_pkg::COH_EXOKAY);

  // The MSHRs' grant (Shared) and their upgrades' completions.
  assign rd_shared_o = (rsp_i.grant == ib_coh_pkg::COH_GRANT_SHARED);
  assign rd_comp_o   = rsp_comp;


  // ---------------------------------------------------------------------------------------------
  // Completion acknowledge: after every refill's end (installed, or dropped on an error)
  // ---------------------------------------------------------------------------------------------
  logic [Mshrs-1:0] ack_want;
  logic [Mshrs-1:0] ack_sent;

  assign ack_want = ack_pend_q | fill_done_i;

  always_comb begin
    ack_valid_o = 1'b0;
    ack_o       = '0;
    ack_sent    = '0;
    for (int i = Mshrs - 1; i >= 0; i--) begin
      if (ack_want[i]) begin
        ack_valid_o = 1'b1;
        ack_o.id    = rd_id(i);
        ack_sent    = Mshrs'(1) << i;
      end
    end
    if (!ack_ready_i) ack_sent = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ack_pend_q <= '0;
    else ack_pend_q <= ack_want & ~ack_sent;
  end


  // ---------------------------------------------------------------------------------------------
  // Memory-side error events (ESRC_AXI_D)
  // ---------------------------------------------------------------------------------------------
  if (IbErrAxiDDets != 4 || Mshrs > 2) begin : g_det_err
    $error("ib_dcache_memport: event ports: one per memory requester (two MSHRs at most)");
  end

  // Write-back lines: one event port. The response channel completes one write per cycle, so
  // at most one line reports an error in a cycle.
  logic          wb_ev_valid;
  ib_err_event_t wb_ev;

  always_comb begin
    wb_ev_valid = 1'b0;
    wb_ev       = '0;
    for (int unsigned i = 0; i < WbN; i++) begin
      if (wb_b_err_i[i]) begin
        wb_ev_valid     = 1'b1;
        wb_ev.src       = ESRC_AXI_D;
        wb_ev.kind      = wr_to[i] ? EKIND_TIMEOUT : EKIND_BUS;
        wb_ev.cls       = ECLS_FATAL;
        wb_ev.addr      = {wb_line_i[i], 5'b00000};
        wb_ev.requester = EREQ_DRAIN;
      end
    end
  end

  // Bus errors and timeouts of refills, the uncached path and write-backs. A failed beat of a
  // refill holding a committed store, an error answer of an upgrade a drained store waits for
  // (the store is then dropped) and any write error lose data: fatal.
  logic          [Mshrs+1:0] axi_ev;
  ib_err_event_t [Mshrs+1:0] axi_ev_d;
  logic          [Mshrs-1:0] ms_st_lost;  // a store is lost if the MSHR's request fails

  assign ms_st_lost = ms_has_store_i | ms_st_wait_i;

  always_comb begin
    for (int unsigned i = 0; i < Mshrs + 2; i++) begin
      axi_ev_d[i]      = '0;
      axi_ev_d[i].src  = ESRC_AXI_D;
      axi_ev_d[i].kind = EKIND_BUS;
    end
    for (int unsigned i = 0; i < Mshrs; i++) begin
      axi_ev[i]             = ms_beat_err_i[i];
      axi_ev_d[i].kind      = rd_to[i] ? EKIND_TIMEOUT : EKIND_BUS;
      axi_ev_d[i].cls       = ms_st_lost[i] ? ECLS_FATAL : ECLS_UNCORRECTED;
      axi_ev_d[i].addr      = {ms_line_i[i], 5'b00000};
      axi_ev_d[i].requester = ms_st_lost[i] ? EREQ_DRAIN : EREQ_CORE_A;
    end
    // The uncached path: a bus error or timeout, or an exclusive access that ended without
    // EXOKAY (never in the same cycle: the latter needs an OKAY response).
    axi_ev[Mshrs]             = uc_err_i || uc_xerr_i;
    axi_ev_d[Mshrs].kind      = (rd_to[Mshrs] || wr_to[WbN]) ? EKIND_TIMEOUT : EKIND_BUS;
    axi_ev_d[Mshrs].cls       = uc_err_posted_i ? ECLS_FATAL : ECLS_UNCORRECTED;
    axi_ev_d[Mshrs].addr      = uc_err_addr_i;
    axi_ev_d[Mshrs].requester = uc_err_posted_i ? EREQ_DRAIN : EREQ_CORE_A;
    axi_ev_d[Mshrs].syndrome  = uc_xerr_i ? IbSyndW'(uc_xerr_synd_i) : '0;
    axi_ev[Mshrs+1]           = wb_ev_valid;
    axi_ev_d[Mshrs+1]         = wb_ev;
  end

  // One port per requester: MSHR 0 .. Mshrs-1, then the uncached path and the write-back
  // buffer on the last two ports (a configuration with one MSHR leaves port 1 unused).
  always_comb begin
    mem_err_valid_o = '0;
    mem_err_o       = '0;
    for (int unsigned i = 0; i < Mshrs; i++) begin
      mem_err_valid_o[i] = axi_ev[i];
      mem_err_o[i]       = axi_ev_d[i];
    end
    for (int unsigned i = 0; i < 2; i++) begin
      mem_err_valid_o[IbErrAxiDDets-2+i] = axi_ev[Mshrs+i];
      mem_err_o[IbErrAxiDDets-2+i]       = axi_ev_d[Mshrs+i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Coherent channels: a request, its data beat and an acknowledge are held until ready.
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ));
  a_wdat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdat_valid_o && !wdat_ready_i |=> wdat_valid_o && $stable(
      wdat_o
  ));
  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ));
  a_wown_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wown_q));
  a_wown_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wown_valid_q == (wown_q != '0));
  // A response names a requester; one write completes per cycle.
  a_rsp_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i |-> (rd_valid_o != '0) || (wr_valid_o != '0) || ev_done_o);
  a_wb_err_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wb_b_err_i));
  // An MSHR's next request waits for the acknowledge of its last fill.
  a_ack_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rq_gnt_o[Mshrs-1:0] & ack_pend_q) == '0);
  /* verilator lint_on SYNCASYNCNET */

  // Interface checks kept beside the assertions (simulation only): per requester ID, the line
  // of the transaction in flight and the data beats still owed. One transaction per line is in
  // flight; a write sends len + 1 data beats (fewer only when an error completion ends it), a
  // read is answered with len + 1 data beats (or one error beat that ends it).
  localparam int unsigned NIds = 2 ** IdW;

  logic [NIds-1:0]       fl_valid_q;
  logic [NIds-1:0][31:5] fl_line_q;
  logic [NIds-1:0][ 8:0] fl_beats_q;  // data beats still owed (request data or response)
  logic [ IdW-1:0]       fl_wid_q;  // ID of the write that owns the request-data channel

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fl_valid_q <= '0;
      fl_beats_q <= '0;
      fl_wid_q   <= '0;
    end else begin
      if (rsp_valid_i && rsp_i.kind == ib_coh_pkg::COH_RSP_DATA) begin
        fl_beats_q[rsp_i.id] <= fl_beats_q[rsp_i.id] - 9'd1;
      end
      if (wdat_hs) fl_beats_q[fl_wid_q] <= fl_beats_q[fl_wid_q] - 9'd1;
      if (req_hs) begin
        fl_valid_q[req_o.id] <= 1'b1;
        fl_line_q[req_o.id]  <= req_o.addr[31:5];
        fl_beats_q[req_o.id] <= 9'(req_o.len) + 9'd1;
        if (ib_coh_pkg::coh_req_has_data(req_o.op)) fl_wid_q <= req_o.id;
      end
      // After the request: an Evict may complete in the cycle of its request.
      if (rsp_valid_i && (rsp_i.kind == ib_coh_pkg::COH_RSP_COMP || rsp_i.last)) begin
        fl_valid_q[rsp_i.id] <= 1'b0;
      end
    end
  end

  logic fl_line_busy;

  always_comb begin
    fl_line_busy = 1'b0;
    for (int unsigned i = 0; i < NIds; i++) begin
      if (fl_valid_q[i] && fl_line_q[i] == req_o.addr[31:5]) fl_line_busy = 1'b1;
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_one_txn_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_hs |-> !fl_line_busy);
  a_one_txn_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_hs |-> !fl_valid_q[req_o.id]);
  a_wdat_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wdat_hs |-> fl_beats_q[fl_wid_q] != '0 && (wdat_o.last == (fl_beats_q[fl_wid_q] == 9'd1)));
  a_rsp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_i && rsp_i.kind == ib_coh_pkg::COH_RSP_DATA && !rsp_err |->
      fl_valid_q[rsp_i.id] && (rsp_i.last == (fl_beats_q[rsp_i.id] == 9'd1)));
  // An exclusive access's event never meets a bus error of the uncached path.
  a_uc_xerr_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(uc_err_i && uc_xerr_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_memport
