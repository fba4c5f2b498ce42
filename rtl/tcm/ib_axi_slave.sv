// ib_axi_slave: AXI4 slave port into ITCM and DTCM (DMA).
// Function: independent write (ib_axi_slave_wr) and read (ib_axi_slave_rd) paths, each turning
// INCR, WRAP and FIXED bursts (up to 256 beats, narrow and unaligned, 4-bit IDs, several
// outstanding) into one TCM access per beat; responses in order. DECERR outside both TCMs and for
// an INCR burst leaving its TCM; SLVERR for an illegal burst, for a read beat with an
// uncorrectable half and for a write burst whose merge hit one.
// Exclusive accesses (AMBA AXI4, "Exclusive accesses"): an exclusive monitor per ID group
// (ib_axi_excl_mon); a legal exclusive read sets it and answers EXOKAY, an exclusive write
// writes and answers EXOKAY only while it holds at its first beat's grant, else writes nothing
// and answers OKAY; slave and core writes (core_wr_*) clear the monitors covering their word.
// Port sharing: each TCM requester port carries one beat per cycle; when both paths want the same
// TCM, a per-port flag chooses and toggles after every granted conflict (reads and writes
// alternate). Requests come from registers; grants are the TCMs' (valid/gnt).
// Handshakes: AXI valid/ready with registered ready and response outputs.
// Latency: first beat three cycles after the address handshake; one beat per cycle; R and B two
// cycles after the (last) beat is granted; dma_wr_valid_o one cycle after a write beat's grant.
// Specification: chapter "TCM controller and AXI4 slave port".
module ib_axi_slave
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         aw_chan_t = ib_axi_slave_pkg::ax_chan_t,
    parameter  type         w_chan_t  = ib_axi_slave_pkg::w_chan_t,
    parameter  type         b_chan_t  = ib_axi_slave_pkg::b_chan_t,
    parameter  type         ar_chan_t = ib_axi_slave_pkg::ax_chan_t,
    parameter  type         r_chan_t  = ib_axi_slave_pkg::r_chan_t,
    parameter  type         tcm_req_t = ib_tcm_req_t,
    parameter  type         mem_rsp_t = ib_mem_rsp_t,
    parameter  int unsigned NumCwr    = 3,
    localparam int unsigned IdW       = Cfg.AxiIdWidth,
    localparam int unsigned DataW     = Cfg.AxiDataWidth
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // AXI4 write address
    input logic aw_valid_i,  // write address valid
    input aw_chan_t aw_i,  // write address payload
    output logic aw_ready_o,  // write address accepted
    // AXI4 write data
    input logic w_valid_i,  // write data valid
    input w_chan_t w_i,  // write data payload
    output logic w_ready_o,  // write data accepted
    // AXI4 write response
    output logic b_valid_o,  // write response valid
    output b_chan_t b_o,  // write response payload
    input logic b_ready_i,  // write response accepted
    // AXI4 read address
    input logic ar_valid_i,  // read address valid
    input ar_chan_t ar_i,  // read address payload
    output logic ar_ready_o,  // read address accepted
    // AXI4 read data
    output logic r_valid_o,  // read data valid
    output r_chan_t r_o,  // read data payload
    input logic r_ready_i,  // read data accepted
    // ITCM requester port (axi_* of the ITCM controller)
    output logic itcm_valid_o,  // request
    output tcm_req_t itcm_req_o,  // request payload
    input logic itcm_gnt_i,  // granted in this cycle
    input logic itcm_rsp_valid_i,  // read response (cycle after the grant)
    input mem_rsp_t itcm_rsp_i,  // read response payload
    input logic itcm_wr_err_i,  // write merge found an uncorrectable half
    // DTCM requester port (axi_* of the DTCM controller)
    output logic dtcm_valid_o,  // request
    output tcm_req_t dtcm_req_o,  // request payload
    input logic dtcm_gnt_i,  // granted in this cycle
    input logic dtcm_rsp_valid_i,  // read response (cycle after the grant)
    input mem_rsp_t dtcm_rsp_i,  // read response payload
    input logic dtcm_wr_err_i,  // write merge found an uncorrectable half
    // Core writes into either TCM, granted in this cycle (exclusive monitor clear)
    input logic [NumCwr-1:0] core_wr_valid_i,  // a core write is granted
    input logic [NumCwr-1:0][31:5] core_wr_addr_i,  // its 32-byte granule
    // Core writes requested in this cycle, per TCM (index 0 ITCM, 1 DTCM), from the LSU's
    // registers: the data port's write flag, the drain's request and its granule. An exclusive
    // write's first beat is not presented while one of them may write its region.
    input logic [1:0] core_wr_req_i,
    input logic [1:0] drain_req_i,
    input logic [31:5] drain_gran_i,
    // Write notification toward the LSU (reservation clear)
    output logic dma_wr_valid_o,  // a write beat reached a TCM word
    output ib_dma_wr_t dma_wr_o  // its word address
);

  localparam int unsigned NumPorts = 2;  // 0: ITCM, 1: DTCM
  localparam int unsigned AxW = IdW + 57;  // id, addr, len, size, burst, lock, cache, prot, qos

  // Elaboration checks
  if (DataW != 32 && DataW != 64) begin : g_dw_err
    $error("ib_axi_slave: AxiDataWidth %0d must be 32 or 64", DataW);
  end
  if (IdW < 1) begin : g_idw_err
    $error("ib_axi_slave: AxiIdWidth must be at least 1");
  end
  if ($bits(aw_chan_t) != AxW || $bits(ar_chan_t) != AxW) begin : g_ax_err
    $error("ib_axi_slave: AW/AR channel types do not match AxiIdWidth");
  end
  if ($bits(w_chan_t) != DataW + DataW / 8 + 1) begin : g_w_err
    $error("ib_axi_slave: W channel type does not match AxiDataWidth");
  end
  if ($bits(b_chan_t) != IdW + 2) begin : g_b_err
    $error("ib_axi_slave: B channel type does not match AxiIdWidth");
  end
  if ($bits(r_chan_t) != IdW + DataW + 3) begin : g_r_err
    $error("ib_axi_slave: R channel type does not match AxiIdWidth and AxiDataWidth");
  end
  if ((Cfg.ItcmBytes & (Cfg.ItcmBytes - 1)) != 0 || Cfg.ItcmBytes < 8 * 1024 ||
      (Cfg.DtcmBytes & (Cfg.DtcmBytes - 1)) != 0 || Cfg.DtcmBytes < 8 * 1024) begin : g_size_err
    $error("ib_axi_slave: TCM sizes must be powers of two of at least 8 KiB");
  end
  if ((Cfg.ItcmBase & (Cfg.ItcmBytes - 1)) != 0 || (Cfg.DtcmBase & (Cfg.DtcmBytes - 1)) != 0)
  begin : g_base_err
    $error("ib_axi_slave: TCM bases must be aligned to their sizes");
  end
  localparam bit ItcmInDtcm = ib_in_tcm(Cfg.ItcmBase, Cfg.DtcmBase, Cfg.DtcmBytes);
  localparam bit DtcmInItcm = ib_in_tcm(Cfg.DtcmBase, Cfg.ItcmBase, Cfg.ItcmBytes);
  if (ItcmInDtcm || DtcmInItcm) begin : g_overlap_err
    $error("ib_axi_slave: ITCM and DTCM windows overlap");
  end

  // ---------------------------------------------------------------------------------------------
  // Read and write paths
  // ---------------------------------------------------------------------------------------------
  logic               wr_valid;
  logic               wr_dtcm;
  tcm_req_t           wr_req;
  logic               wr_gnt;
  logic               rd_valid;
  logic               rd_dtcm;
  tcm_req_t           rd_req;
  logic               rd_gnt;
  logic     [IdW-1:0] excl_id;
  logic     [   31:5] excl_addr;
  logic     [    1:0] excl_xmask;
  logic               excl_ok;
  logic               excl_win;
  logic               wr_clr_valid;
  logic     [   31:5] wr_clr_addr;
  logic               set_valid;
  logic     [IdW-1:0] set_id;
  logic     [   31:5] set_addr;
  logic     [    1:0] set_xmask;

  ib_axi_slave_wr #(
      .Cfg      (Cfg),
      .aw_chan_t(aw_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .tcm_req_t(tcm_req_t)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_valid_i    (aw_valid_i),
      .aw_i          (aw_i),
      .aw_ready_o    (aw_ready_o),
      .w_valid_i     (w_valid_i),
      .w_i           (w_i),
      .w_ready_o     (w_ready_o),
      .b_valid_o     (b_valid_o),
      .b_o           (b_o),
      .b_ready_i     (b_ready_i),
      .req_valid_o   (wr_valid),
      .req_dtcm_o    (wr_dtcm),
      .req_o         (wr_req),
      .gnt_i         (wr_gnt),
      .itcm_wr_err_i (itcm_wr_err_i),
      .dtcm_wr_err_i (dtcm_wr_err_i),
      .excl_id_o     (excl_id),
      .excl_addr_o   (excl_addr),
      .excl_xmask_o  (excl_xmask),
      .excl_ok_i     (excl_ok),
      .excl_win_o    (excl_win),
      .clr_valid_o   (wr_clr_valid),
      .clr_addr_o    (wr_clr_addr),
      .core_wr_req_i (core_wr_req_i),
      .drain_req_i   (drain_req_i),
      .drain_gran_i  (drain_gran_i),
      .dma_wr_valid_o(dma_wr_valid_o),
      .dma_wr_o      (dma_wr_o)
  );

  ib_axi_slave_rd #(
      .Cfg      (Cfg),
      .ar_chan_t(ar_chan_t),
      .r_chan_t (r_chan_t),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ar_valid_i      (ar_valid_i),
      .ar_i            (ar_i),
      .ar_ready_o      (ar_ready_o),
      .r_valid_o       (r_valid_o),
      .r_o             (r_o),
      .r_ready_i       (r_ready_i),
      .req_valid_o     (rd_valid),
      .req_dtcm_o      (rd_dtcm),
      .req_o           (rd_req),
      .gnt_i           (rd_gnt),
      .itcm_rsp_valid_i(itcm_rsp_valid_i),
      .itcm_rsp_i      (itcm_rsp_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_rsp_i      (dtcm_rsp_i),
      .set_valid_o     (set_valid),
      .set_id_o        (set_id),
      .set_addr_o      (set_addr),
      .set_xmask_o     (set_xmask)
  );

  // ---------------------------------------------------------------------------------------------
  // Exclusive monitors: slave write beats clear in their grant cycle (the beats of the write path
  // are granted in order, so a later exclusive write's check sees them; an exclusive read set
  // after the grant reads the written data).
  // ---------------------------------------------------------------------------------------------
  ib_axi_excl_mon #(
      .Cfg   (Cfg),
      .NumClr(1),
      .NumCwr(NumCwr)
  ) u_excl_mon (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .set_valid_i    (set_valid),
      .set_id_i       (set_id),
      .set_addr_i     (set_addr),
      .set_xmask_i    (set_xmask),
      .chk_id_i       (excl_id),
      .chk_addr_i     (excl_addr),
      .chk_xmask_i    (excl_xmask),
      .chk_ok_o       (excl_ok),
      .clr_valid_i    (wr_clr_valid),
      .clr_addr_i     (wr_clr_addr),
      .core_wr_valid_i(core_wr_valid_i),
      .core_wr_addr_i (core_wr_addr_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Port sharing
  // ---------------------------------------------------------------------------------------------
  tcm_req_t                port_req                                               [NumPorts];

  logic     [NumPorts-1:0] wr_want;  // the write beat targets the port
  logic     [NumPorts-1:0] rd_want;
  logic     [NumPorts-1:0] sel_wr;  // the port carries the write beat
  logic     [NumPorts-1:0] port_valid;
  logic     [NumPorts-1:0] port_gnt;
  logic     [NumPorts-1:0] wr_first_q;  // on a conflict the write beat goes first

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wr_want[p]    = wr_valid && (wr_dtcm == 1'(p));
      rd_want[p]    = rd_valid && (rd_dtcm == 1'(p));
      sel_wr[p]     = wr_want[p] && (!rd_want[p] || wr_first_q[p]);
      port_valid[p] = wr_want[p] || rd_want[p];
      port_req[p]   = sel_wr[p] ? wr_req : rd_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_first_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (wr_want[p] && rd_want[p] && port_gnt[p]) begin
          wr_first_q[p] <= !wr_first_q[p];
        end
      end
    end
  end

  assign itcm_valid_o = port_valid[0];
  assign itcm_req_o   = port_req[0];
  assign dtcm_valid_o = port_valid[1];
  assign dtcm_req_o   = port_req[1];
  assign port_gnt     = {dtcm_gnt_i, itcm_gnt_i};
  assign wr_gnt       = |(sel_wr & port_gnt);
  assign rd_gnt       = |(rd_want & ~sel_wr & port_gnt);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < NumPorts; p++) begin : g_sva_port
    a_gnt_has_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_gnt[p] |-> port_valid[p])
    else $error("ib_axi_slave: port %0d granted without a request", p);
  end
  a_one_path_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt && rd_gnt |-> (wr_dtcm != rd_dtcm))
  else $error("ib_axi_slave: both paths granted on one port");

  // Independent response checks: bursts accepted against responses given (AXI ordering is in
  // order here, so a queue of the accepted read lengths gives RLAST).
  logic        [7:0] sva_ar_len  [$];
  int unsigned       sva_aw_open;
  int unsigned       sva_r_beat;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_ar_len.delete();
      sva_aw_open <= 0;
      sva_r_beat  <= 0;
    end else begin
      if (ar_valid_i && ar_ready_o) begin
        sva_ar_len.push_back(ar_i.len);
      end
      if (r_valid_o && r_ready_i) begin
        if (sva_ar_len.size() == 0) begin
          $error("ib_axi_slave: R beat without an outstanding read burst");
        end else if (r_o.last != (sva_r_beat == int'(sva_ar_len[0]))) begin
          $error("ib_axi_slave: RLAST not on the last beat of the burst");
        end
        if (sva_ar_len.size() != 0 && sva_r_beat == int'(sva_ar_len[0])) begin
          void'(sva_ar_len.pop_front());
          sva_r_beat <= 0;
        end else begin
          sva_r_beat <= sva_r_beat + 1;
        end
      end
      sva_aw_open <= sva_aw_open + ((aw_valid_i && aw_ready_o) ? 1 : 0)
                   - ((b_valid_o && b_ready_i) ? 1 : 0);
    end
  end
  a_b_has_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o |-> (sva_aw_open != 0))
  else $error("ib_axi_slave: B without an outstanding write burst");

  // Exclusive atomicity, by a model of its own: per monitor slot, the region an exclusive read
  // set and whether any write (a granted slave write beat, a granted core write) covered it
  // since that set. An exclusive write that wins its first beat's grant must find its ID's slot
  // set by its own ID for its region and no write since; and no core write to the region is
  // granted in the same cycle (it would be between the read and the write).
  localparam int unsigned SvaMon = Cfg.ExclMonitors;
  logic [SvaMon-1:0]          sva_set;
  logic [SvaMon-1:0]          sva_dirty;
  logic [SvaMon-1:0][IdW-1:0] sva_id;
  logic [SvaMon-1:0][   31:5] sva_gran;
  logic [SvaMon-1:0][    1:0] sva_xmask;
  logic                       sva_win_ok;

  function automatic logic sva_covers(logic [31:5] gran, logic [1:0] xmask, logic [31:5] a);
    return (gran[31:7] == a[31:7]) && (((gran[6:5] ^ a[6:5]) & ~xmask) == 2'b00);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_set   <= '0;
      sva_dirty <= '0;
    end else begin
      for (int unsigned m = 0; m < SvaMon; m++) begin
        logic hit;
        hit = wr_clr_valid && sva_covers(sva_gran[m], sva_xmask[m], wr_clr_addr);
        for (int unsigned k = 0; k < NumCwr; k++) begin
          hit = hit ||
              (core_wr_valid_i[k] && sva_covers(sva_gran[m], sva_xmask[m], core_wr_addr_i[k]));
        end
        if (set_valid && (int'(set_id) % SvaMon == int'(m))) begin
          sva_set[m]   <= 1'b1;
          sva_dirty[m] <= 1'b0;
          sva_id[m]    <= set_id;
          sva_gran[m]  <= set_addr;
          sva_xmask[m] <= set_xmask;
        end else if (hit) begin
          sva_dirty[m] <= 1'b1;
        end
      end
    end
  end

  logic sva_cwr_now;  // a core write to the checked region is granted in this cycle
  always_comb begin
    sva_cwr_now = 1'b0;
    for (int unsigned k = 0; k < NumCwr; k++) begin
      sva_cwr_now = sva_cwr_now ||
          (core_wr_valid_i[k] && sva_covers(excl_addr, excl_xmask, core_wr_addr_i[k]));
    end
  end

  always_comb begin
    int unsigned m;
    m = int'(excl_id) % SvaMon;
    sva_win_ok = sva_set[m] && !sva_dirty[m] && (sva_id[m] == excl_id) &&
                 (sva_gran[m] == excl_addr) && (sva_xmask[m] == excl_xmask) &&
                 !sva_cwr_now;
  end

  a_excl_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) excl_win |-> sva_win_ok)
  else $error("ib_axi_slave: exclusive write succeeded after a write to its region");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_slave
