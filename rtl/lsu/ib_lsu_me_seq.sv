// ib_lsu_me_seq: the ME sequences of the load-store unit and the LR/SC reservation.
// Function: the sequencer of device accesses and of AMOs and SCs on the DTCM (ib_lsu_seq), the
//   D-cache sequencer of AMOs and SCs on AXI memory, cache-block operations and the FENCE.I
//   clean (ib_lsu_dcseq), the LR/SC reservation with its DMA and eviction checks
//   (ib_lsu_resv), the choice between the two sequencers for the ME uop, the wait for older
//   stores, and the flag of a DMA write into the ME uop's granule.
// Latency: a sequence starts in ME when its uop is oldest and the older stores are done, and
//   completes in a later cycle (see the sub-modules); the results are combinational from
//   their registers.
// Handshakes: DTCM requests through ib_lsu_port (valid, grant, response one cycle later);
//   device valid/ready with a later response; D-cache sequences valid/gnt then done.
module ib_lsu_me_seq
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    parameter type     dev_rsp_t = ib_pkg::ib_dev_rsp_t,
    parameter type     dcs_req_t = ib_dcache_pkg::dcs_req_t,
    parameter type     dcs_rsp_t = ib_dcache_pkg::dcs_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // ME uop: the register, its uop is live, denied (PMP or trigger), oldest; flush and advance
    input  logic                      me_vld_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields the sequences use are read (of the DTCM answer: its data and error).
    input  ib_lsu_me_t                me_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      half_i,            // the access's 32-bit half of the word
    input  logic                      live_i,
    input  logic                      pmp_fault_i,
    input  logic                      oldest_i,
    input  logic                      flush_i,
    input  logic                      adv_i,
    input  logic                      ex_load_i,         // the ME register is loaded now
    // Older stores: the store buffer is empty; every drained store is performed
    input  logic                      sb_empty_i,
    input  logic                      dc_wr_idle_i,
    input  ib_priv_e                  data_priv_i,
    // Reservation: set from WB, clears
    input  logic                      resv_set_i,
    input  logic                      resv_set_ok_i,
    input  logic       [ResvTagW-1:0] wb_resv_tag_i,
    input  logic                      resv_clear_i,
    input  logic                      dma_wr_valid_i,
    input  ib_dma_wr_t                dma_wr_i,
    input  logic                      dc_evict_valid_i,
    input  logic       [        31:0] dc_evict_addr_i,
    input  logic                      dc_evict_set_i,
    input  logic                      dc_op_clear_i,
    // DTCM sequence requests (to ib_lsu_port) and the DTCM's grant and response
    output logic                      seq_dtcm_valid_o,
    output logic                      seq_dtcm_we_o,
    output logic                      seq_dtcm_lock_o,
    output logic       [IbTcmBeW-1:0] seq_dtcm_be_o,
    output logic       [  IbTcmW-1:0] seq_dtcm_wdata_o,
    output logic                      seq_dtcm_own_o,
    input  logic                      dtcm_gnt_i,
    input  logic                      dtcm_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rsp_t                  dtcm_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Device port
    output logic                      dev_valid_o,
    input  logic                      dev_ready_i,
    input  logic                      dev_rsp_valid_i,
    input  dev_rsp_t                  dev_rsp_i,
    // D-cache sequenced port
    output logic                      dcs_valid_o,
    output dcs_req_t                  dcs_req_o,
    input  logic                      dcs_gnt_i,
    input  logic                      dcs_done_i,
    input  dcs_rsp_t                  dcs_rsp_i,
    // Results for the uop in ME: its action is a D-cache sequence; the sequence of its
    // sequencer is done (the D-cache sequencer's alone), an unflushable state holds ME, read
    // data (device, AMO old word), AMO new word, bus error, SC failure, write performed
    output logic                      dc_o,
    output logic                      done_o,
    output logic                      dq_done_o,
    output logic                      busy_o,
    output logic       [        31:0] rdata_o,
    output logic       [        31:0] amo_new_o,
    output logic                      err_o,
    output logic                      sc_fail_o,
    output logic                      performed_o,
    output logic                      noint_o,           // no interrupt before the uop
    output logic                      dev_wait_o,        // event: waiting for a device
    // A DMA write or eviction hit the granule of the uop in ME (since it entered) or in WB
    output logic                      me_dma_hit_o,
    output logic                      wb_dma_hit_o
);

  logic                me_dma_hit_q;  // a DMA write hit the ME uop's granule (LR)

  logic                seq_dtcm_valid;
  logic                seq_dtcm_we;
  logic                seq_dtcm_lock;
  logic [IbTcmBeW-1:0] seq_dtcm_be;
  logic [  IbTcmW-1:0] seq_dtcm_wdata;
  logic                seq_dtcm_own;
  logic                seq_done;
  logic                seq_busy;
  logic [        31:0] seq_rdata;
  logic [        31:0] seq_amo_new;
  logic                seq_err;
  logic                seq_sc_fail;
  logic                seq_performed;
  logic                seq_sc_clear;
  logic                seq_dev_wait;
  logic                resv_sc_ok;
  logic                resv_sc_ok_early;  // ... without this cycle's DMA write
  logic                resv_sc_dma;  // this cycle's DMA write hits the reservation
  logic                resv_sc_ok_tcm;  // SC check without the D-cache eviction (DTCM SCs)
  logic                resv_me_dma_hit;
  logic                resv_wb_dma_hit;
  logic                resv_valid;
  // D-cache sequences: AMO and SC on AXI memory, cache-block operations, the FENCE.I clean.
  logic                me_dc;
  logic                dq_done;
  logic                dq_busy;
  logic [        31:0] dq_rdata;
  logic [        31:0] dq_amo_new;
  logic                dq_err;
  logic                dq_sc_fail;
  logic                dq_performed;
  logic                dq_sc_clear;
  logic                dq_cbo_start;  // a cache-block operation starts: clears its granule
  logic                seq_noint;
  logic                dq_noint;

  assign dq_cbo_start = dcs_valid_o && dcs_gnt_i && (me_i.kind == LSK_DCOP);

  assign me_dc = (((me_i.kind == LSK_AMO) || (me_i.kind == LSK_SC))
                  && (me_i.region == REGION_AXIMEM))
              || (me_i.kind == LSK_DCOP)
              || ((me_i.kind == LSK_FENCE) && (me_i.op == MEM_FENCE_I));

  // The older stores a sequence waits for (both sequencers). An AMO or SC, on the DTCM or on
  // the D-cache, starts once every store of the core is performed: the store buffer is empty
  // (a drained TCM store is written) and the D-cache holds no drained store (waiting for its
  // replay, or in an MSHR's overlay until the line is written unique) and owes no posted
  // uncached B (dc_wr_idle_i). So it becomes visible after every store before it (.rl is not
  // decoded). A device access, a cache-block operation and the FENCE.I clean start on the empty
  // store buffer: a device access is ordered behind a store the D-cache still holds only by a
  // FENCE before it; the cache holds a CBO behind an MSHR of its line and the FENCE.I clean
  // behind any active MSHR.
  logic me_stores_done;

  assign me_stores_done = sb_empty_i
                       && (dc_wr_idle_i || !((me_i.kind == LSK_AMO) || (me_i.kind == LSK_SC)));

  ib_lsu_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live_i && !me_dc && !pmp_fault_i),
      .kind_i          (me_i.kind),
      .oldest_i        (oldest_i),
      .stores_done_i   (me_stores_done),
      .flush_i         (flush_i),
      .adv_i           (adv_i),
      .half_i          (half_i),
      .amo_op_i        (me_i.amo_op),
      .src_i           (me_i.wdata),
      .sc_ok_i         (resv_sc_ok_tcm),
      .dtcm_valid_o    (seq_dtcm_valid),
      .dtcm_we_o       (seq_dtcm_we),
      .dtcm_lock_o     (seq_dtcm_lock),
      .dtcm_be_o       (seq_dtcm_be),
      .dtcm_wdata_o    (seq_dtcm_wdata),
      .dtcm_gnt_i      (dtcm_gnt_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_rdata_i    (dtcm_rsp_i.rdata),
      .dtcm_uncorr_i   (dtcm_rsp_i.uncorr),
      .dtcm_own_o      (seq_dtcm_own),
      .dev_valid_o     (dev_valid_o),
      .dev_ready_i     (dev_ready_i),
      .dev_rsp_valid_i (dev_rsp_valid_i),
      .dev_rdata_i     (dev_rsp_i.rdata),
      .dev_err_i       (dev_rsp_i.err),
      .done_o          (seq_done),
      .busy_o          (seq_busy),
      .rdata_o         (seq_rdata),
      .amo_new_o       (seq_amo_new),
      .err_o           (seq_err),
      .sc_fail_o       (seq_sc_fail),
      .performed_o     (seq_performed),
      .sc_clear_o      (seq_sc_clear),
      .dev_wait_o      (seq_dev_wait),
      .noint_o         (seq_noint)
  );

  ib_lsu_resv #(
      .Cfg(Cfg)
  ) u_resv (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (resv_set_i),
      .set_ok_i      (resv_set_ok_i),
      .set_tag_i     (wb_resv_tag_i),
      .sc_clear_i    (seq_sc_clear || dq_sc_clear),
      .trap_clear_i  (resv_clear_i),
      .dma_wr_valid_i(dma_wr_valid_i),
      .dma_tag_i     (dma_wr_i.addr[31-:ResvTagW]),
      .sc_tag_i      (me_i.addr[31-:ResvTagW]),
      .sc_ok_o       (resv_sc_ok),
      .sc_ok_early_o (resv_sc_ok_early),
      .sc_dma_o      (resv_sc_dma),
      .sc_ok_tcm_o   (resv_sc_ok_tcm),
      .me_tag_i      (me_i.addr[31-:ResvTagW]),
      .me_dma_hit_o  (resv_me_dma_hit),
      .wb_tag_i      (wb_resv_tag_i),
      .wb_dma_hit_o  (resv_wb_dma_hit),
      .valid_o       (resv_valid),
      .evict_valid_i (dc_evict_valid_i),
      .evict_tag_i   (dc_evict_addr_i[31-:ResvTagW]),
      .evict_set_i   (dc_evict_set_i),
      .cbo_clear_i   (dq_cbo_start),
      .dcop_clear_i  (dc_op_clear_i)
  );

  ib_lsu_dcseq #(
      .Cfg(Cfg)
  ) u_dcseq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live_i       (live_i && !pmp_fault_i),
      .dc_i         (me_dc),
      .op_i         (me_i.cbo_flush ? MEM_CBO_FLUSH : me_i.op),
      .oldest_i     (oldest_i),
      .stores_done_i(me_stores_done),
      .flush_i      (flush_i),
      .adv_i        (adv_i),
      .addr_i       (me_i.addr),
      .amo_op_i     (me_i.amo_op),
      .src_i        (me_i.wdata),
      .sc_ok_i      (resv_sc_ok),
      .sc_ok_early_i(resv_sc_ok_early),
      .sc_dma_i     (resv_sc_dma),
      .dcs_valid_o  (dcs_valid_o),
      .dcs_req_o    (dcs_req_o),
      .dcs_gnt_i    (dcs_gnt_i),
      .dcs_done_i   (dcs_done_i),
      .dcs_rsp_i    (dcs_rsp_i),
      .done_o       (dq_done),
      .busy_o       (dq_busy),
      .rdata_o      (dq_rdata),
      .amo_new_o    (dq_amo_new),
      .err_o        (dq_err),
      .sc_fail_o    (dq_sc_fail),
      .performed_o  (dq_performed),
      .sc_clear_o   (dq_sc_clear),
      .user_i       (data_priv_i == PRIV_U),
      .noint_o      (dq_noint)
  );

  // DMA writes into the granule of the uop in ME (used by LR).
  logic me_dma_hit_d;

  always_comb begin
    me_dma_hit_d = me_dma_hit_q;
    if (ex_load_i) me_dma_hit_d = 1'b0;
    else if (me_vld_i && resv_me_dma_hit) me_dma_hit_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_dma_hit_q <= 1'b0;
    end else begin
      me_dma_hit_q <= me_dma_hit_d;
    end
  end


  assign seq_dtcm_valid_o = seq_dtcm_valid;
  assign seq_dtcm_we_o    = seq_dtcm_we;
  assign seq_dtcm_lock_o  = seq_dtcm_lock;
  assign seq_dtcm_be_o    = seq_dtcm_be;
  assign seq_dtcm_wdata_o = seq_dtcm_wdata;
  assign seq_dtcm_own_o   = seq_dtcm_own;
  assign dc_o             = me_dc;
  assign done_o           = me_dc ? dq_done : seq_done;
  assign dq_done_o        = dq_done;
  assign busy_o           = seq_busy || dq_busy;
  assign rdata_o          = me_dc ? dq_rdata : seq_rdata;
  assign amo_new_o        = me_dc ? dq_amo_new : seq_amo_new;
  assign err_o            = me_dc ? dq_err : seq_err;
  assign sc_fail_o        = me_dc ? dq_sc_fail : seq_sc_fail;
  assign performed_o      = me_dc ? dq_performed : seq_performed;
  assign noint_o          = seq_noint || dq_noint;
  assign dev_wait_o       = seq_dev_wait;
  assign me_dma_hit_o     = me_dma_hit_q || resv_me_dma_hit;
  assign wb_dma_hit_o     = resv_wb_dma_hit;

  // An evicted line is named by its address; the offset in the line is zero.
  logic unused_evict_offset;
  assign unused_evict_offset = ^dc_evict_addr_i[ResvGranuleLog2-1:0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Every SC clears the reservation.
  a_sc_clears_resv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_sc_clear |=> !resv_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_me_seq
