// ib_dcache_ncpath: the non-cacheable side of the D-side L1: the routing of the sequenced port
//   (an SC or AMO to non-cacheable AXI memory is an exclusive access of the uncached path, the
//   rest go to the cache), the LR flags of the cache's reads in flight, and the uncached and
//   device path (ib_dcache_uc).
// Function: an exclusive SC or AMO is taken once the cache holds no store (wr_idle_i: the last
//   drained store was written, or its uncached write answered); the LSU holds the request until
//   its grant, so the decision is stable. Every granted read is answered once, in order, and
//   the uncached path reads only for the read answered next, the oldest one: its LR flag is
//   the head of a four-entry queue.
// Latency: as ib_dcache_uc; the routing is combinational.
// Handshakes: sequenced port valid/gnt with a one-cycle done; device port valid/ready with a
//   one-cycle answer; memory-side requests valid/gnt, completions one-cycle pulses.
module ib_dcache_ncpath
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         dev_req_t = ib_pkg::ib_dev_req_t,
    parameter  type         dev_rsp_t = ib_pkg::ib_dev_rsp_t,
    localparam int unsigned AxiDw     = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw     = AxiDw / 8,
    localparam int unsigned DcsRspW   = $bits(dcs_rsp_t)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Cache enable, memory attribute regions, exclusive retry limit and failures
    input  logic                   dc_en_i,
    input  ib_pma_t                pma_i,
    input  logic     [        7:0] excl_retry_i,
    output logic                   excl_fail_o,
    // Sequenced port of the LSU, and the cache's: its request, grant, done and answer
    input  logic                   dcs_valid_i,
    input  dcs_req_t               dcs_req_i,
    output logic                   dcs_gnt_o,
    output logic                   dcs_done_o,
    output dcs_rsp_t               dcs_rsp_o,
    output logic                   c_dcs_valid_o,
    input  logic                   c_dcs_gnt_i,
    input  logic                   c_dcs_done_i,
    input  logic     [DcsRspW-1:0] c_dcs_rsp_i,      // dcs_rsp_t of the cache
    input  logic                   wr_idle_i,        // the cache holds no store
    // Reads of the cache's read port: granted (with their LR flag) and answered
    input  logic                   rd_push_i,
    input  logic                   rd_lock_i,
    input  logic                   rd_answer_i,
    // Uncached read and store of the lookup stage, and their answers
    input  logic                   uc_rd_i,
    input  logic                   uc_wr_i,
    input  logic     [       31:0] uc_addr_i,
    input  logic     [        7:0] uc_be_i,
    input  logic     [       63:0] uc_data_i,
    input  logic                   uc_user_i,
    output logic                   uc_idle_o,
    output logic                   uc_wr_owed_o,     // a posted store waits for its B
    output logic                   uc_rd_done_o,
    output logic     [       31:0] uc_rd_data_o,
    output logic                   uc_rd_err_o,
    // AXI device accesses from the device bridge; the path is asked for (device access or
    // exclusive access: the cache issues no uncached access then)
    input  logic                   dev_valid_i,
    input  dev_req_t               dev_req_i,
    output logic                   dev_ready_o,
    output logic                   dev_rsp_valid_o,
    output dev_rsp_t               dev_rsp_o,
    output logic                   busy_o,
    // Memory side: read and write requests, data, grants, completions, errors
    output logic                   ar_valid_o,
    output logic     [       31:0] ar_addr_o,
    output logic     [        2:0] ar_size_o,
    output logic     [        3:0] ar_cache_o,
    output logic                   ar_user_o,
    output logic                   ar_lock_o,
    input  logic                   ar_gnt_i,
    input  logic                   r_valid_i,
    input  logic     [  AxiDw-1:0] r_data_i,
    input  logic                   r_err_i,
    input  logic                   r_exok_i,
    output logic                   aw_valid_o,
    output logic     [       31:0] aw_addr_o,
    output logic     [        2:0] aw_size_o,
    output logic     [        3:0] aw_cache_o,
    output logic                   aw_user_o,
    output logic                   aw_lock_o,
    input  logic                   aw_gnt_i,
    output logic                   w_valid_o,
    output logic     [  AxiDw-1:0] w_data_o,
    output logic     [  AxiSw-1:0] w_strb_o,
    input  logic                   w_gnt_i,
    input  logic                   b_valid_i,
    input  logic                   b_err_i,
    input  logic                   b_exok_i,
    output logic                   err_o,
    output logic                   err_posted_o,
    output logic     [       31:0] err_addr_o,
    output logic                   xerr_o,
    output logic     [        1:0] xerr_synd_o
);

  // ---------------------------------------------------------------------------------------------
  // Routing of the sequenced port: an SC or AMO to non-cacheable AXI memory is an exclusive
  // access of the uncached path, taken once the cache holds no store (wr_idle_i: the last
  // drained store was written, or its uncached write answered); the rest go to the cache. The
  // request is held by the LSU until its grant, so the decision is stable.
  // ---------------------------------------------------------------------------------------------
  logic            dcs_nc;
  logic            dcs_nc_addr;
  logic            ex_valid;
  logic            ex_gnt;
  logic            ex_done;
  logic     [31:0] ex_rdata;
  logic            ex_err;
  logic            ex_sc_fail;
  logic            ex_again;
  dcs_rsp_t        ex_rsp;

  always_comb begin
    ex_rsp         = '0;
    ex_rsp.rdata   = ex_rdata;
    ex_rsp.err     = ex_err;
    ex_rsp.sc_fail = ex_sc_fail;
    ex_rsp.again   = ex_again;
  end

  assign dcs_nc_addr   = !dc_en_i || ib_pma_hit(pma_i, dcs_req_i.addr);
  assign dcs_nc        = ((dcs_req_i.op == DCS_AMO) || (dcs_req_i.op == DCS_SC)) && dcs_nc_addr;
  assign ex_valid      = dcs_valid_i && dcs_nc && wr_idle_i;
  assign dcs_gnt_o     = dcs_nc ? (ex_gnt && wr_idle_i) : c_dcs_gnt_i;
  assign dcs_done_o    = c_dcs_done_i || ex_done;
  assign dcs_rsp_o     = ex_done ? ex_rsp : dcs_rsp_t'(c_dcs_rsp_i);
  assign c_dcs_valid_o = dcs_valid_i && !dcs_nc;
  assign busy_o        = dev_valid_i || ex_valid;

  // LR flags of the granted reads, in order: every granted read is answered once, in order, and
  // the uncached path reads only for the read answered next, which is the oldest one here.
  logic       lr_head;
  logic       lr_valid;
  logic       lr_push_ready;
  logic [2:0] lr_count;
  logic       unused_lr_count;
  logic       uc_rd_excl;

  ib_fifo #(
      .Depth      (4),
      .T          (logic),
      .FallThrough(1'b0)
  ) u_lr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_push_i),
      .push_ready_o(lr_push_ready),
      .push_data_i (rd_lock_i),
      .pop_valid_o (lr_valid),
      .pop_ready_i (rd_answer_i),
      .pop_data_o  (lr_head),
      .count_o     (lr_count)
  );

  assign uc_rd_excl      = lr_valid && lr_head;
  assign unused_lr_count = ^lr_count;

  // ---------------------------------------------------------------------------------------------
  // Uncached and device path
  // ---------------------------------------------------------------------------------------------
  ib_dcache_uc #(
      .Cfg      (Cfg),
      .dev_req_t(dev_req_t),
      .dev_rsp_t(dev_rsp_t)
  ) u_uc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_i           (uc_rd_i),
      .rd_addr_i      (uc_addr_i),
      .rd_user_i      (uc_user_i),
      .rd_excl_i      (uc_rd_excl),
      .wr_i           (uc_wr_i),
      .wr_addr_i      (uc_addr_i),
      .wr_be_i        (uc_be_i),
      .wr_data_i      (uc_data_i),
      .wr_user_i      (uc_user_i),
      .idle_o         (uc_idle_o),
      .wr_owed_o      (uc_wr_owed_o),
      .rd_done_o      (uc_rd_done_o),
      .rd_data_o      (uc_rd_data_o),
      .rd_err_o       (uc_rd_err_o),
      .dev_valid_i    (dev_valid_i),
      .dev_req_i      (dev_req_i),
      .dev_ready_o    (dev_ready_o),
      .dev_rsp_valid_o(dev_rsp_valid_o),
      .dev_rsp_o      (dev_rsp_o),
      .ex_valid_i     (ex_valid),
      .ex_amo_i       (dcs_req_i.op == DCS_AMO),
      .ex_amo_op_i    (dcs_req_i.amo_op),
      .ex_addr_i      (dcs_req_i.addr),
      .ex_data_i      (dcs_req_i.wdata),
      .ex_user_i      (dcs_req_i.user),
      .retry_limit_i  (excl_retry_i),
      .ex_gnt_o       (ex_gnt),
      .ex_done_o      (ex_done),
      .ex_again_o     (ex_again),
      .ex_rdata_o     (ex_rdata),
      .ex_err_o       (ex_err),
      .ex_sc_fail_o   (ex_sc_fail),
      .ar_valid_o     (ar_valid_o),
      .ar_addr_o      (ar_addr_o),
      .ar_size_o      (ar_size_o),
      .ar_cache_o     (ar_cache_o),
      .ar_user_o      (ar_user_o),
      .ar_lock_o      (ar_lock_o),
      .ar_gnt_i       (ar_gnt_i),
      .r_valid_i      (r_valid_i),
      .r_data_i       (r_data_i),
      .r_err_i        (r_err_i),
      .r_exok_i       (r_exok_i),
      .aw_valid_o     (aw_valid_o),
      .aw_addr_o      (aw_addr_o),
      .aw_size_o      (aw_size_o),
      .aw_cache_o     (aw_cache_o),
      .aw_user_o      (aw_user_o),
      .aw_lock_o      (aw_lock_o),
      .aw_gnt_i       (aw_gnt_i),
      .w_valid_o      (w_valid_o),
      .w_data_o       (w_data_o),
      .w_strb_o       (w_strb_o),
      .w_gnt_i        (w_gnt_i),
      .b_valid_i      (b_valid_i),
      .b_err_i        (b_err_i),
      .b_exok_i       (b_exok_i),
      .err_o          (err_o),
      .err_posted_o   (err_posted_o),
      .err_addr_o     (err_addr_o),
      .xerr_o         (xerr_o),
      .xerr_synd_o    (xerr_synd_o),
      .excl_fail_o    (excl_fail_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The LR flag queue never overflows (the cache holds at most three reads) and answers only
  // granted reads.
  a_lr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_push_i |-> lr_push_ready);
  a_lr_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_answer_i |-> lr_valid);
  // An exclusive SC or AMO and the cache's sequenced operation never answer together.
  a_dcs_done_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(c_dcs_done_i && ex_done));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_ncpath
