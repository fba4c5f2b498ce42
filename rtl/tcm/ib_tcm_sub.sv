// ib_tcm_sub: the TCM subsystem of the core complex: ITCM and DTCM controllers with their banks
// and RAMs, the AXI4 slave port into both, the two background scrubbers and the TCM
// configuration page (core-local page LPAGE_TCM).
// Latency: that of the units (chapter "TCM controller and AXI4 slave port"): a TCM read granted
//   in t answers in t+1; AXI slave ready, B and R from registers; the page answers in the cycle
//   of its request (combinational read from registers).
// Handshakes: valid/gnt per TCM requester port (the grants are combinational from the requests of
//   the same cycle and registered bank state), AXI4 valid/ready on the slave channels; the slave
//   is closed (no ready, requests ignored) in the first cycle after reset.
// Combinational paths from inputs to outputs: the TCM grants from the requests (fetch, data,
//   drain) and the page response from its request; none from an AXI input to an AXI output.
module ib_tcm_sub
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     ax_chan_t = ib_axi_slave_pkg::ax_chan_t,
    parameter type     w_chan_t  = ib_axi_slave_pkg::w_chan_t,
    parameter type     b_chan_t  = ib_axi_slave_pkg::b_chan_t,
    parameter type     r_chan_t  = ib_axi_slave_pkg::r_chan_t,
    parameter type     tcm_req_t = ib_tcm_req_t,
    parameter type     mem_rsp_t = ib_mem_rsp_t
) (
    // Clock and reset (core domain)
    input  logic                             clk_i,               // clock
    input  logic                             rst_ni,              // asynchronous reset
    // Instruction fetch (ITCM core port A), with the double-width read
    input  logic                             fetch_valid_i,       // request
    input  tcm_req_t                         fetch_req_i,         // read of a 64-bit block
    input  logic                             fetch_dbl_i,         // also the next block
    output logic                             fetch_gnt_o,         // granted
    output logic                             fetch_dbl_gnt_o,     // next block read too
    output logic                             fetch_rsp_valid_o,   // answer (t+1)
    output mem_rsp_t                         fetch_rsp_o,         // the block
    output mem_rsp_t                         fetch_rsp_hi_o,      // the next block
    // LSU ITCM data port (ITCM core port B)
    input  logic                             itcm_d_valid_i,      // request
    input  tcm_req_t                         itcm_d_req_i,        // request payload
    output logic                             itcm_d_gnt_o,        // granted
    output logic                             itcm_d_rsp_valid_o,  // answer (t+1)
    output mem_rsp_t                         itcm_d_rsp_o,        // corrected data, flags
    input  logic                             itcm_d_drop_i,       // last read dropped
    output logic                             itcm_d_stale_o,      // last read's word written
    // LSU DTCM data port (DTCM core port A)
    input  logic                             dtcm_d_valid_i,      // request
    input  tcm_req_t                         dtcm_d_req_i,        // request payload
    output logic                             dtcm_d_gnt_o,        // granted
    output logic                             dtcm_d_rsp_valid_o,  // answer (t+1)
    output mem_rsp_t                         dtcm_d_rsp_o,        // corrected data, flags
    input  logic                             dtcm_d_drop_i,       // last read dropped
    output logic                             dtcm_d_stale_o,      // last read's word written
    // Store-buffer drain, routed by address by the complex
    input  logic                             itcm_drain_valid_i,  // drain into the ITCM
    input  logic                             dtcm_drain_valid_i,  // drain into the DTCM
    input  tcm_req_t                         drain_req_i,         // the write
    output logic                             itcm_drain_gnt_o,    // granted by the ITCM
    output logic                             dtcm_drain_gnt_o,    // granted by the DTCM
    // AXI4 slave into ITCM and DTCM
    input  logic                             aw_valid_i,          // write address
    input  ax_chan_t                         aw_i,
    output logic                             aw_ready_o,
    input  logic                             w_valid_i,           // write data
    input  w_chan_t                          w_i,
    output logic                             w_ready_o,
    output logic                             b_valid_o,           // write response
    output b_chan_t                          b_o,
    input  logic                             b_ready_i,
    input  logic                             ar_valid_i,          // read address
    input  ax_chan_t                         ar_i,
    output logic                             ar_ready_o,
    output logic                             r_valid_o,           // read data
    output r_chan_t                          r_o,
    input  logic                             r_ready_i,
    output logic                             dma_wr_valid_o,      // a beat reached a word
    output ib_dma_wr_t                       dma_wr_o,            // its word address
    // TCM configuration page
    input  logic                             reg_valid_i,         // page selected
    input  ib_reg_req_t                      reg_req_i,           // register access
    output ib_reg_rsp_t                      reg_rsp_o,           // its answer
    // Error events (one port per bank and half) and error injection (fault collector)
    output logic          [IbErrTcmDets-1:0] itcm_err_valid_o,    // ITCM event (registered)
    output ib_err_event_t [IbErrTcmDets-1:0] itcm_err_o,
    output logic          [IbErrTcmDets-1:0] dtcm_err_valid_o,    // DTCM event (registered)
    output ib_err_event_t [IbErrTcmDets-1:0] dtcm_err_o,
    input  logic                             itcm_inject_arm_i,   // ITCM injection armed
    input  logic                             dtcm_inject_arm_i,   // DTCM injection armed
    input  logic          [  IbEccWordW-1:0] inject_mask_i,       // bits flipped
    output logic                             itcm_inject_done_o,  // ITCM flip applied
    output logic                             dtcm_inject_done_o   // DTCM flip applied
);

  localparam int unsigned ScrubItcm = 0;
  localparam int unsigned ScrubDtcm = 1;
  localparam int unsigned Scrubs = ib_tcm_pkg::IbScrubTcms;
  localparam int unsigned IntW = ib_tcm_pkg::IbScrubIntW;

  if (Scrubs != 2) begin : g_scrub_err
    $error("ib_tcm_sub: one scrubber per TCM (IbScrubTcms = 2)");
  end

  // ---------------------------------------------------------------------------------------------
  // AXI4 slave port. The port is closed (no ready, requests ignored) until the core-domain reset
  // has been released: rst_ni reaches the slave two cycles late through the reset synchronizer,
  // and an AXI master may start as soon as it sees its own reset released.
  // ---------------------------------------------------------------------------------------------
  logic     en_q;
  logic     sl_aw_ready;
  logic     sl_w_ready;
  logic     sl_ar_ready;
  logic     sl_itcm_valid;
  tcm_req_t sl_itcm_req;
  logic     sl_itcm_gnt;
  logic     sl_itcm_rsp_valid;
  mem_rsp_t sl_itcm_rsp;
  logic     sl_itcm_wr_err;
  logic     sl_dtcm_valid;
  tcm_req_t sl_dtcm_req;
  logic     sl_dtcm_gnt;
  logic     sl_dtcm_rsp_valid;
  mem_rsp_t sl_dtcm_rsp;
  logic     sl_dtcm_wr_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else begin
      en_q <= 1'b1;
    end
  end

  assign aw_ready_o = sl_aw_ready && en_q;
  assign w_ready_o  = sl_w_ready && en_q;
  assign ar_ready_o = sl_ar_ready && en_q;

  // Core writes granted into either TCM, for the slave's exclusive monitors (registered there):
  // the DTCM data port, the ITCM data port and the store-buffer drain (one TCM at a time).
  logic [2:0]       core_wr_valid;
  logic [2:0][31:5] core_wr_addr;
  assign core_wr_valid[0] = dtcm_d_valid_i && dtcm_d_gnt_o && dtcm_d_req_i.we;
  assign core_wr_addr[0] = dtcm_d_req_i.addr[31:5];
  assign core_wr_valid[1] = itcm_d_valid_i && itcm_d_gnt_o && itcm_d_req_i.we;
  assign core_wr_addr[1] = itcm_d_req_i.addr[31:5];
  assign core_wr_valid[2] = (itcm_drain_valid_i && itcm_drain_gnt_o) ||
      (dtcm_drain_valid_i && dtcm_drain_gnt_o);
  assign core_wr_addr[2] = drain_req_i.addr[31:5];

  ib_axi_slave #(
      .Cfg      (Cfg),
      .aw_chan_t(ax_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ax_chan_t),
      .r_chan_t (r_chan_t),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_axi_slave (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .aw_valid_i      (aw_valid_i && en_q),
      .aw_i            (aw_i),
      .aw_ready_o      (sl_aw_ready),
      .w_valid_i       (w_valid_i && en_q),
      .w_i             (w_i),
      .w_ready_o       (sl_w_ready),
      .b_valid_o       (b_valid_o),
      .b_o             (b_o),
      .b_ready_i       (b_ready_i),
      .ar_valid_i      (ar_valid_i && en_q),
      .ar_i            (ar_i),
      .ar_ready_o      (sl_ar_ready),
      .r_valid_o       (r_valid_o),
      .r_o             (r_o),
      .r_ready_i       (r_ready_i),
      .itcm_valid_o    (sl_itcm_valid),
      .itcm_req_o      (sl_itcm_req),
      .itcm_gnt_i      (sl_itcm_gnt),
      .itcm_rsp_valid_i(sl_itcm_rsp_valid),
      .itcm_rsp_i      (sl_itcm_rsp),
      .dtcm_valid_o    (sl_dtcm_valid),
      .dtcm_req_o      (sl_dtcm_req),
      .dtcm_gnt_i      (sl_dtcm_gnt),
      .dtcm_rsp_valid_i(sl_dtcm_rsp_valid),
      .dtcm_rsp_i      (sl_dtcm_rsp),
      .itcm_wr_err_i   (sl_itcm_wr_err),
      .dtcm_wr_err_i   (sl_dtcm_wr_err),
      .core_wr_valid_i (core_wr_valid),
      .core_wr_addr_i  (core_wr_addr),
      .core_wr_req_i   ({dtcm_d_req_i.we, itcm_d_req_i.we}),
      .drain_req_i     ({dtcm_drain_valid_i, itcm_drain_valid_i}),
      .drain_gran_i    (drain_req_i.addr[31:5]),
      .dma_wr_valid_o  (dma_wr_valid_o),
      .dma_wr_o        (dma_wr_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Configuration page and scrubbers
  // ---------------------------------------------------------------------------------------------
  logic     [       7:0]           tcm_starve_limit;
  logic     [       7:0]           scrub_starve_limit;
  logic     [Scrubs-1:0]           scrub_en;
  logic     [Scrubs-1:0][IntW-1:0] scrub_interval;
  logic     [Scrubs-1:0][    31:0] scrub_word;
  logic     [Scrubs-1:0]           scrub_cnt_word;
  logic     [Scrubs-1:0]           scrub_cnt_corr;
  logic     [Scrubs-1:0]           scrub_cnt_uncorr;
  logic     [Scrubs-1:0]           scrub_cnt_pass;
  logic     [Scrubs-1:0]           scrub_valid;
  tcm_req_t [Scrubs-1:0]           scrub_req;
  logic     [Scrubs-1:0]           scrub_gnt;
  logic     [Scrubs-1:0]           scrub_rsp_valid;
  mem_rsp_t [Scrubs-1:0]           scrub_rsp;

  ib_tcm_regs #(
      .Cfg(Cfg)
  ) u_tcm_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .reg_valid_i     (reg_valid_i),
      .reg_req_i       (reg_req_i),
      .reg_rsp_o       (reg_rsp_o),
      .starve_limit_o  (tcm_starve_limit),
      .scrub_starve_o  (scrub_starve_limit),
      .scrub_en_o      (scrub_en),
      .scrub_interval_o(scrub_interval),
      .scrub_word_i    (scrub_word),
      .cnt_word_i      (scrub_cnt_word),
      .cnt_corr_i      (scrub_cnt_corr),
      .cnt_uncorr_i    (scrub_cnt_uncorr),
      .cnt_pass_i      (scrub_cnt_pass)
  );

  // One scrubber per TCM (index ScrubItcm, ScrubDtcm), on the scrub port of its controller.
  for (genvar t = 0; t < Scrubs; t++) begin : g_scrub
    ib_tcm_scrub #(
        .Cfg      (Cfg),
        .SizeBytes((t == ScrubItcm) ? Cfg.ItcmBytes : Cfg.DtcmBytes),
        .BaseAddr ((t == ScrubItcm) ? Cfg.ItcmBase : Cfg.DtcmBase),
        .tcm_req_t(tcm_req_t),
        .mem_rsp_t(mem_rsp_t)
    ) u_scrub (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .en_i             (scrub_en[t]),
        .interval_i       (scrub_interval[t]),
        .scrub_valid_o    (scrub_valid[t]),
        .scrub_req_o      (scrub_req[t]),
        .scrub_gnt_i      (scrub_gnt[t]),
        .scrub_rsp_valid_i(scrub_rsp_valid[t]),
        .scrub_rsp_i      (scrub_rsp[t]),
        .word_o           (scrub_word[t]),
        .cnt_word_o       (scrub_cnt_word[t]),
        .cnt_corr_o       (scrub_cnt_corr[t]),
        .cnt_uncorr_o     (scrub_cnt_uncorr[t]),
        .cnt_pass_o       (scrub_cnt_pass[t])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // ITCM (fetch on port A, LSU loads on port B) and DTCM (LSU on port A, port B unused)
  // ---------------------------------------------------------------------------------------------
  ib_tcm_ctrl #(
      .Cfg       (Cfg),
      .SizeBytes (Cfg.ItcmBytes),
      .BaseAddr  (Cfg.ItcmBase),
      .ErrSrc    (ESRC_ITCM),
      .CoreAFetch(1'b1),
      .tcm_req_t (tcm_req_t),
      .mem_rsp_t (mem_rsp_t)
  ) u_itcm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_a_valid_i    (fetch_valid_i),
      .core_a_req_i      (fetch_req_i),
      .core_a_gnt_o      (fetch_gnt_o),
      .core_a_rsp_valid_o(fetch_rsp_valid_o),
      .core_a_rsp_o      (fetch_rsp_o),
      .core_b_valid_i    (itcm_d_valid_i),
      .core_b_req_i      (itcm_d_req_i),
      .core_b_gnt_o      (itcm_d_gnt_o),
      .core_b_rsp_valid_o(itcm_d_rsp_valid_o),
      .core_b_rsp_o      (itcm_d_rsp_o),
      .drain_valid_i     (itcm_drain_valid_i),
      .drain_req_i       (drain_req_i),
      .drain_gnt_o       (itcm_drain_gnt_o),
      .axi_valid_i       (sl_itcm_valid),
      .axi_req_i         (sl_itcm_req),
      .axi_gnt_o         (sl_itcm_gnt),
      .axi_rsp_valid_o   (sl_itcm_rsp_valid),
      .axi_rsp_o         (sl_itcm_rsp),
      .axi_wr_err_o      (sl_itcm_wr_err),
      .scrub_valid_i     (scrub_valid[ScrubItcm]),
      .scrub_req_i       (scrub_req[ScrubItcm]),
      .scrub_gnt_o       (scrub_gnt[ScrubItcm]),
      .scrub_rsp_valid_o (scrub_rsp_valid[ScrubItcm]),
      .scrub_rsp_o       (scrub_rsp[ScrubItcm]),
      .starve_limit_i    (tcm_starve_limit),
      .scrub_limit_i     (scrub_starve_limit),
      .err_valid_o       (itcm_err_valid_o),
      .err_o             (itcm_err_o),
      .inject_arm_i      (itcm_inject_arm_i),
      .inject_mask_i     (inject_mask_i),
      .inject_done_o     (itcm_inject_done_o),
      .core_a_dbl_i      (fetch_dbl_i),
      .core_a_dbl_gnt_o  (fetch_dbl_gnt_o),
      .core_a_rsp_hi_o   (fetch_rsp_hi_o),
      .data_drop_i       (itcm_d_drop_i),
      .data_stale_o      (itcm_d_stale_o)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  ib_tcm_ctrl #(
      .Cfg      (Cfg),
      .SizeBytes(Cfg.DtcmBytes),
      .BaseAddr (Cfg.DtcmBase),
      .ErrSrc   (ESRC_DTCM),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t)
  ) u_dtcm (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_a_valid_i    (dtcm_d_valid_i),
      .core_a_req_i      (dtcm_d_req_i),
      .core_a_gnt_o      (dtcm_d_gnt_o),
      .core_a_rsp_valid_o(dtcm_d_rsp_valid_o),
      .core_a_rsp_o      (dtcm_d_rsp_o),
      .core_b_valid_i    (1'b0),
      .core_b_req_i      ('0),
      .core_b_gnt_o      (),
      .core_b_rsp_valid_o(),
      .core_b_rsp_o      (),
      .drain_valid_i     (dtcm_drain_valid_i),
      .drain_req_i       (drain_req_i),
      .drain_gnt_o       (dtcm_drain_gnt_o),
      .axi_valid_i       (sl_dtcm_valid),
      .axi_req_i         (sl_dtcm_req),
      .axi_gnt_o         (sl_dtcm_gnt),
      .axi_rsp_valid_o   (sl_dtcm_rsp_valid),
      .axi_rsp_o         (sl_dtcm_rsp),
      .axi_wr_err_o      (sl_dtcm_wr_err),
      .scrub_valid_i     (scrub_valid[ScrubDtcm]),
      .scrub_req_i       (scrub_req[ScrubDtcm]),
      .scrub_gnt_o       (scrub_gnt[ScrubDtcm]),
      .scrub_rsp_valid_o (scrub_rsp_valid[ScrubDtcm]),
      .scrub_rsp_o       (scrub_rsp[ScrubDtcm]),
      .starve_limit_i    (tcm_starve_limit),
      .scrub_limit_i     (scrub_starve_limit),
      .err_valid_o       (dtcm_err_valid_o),
      .err_o             (dtcm_err_o),
      .inject_arm_i      (dtcm_inject_arm_i),
      .inject_mask_i     (inject_mask_i),
      .inject_done_o     (dtcm_inject_done_o),
      .core_a_dbl_i      (1'b0),
      .core_a_dbl_gnt_o  (),
      .core_a_rsp_hi_o   (),
      .data_drop_i       (dtcm_d_drop_i),
      .data_stale_o      (dtcm_d_stale_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A drain write goes to one TCM at most.
  a_drain_one_tcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(itcm_drain_valid_i && dtcm_drain_valid_i));
  // The slave port stays closed in the first cycle after reset.
  a_closed_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !en_q |-> !aw_ready_o && !w_ready_o && !ar_ready_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_sub
