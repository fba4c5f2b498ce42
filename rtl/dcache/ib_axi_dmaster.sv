// ib_axi_dmaster: AXI4 data master of the D-cache (refills, write-backs, uncached and device).
// Function: AR from the MSHRs (ID i, WRAP bursts of one line) and the uncached path (its own ID,
//   single transfers), fixed priority uncached first; R registered, always ready, routed by RID
//   (responses of different IDs in any order). AW from the write-back buffer's lines (INCR burst
//   of one line, one ID per line) and the uncached path (single transfers): W beats of one
//   transaction at a time, in AW order; several writes await B; B routed by BID, in any order.
//   Per-ID progress timeouts with quarantine (ib_axi_id_timeout, one for reads and one for
//   writes; expiries of several IDs in one cycle each reach their requester): an expired
//   transaction completes to its requester as an error, its ID is not issued again until the
//   late response has been dropped. Exclusive transfers (rq_lock_i, wq_lock_i: the uncached
//   path only) set AxLOCK; an exclusive write carries the uncached read ID, as AXI pairs an
//   exclusive write with its read by ID. EXOKAY is reported with R and B (rd_exok_o, wr_exok_o).
// Latency: AR, AW and W are registered (valid the cycle after the grant); an R beat, a B and
//   an expiry reach the requester one cycle after the handshake (the expiry): no requester
//   output depends on an AXI input combinationally.
// Handshakes: AXI4 valid/ready on every channel (payload held until ready); requesters
//   *_valid_i with *_gnt_o when taken into the output register.
module ib_axi_dmaster
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         aw_chan_t = logic,
    parameter  type         w_chan_t  = logic,
    parameter  type         b_chan_t  = logic,
    parameter  type         ar_chan_t = logic,
    parameter  type         r_chan_t  = logic,
    localparam int unsigned AxiDw     = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw     = AxiDw / 8,
    localparam int unsigned IdW       = Cfg.AxiIdWidth,
    localparam int unsigned Mshrs     = Cfg.DcacheMshrs,
    localparam int unsigned NRd       = Mshrs + 1,         // MSHRs, then the uncached path
    localparam int unsigned WbN       = dc_wb_lines(Cfg),
    localparam int unsigned NWr       = WbN + 1            // write-back lines, uncached path
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // AXI4 master
    output logic                            aw_valid_o,
    output aw_chan_t                        aw_o,
    input  logic                            aw_ready_i,
    output logic                            w_valid_o,
    output w_chan_t                         w_o,
    input  logic                            w_ready_i,
    input  logic                            b_valid_i,
    input  b_chan_t                         b_i,
    output logic                            b_ready_o,
    output logic                            ar_valid_o,
    output ar_chan_t                        ar_o,
    input  logic                            ar_ready_i,
    input  logic                            r_valid_i,
    input  r_chan_t                         r_i,
    output logic                            r_ready_o,
    // Read requesters
    input  logic     [  NRd-1:0]            rq_valid_i,
    input  logic     [  NRd-1:0][     31:0] rq_addr_i,
    input  logic     [  NRd-1:0][      7:0] rq_len_i,
    input  logic     [  NRd-1:0][      2:0] rq_size_i,
    input  logic     [  NRd-1:0][      1:0] rq_burst_i,
    input  logic     [  NRd-1:0][      3:0] rq_cache_i,
    input  logic     [  NRd-1:0]            rq_user_i,
    input  logic     [  NRd-1:0]            rq_lock_i,        // exclusive read (ARLOCK)
    output logic     [  NRd-1:0]            rq_gnt_o,
    // Read data, routed (data fields shared)
    output logic     [  NRd-1:0]            rd_valid_o,
    output logic     [AxiDw-1:0]            rd_data_o,
    output logic                            rd_err_o,         // SLVERR, DECERR or timeout
    output logic                            rd_exok_o,        // RRESP EXOKAY
    output logic                            rd_last_o,
    output logic     [  NRd-1:0]            rd_exp_o,         // timeout: complete with an error
    // Write requesters
    input  logic     [  NWr-1:0]            wq_valid_i,
    input  logic     [  NWr-1:0][     31:0] wq_addr_i,
    input  logic     [  NWr-1:0][      7:0] wq_len_i,
    input  logic     [  NWr-1:0][      2:0] wq_size_i,
    input  logic     [  NWr-1:0][      3:0] wq_cache_i,
    input  logic     [  NWr-1:0]            wq_user_i,
    input  logic     [  NWr-1:0]            wq_lock_i,        // exclusive write (uncached path)
    output logic     [  NWr-1:0]            wq_gnt_o,
    input  logic     [  NWr-1:0]            wd_valid_i,
    input  logic     [  NWr-1:0][AxiDw-1:0] wd_data_i,
    input  logic     [  NWr-1:0][AxiSw-1:0] wd_strb_i,
    input  logic     [  NWr-1:0]            wd_last_i,
    output logic     [  NWr-1:0]            wd_gnt_o,
    // Write responses, routed
    output logic     [  NWr-1:0]            wr_valid_o,
    output logic                            wr_err_o,
    output logic                            wr_exok_o,        // BRESP EXOKAY
    output logic     [  NWr-1:0]            wr_exp_o,         // timeout: complete with an error
    // Timeout
    input  logic     [     31:0]            timeout_limit_i,
    input  logic                            timeout_force_i,  // pulse: next transaction expires
    output logic                            timeout_o         // an ID expired in this cycle
);

  if (IdW != 4) begin : g_chk_id
    $error("ib_axi_dmaster: AxiIdWidth must be 4");
  end
  if (Mshrs < 1 || Mshrs > 2) begin : g_chk_mshrs
    $error("ib_axi_dmaster: DcacheMshrs must be 1 or 2");
  end
  if (WbN < 1 || WbN > 2) begin : g_chk_wb
    $error("ib_axi_dmaster: one or two write-back lines");
  end

  localparam int unsigned NIds = 2 ** IdW;

  function automatic logic [IdW-1:0] rd_id(int unsigned i);
    return (i < Mshrs) ? IdW'(i) : DcUcReadId;
  endfunction

  // Write requesters 0 .. WbN-1: the write-back lines; WbN: the uncached path, whose exclusive
  // writes use the uncached read ID (wq_id).
  function automatic logic [IdW-1:0] wr_id(int unsigned i);
    if (i >= WbN) return DcUcWriteId;
    return (i == 0) ? DcWbId : DcWb1Id;
  endfunction

  logic [NWr-1:0][IdW-1:0] wq_id;  // ID of each write request
  always_comb begin
    for (int unsigned i = 0; i < NWr; i++) begin
      wq_id[i] = (i == WbN && wq_lock_i[i]) ? DcUcReadId : wr_id(i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Timeouts (per ID, read and write) and quarantine
  // ---------------------------------------------------------------------------------------------
  logic [NIds-1:0] rd_expire;
  logic [NIds-1:0] rd_quar;
  logic [NIds-1:0] wr_expire;
  logic [NIds-1:0] wr_quar;

  // IDs 0 .. DcMaxId are issued. Reads: start at the AR handshake, progress every R beat,
  // done with RLAST. Writes: start at the AW handshake, progress every W beat (of the
  // transaction the W register belongs to) and done with B. R and B are always ready, so a
  // handshake is a valid beat. An injection (timeout_force_i) is held until the next read or
  // write transaction starts and forces that one (the read when both start in one cycle).
  localparam int unsigned IdsUsed = 32'(DcMaxId) + 1;

  logic force_armed_q;
  logic force_now;
  logic force_rd;
  logic force_wr;
  logic ar_hs;
  logic aw_hs;

  assign ar_hs     = ar_valid_o && ar_ready_i;
  assign aw_hs     = aw_valid_o && aw_ready_i;
  assign force_now = timeout_force_i || force_armed_q;
  assign force_rd  = force_now && ar_hs;
  assign force_wr  = force_now && aw_hs && !ar_hs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_armed_q <= 1'b0;
    end else begin
      force_armed_q <= force_now && !ar_hs && !aw_hs;
    end
  end

  logic [NIds-1:0] rd_busy;
  logic [NIds-1:0] wr_busy;
  logic [ IdW-1:0] w_id_q;  // ID of the transaction of the beat in the W register

  ib_axi_id_timeout #(
      .Cfg    (Cfg),
      .IdW    (IdW),
      .IdsUsed(IdsUsed)
  ) u_rd_timeout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (ar_hs),
      .start_id_i      (ar_o.id),
      .progress_valid_i(r_valid_i),
      .progress_id_i   (r_i.id),
      .done_valid_i    (r_valid_i && r_i.last),
      .done_id_i       (r_i.id),
      .limit_i         (timeout_limit_i),
      .force_i         (force_rd),
      .expire_o        (rd_expire),
      .quarantine_o    (rd_quar),
      .busy_o          (rd_busy)
  );

  ib_axi_id_timeout #(
      .Cfg    (Cfg),
      .IdW    (IdW),
      .IdsUsed(IdsUsed)
  ) u_wr_timeout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (aw_hs),
      .start_id_i      (aw_o.id),
      .progress_valid_i(w_valid_o && w_ready_i),
      .progress_id_i   (w_id_q),
      .done_valid_i    (b_valid_i),
      .done_id_i       (b_i.id),
      .limit_i         (timeout_limit_i),
      .force_i         (force_wr),
      .expire_o        (wr_expire),
      .quarantine_o    (wr_quar),
      .busy_o          (wr_busy)
  );

  logic unused_busy;
  assign unused_busy = ^{rd_busy, wr_busy};

  // ---------------------------------------------------------------------------------------------
  // AR: fixed priority, uncached path first; registered output
  // ---------------------------------------------------------------------------------------------
  logic        ar_valid_q;
  ar_chan_t    ar_q;
  logic        ar_load;
  logic        ar_pick_valid;
  int unsigned ar_pick;

  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick       = 0;
    for (int i = NRd - 1; i >= 0; i--) begin
      if (rq_valid_i[i] && !rd_quar[rd_id(i)]) begin
        ar_pick_valid = 1'b1;
        ar_pick       = i;
      end
    end
    if (rq_valid_i[NRd-1] && !rd_quar[DcUcReadId]) begin
      ar_pick_valid = 1'b1;
      ar_pick       = NRd - 1;
    end
  end

  assign ar_load = ar_pick_valid && (!ar_valid_q || ar_ready_i);

  always_comb begin
    rq_gnt_o = '0;
    if (ar_load) rq_gnt_o[ar_pick] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_load) begin
      ar_q       <= '0;
      ar_q.id    <= rd_id(ar_pick);
      ar_q.addr  <= rq_addr_i[ar_pick];
      ar_q.len   <= rq_len_i[ar_pick];
      ar_q.size  <= rq_size_i[ar_pick];
      ar_q.burst <= rq_burst_i[ar_pick];
      ar_q.cache <= rq_cache_i[ar_pick];
      ar_q.prot  <= {2'b00, !rq_user_i[ar_pick]};
      ar_q.lock  <= rq_lock_i[ar_pick];
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ---------------------------------------------------------------------------------------------
  // R: registered, always ready, routed by ID; beats of a quarantined ID are dropped
  // ---------------------------------------------------------------------------------------------
  logic    r_valid_q;
  r_chan_t r_q;
  logic    r_drop_q;

  assign r_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_drop_q  <= 1'b0;
    end else begin
      r_valid_q <= r_valid_i;
      r_drop_q  <= r_valid_i && rd_quar[r_i.id];
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) r_q <= r_i;
  end

  // An expiry completes its transaction with an error (rd_exp_o), registered like the beats, so
  // that no requester sees the R channel's inputs combinationally (a beat of the same cycle
  // suppresses the expiry in the timeout cell). A beat handshaken in the cycle of the expiry
  // reaches its requester with the registered expiry; it has another ID (its own ID made no
  // progress), and a later beat of the expired ID is dropped (quarantine).
  logic [NRd-1:0] rd_exp_q;
  logic [NWr-1:0] wr_exp_q;
  logic           exp_rd_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_exp_q <= '0;
      wr_exp_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NRd; i++) rd_exp_q[i] <= rd_expire[rd_id(i)];
      for (int unsigned i = 0; i < NWr; i++) wr_exp_q[i] <= wr_expire[wr_id(i)];
      // The uncached path's exclusive write runs on the read ID.
      wr_exp_q[WbN] <= wr_expire[DcUcWriteId] || wr_expire[DcUcReadId];
    end
  end

  always_comb begin
    rd_valid_o = '0;
    rd_exp_o   = rd_exp_q;
    for (int unsigned i = 0; i < NRd; i++) begin
      rd_valid_o[i] = r_valid_q && !r_drop_q && (r_q.id == rd_id(i));
    end
    rd_data_o = r_q.data;
    rd_err_o  = (r_q.resp == AXI_RESP_SLVERR) || (r_q.resp == AXI_RESP_DECERR);
    rd_exok_o = (r_q.resp == AXI_RESP_EXOKAY);
    rd_last_o = r_q.last;
  end

  assign exp_rd_any = (rd_exp_o != '0);

  // ---------------------------------------------------------------------------------------------
  // AW and W: the W beats of one write transaction at a time, in AW order (the next AW waits
  // until the last beat of the previous one is loaded); its B may still be owed, so each
  // write-back line and the uncached path keep one write outstanding on their own IDs.
  // Registered outputs.
  // ---------------------------------------------------------------------------------------------
  logic                  aw_valid_q;
  aw_chan_t              aw_q;
  logic                  aw_load;
  logic                  aw_pick_valid;
  int unsigned           aw_pick;
  logic                  wown_valid_q;  // a W owner is sending beats
  logic        [NWr-1:0] wown_q;
  logic                  w_valid_q;
  w_chan_t               w_q;
  logic                  w_load;
  logic                  w_src_valid;
  int unsigned           w_src;

  always_comb begin
    aw_pick_valid = 1'b0;
    aw_pick       = 0;
    for (int i = NWr - 1; i >= 0; i--) begin
      if (wq_valid_i[i] && !wr_quar[wq_id[i]]) begin
        aw_pick_valid = 1'b1;
        aw_pick       = i;
      end
    end
  end

  assign aw_load = aw_pick_valid && !wown_valid_q && (!aw_valid_q || aw_ready_i);

  always_comb begin
    wq_gnt_o = '0;
    if (aw_load) wq_gnt_o[aw_pick] = 1'b1;
  end

  // W beats owed by the transaction that owns W (loaded with AWLEN + 1 at its AW). A timeout of
  // that transaction completes it to its requester at once (wr_exp_o) while beats may still be
  // owed: AXI allows no withdrawal of an issued write, so the master sends the rest itself with
  // WSTRB zero (no byte written), and the next AW waits until WLAST has been loaded.
  logic [8:0] w_left_q;
  logic       w_orphan_q;  // the owner timed out: the master sends its remaining beats
  logic       w_orphan_set;
  logic       w_last_load;

  always_comb begin
    w_src_valid = 1'b0;
    w_src       = 0;
    for (int unsigned i = 0; i < NWr; i++) begin
      if (wown_q[i] && wd_valid_i[i]) begin
        w_src_valid = 1'b1;
        w_src       = i;
      end
    end
  end

  assign w_load      = wown_valid_q && (w_src_valid || w_orphan_q) && (!w_valid_q || w_ready_i);
  assign w_last_load = w_load && (w_orphan_q ? (w_left_q == 9'd1) : wd_last_i[w_src]);

  always_comb begin
    w_orphan_set = 1'b0;
    for (int unsigned i = 0; i < NWr; i++) begin
      if (wown_q[i] && (wr_expire[wr_id(i)] || ((i == WbN) && wr_expire[DcUcReadId]))) begin
        w_orphan_set = 1'b1;
      end
    end
    w_orphan_set = w_orphan_set && wown_valid_q && !w_last_load;
  end

  always_comb begin
    wd_gnt_o = '0;
    if (w_load && !w_orphan_q) wd_gnt_o[w_src] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      w_valid_q    <= 1'b0;
      wown_valid_q <= 1'b0;
      wown_q       <= '0;
      w_orphan_q   <= 1'b0;
      w_left_q     <= '0;
    end else begin
      if (aw_load) aw_valid_q <= 1'b1;
      else if (aw_ready_i) aw_valid_q <= 1'b0;
      if (w_load) w_valid_q <= 1'b1;
      else if (w_ready_i) w_valid_q <= 1'b0;
      if (aw_load) begin
        wown_valid_q <= 1'b1;
        wown_q       <= NWr'(1) << aw_pick;
      end else if (w_last_load) begin
        wown_valid_q <= 1'b0;
        wown_q       <= '0;
      end
      if (aw_load || w_last_load) w_orphan_q <= 1'b0;
      else if (w_orphan_set) w_orphan_q <= 1'b1;
      if (aw_load) w_left_q <= 9'(wq_len_i[aw_pick]) + 9'd1;
      else if (w_load) w_left_q <= w_left_q - 9'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q       <= '0;
      aw_q.id    <= wq_id[aw_pick];
      aw_q.lock  <= wq_lock_i[aw_pick];
      aw_q.addr  <= wq_addr_i[aw_pick];
      aw_q.len   <= wq_len_i[aw_pick];
      aw_q.size  <= wq_size_i[aw_pick];
      aw_q.burst <= AXI_BURST_INCR;
      aw_q.cache <= wq_cache_i[aw_pick];
      aw_q.prot  <= {2'b00, !wq_user_i[aw_pick]};
    end
    // The beat belongs to the W owner, whose AW is the last one loaded (the next AW waits for
    // its WLAST), also when the master sends the beat itself.
    if (w_load) w_id_q <= aw_q.id;
    if (w_load && w_orphan_q) begin
      w_q.data <= '0;
      w_q.strb <= '0;
      w_q.last <= (w_left_q == 9'd1);
    end else if (w_load) begin
      w_q.data <= wd_data_i[w_src];
      w_q.strb <= wd_strb_i[w_src];
      w_q.last <= wd_last_i[w_src];
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;
  assign w_valid_o  = w_valid_q;
  assign w_o        = w_q;

  // ---------------------------------------------------------------------------------------------
  // B: registered, always ready, routed by ID; a B of a quarantined ID is dropped
  // ---------------------------------------------------------------------------------------------
  // Registered like R, so that no requester sees the B channel's inputs combinationally: a B
  // reaches its requester one cycle after its handshake, in the same cycle as a write expiry of
  // another ID that fired in the handshake cycle (the B's own ID made its handshake, so it did
  // not expire then).
  logic    b_valid_q;
  b_chan_t b_q;
  logic    exp_wr_any;

  assign b_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid_i && !wr_quar[b_i.id];
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) b_q <= b_i;
  end

  // A write expiry (registered with the read expiries above) reaches its requester one cycle
  // after the cell fires; a B of the expired ID handshaken in that cycle or later is dropped by
  // the quarantine.
  always_comb begin
    wr_valid_o = '0;
    wr_exp_o   = wr_exp_q;
    for (int unsigned i = 0; i < NWr; i++) begin
      wr_valid_o[i] = b_valid_q && ((b_q.id == wr_id(i)) || ((i == WbN) && (b_q.id == DcUcReadId)));
    end
    wr_err_o  = (b_q.resp == AXI_RESP_SLVERR) || (b_q.resp == AXI_RESP_DECERR);
    wr_exok_o = (b_q.resp == AXI_RESP_EXOKAY);
  end

  assign exp_wr_any = (wr_exp_o != '0);

  assign timeout_o  = exp_rd_any || exp_wr_any;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  // A requester never sees a beat and its expiry in one cycle.
  a_exp_beat_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_valid_o & rd_exp_o) == '0);
  a_exp_b_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid_o & wr_exp_o) == '0);
  a_r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i |-> (32'(r_i.id) < Mshrs) || (r_i.id == DcUcReadId));
  a_b_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> (b_i.id == DcWbId) || (b_i.id == DcUcWriteId) || (b_i.id == DcUcReadId)
                  || ((WbN > 1) && (b_i.id == DcWb1Id)));
  // Only the uncached path makes exclusive transfers.
  a_lock_uc_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((rq_valid_i[NRd-2:0] & rq_lock_i[NRd-2:0]) == '0) &&
    ((wq_valid_i[NWr-2:0] & wq_lock_i[NWr-2:0]) == '0));
  // The requester's last beat is the transaction's last (AWLEN + 1 beats).
  a_w_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_load && !w_orphan_q |-> wd_last_i[w_src] == (w_left_q == 9'd1));
  a_w_owner_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wown_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_dmaster
