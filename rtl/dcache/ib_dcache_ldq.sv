// ib_dcache_ldq: the pending read of the D-cache's lookup (one read granted and not yet
//   answered, and one read behind it) and the read answer.
// Function: a read in L1 that is not answered there becomes pending: waiting for a replay, for
//   its MSHR's fill buffer (answered once its word's beat has arrived) or for the uncached path;
//   a read granted while another is pending waits behind it and takes the pending register once
//   the first is answered. Reads are answered in order: the L1 answer, the fill-buffer word or
//   the uncached word.
// Latency: the fill-buffer answer the cycle after its beat reached the MSHR (registered terms
//   only), the uncached answer in the cycle of the path's done.
// Handshakes: none (registers of ib_dcache_ctrl's lookup pipeline).
module ib_dcache_ldq
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned Mshrs     = Cfg.DcacheMshrs,
    localparam int unsigned MsW       = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // The read in L1 and its decision
    input  logic                       l1_read_i,
    input  logic                       l1_read_behind_i,  // it waits behind the pending one
    input  logic     [     31:0]       l1_addr_i,
    input  logic                       l1_user_i,
    input  logic                       l1_lock_i,         // an LR
    input  logic                       ld_resolve_i,      // answered in L1
    input  logic                       ld_to_wait_i,
    input  logic                       ld_to_ms_i,
    input  logic                       ld_to_uc_i,
    input  logic     [  MsW-1:0]       rd_ms_idx_i,       // the MSHR it is bound to
    input  logic                       ld_replay_i,       // the pending read is looked up again
    input  logic                       l1_rsp_valid_i,
    input  mem_rsp_t                   l1_rsp_i,
    // Fill buffers and uncached path
    output logic     [      2:0]       ms_fb_word_o,      // word of the pending read
    input  logic     [Mshrs-1:0]       ms_fb_valid_i,
    input  logic     [Mshrs-1:0][31:0] ms_fb_data_i,
    input  logic     [Mshrs-1:0]       ms_fb_err_i,
    input  logic                       uc_rd_done_i,
    input  logic     [     31:0]       uc_rd_data_i,
    input  logic                       uc_rd_err_i,
    // Read answer
    output logic                       rd_rsp_valid_o,
    output mem_rsp_t                   rd_rsp_o,
    // Pending read state
    output logic                       ld_pend_o,
    output logic                       ld_wait_o,
    output logic                       ld_ms_o,
    output logic                       ld_uc_o,
    output logic     [     31:0]       ld_addr_o,
    output logic                       ld_user_o,
    output logic                       ld_lock_o,
    output logic                       ld2_o,             // a read waits behind it
    output logic                       ms_cw_o,           // answered from the fill buffer
    output logic                       uc_cw_o            // answered by the uncached path
);

  logic           ld_pend_q;
  logic           ld_wait_q;
  logic           ld_ms_q;
  logic [MsW-1:0] ld_ms_idx_q;
  logic           ld_uc_q;
  logic [   31:0] ld_addr_q;
  logic           ld_user_q;
  logic           ld_lock_q;
  logic           ld2_lock_q;
  logic           ld2_q;
  logic [   31:0] ld2_addr_q;
  logic           ld2_user_q;
  logic           ms_cw;
  logic           uc_cw;

  // A read bound to an MSHR (its miss, or a fill of its line) is answered from the fill buffer
  // once its word's beat has arrived: registered terms only, no path from the R channel.

  assign ms_cw        = ld_pend_q && ld_ms_q && ms_fb_valid_i[ld_ms_idx_q];
  assign uc_cw        = ld_pend_q && ld_uc_q && uc_rd_done_i;
  assign ms_fb_word_o = ld_addr_q[4:2];

  always_comb begin
    rd_rsp_valid_o = l1_rsp_valid_i;
    rd_rsp_o       = l1_rsp_i;
    if (ms_cw) begin
      rd_rsp_valid_o = 1'b1;
      rd_rsp_o       = '0;
      rd_rsp_o.rdata = {2{ms_fb_data_i[ld_ms_idx_q]}};
      rd_rsp_o.err   = ms_fb_err_i[ld_ms_idx_q];
    end else if (uc_cw) begin
      rd_rsp_valid_o = 1'b1;
      rd_rsp_o       = '0;
      rd_rsp_o.rdata = {2{uc_rd_data_i}};
      rd_rsp_o.err   = uc_rd_err_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_pend_q <= 1'b0;
      ld_wait_q <= 1'b0;
      ld_ms_q   <= 1'b0;
      ld_uc_q   <= 1'b0;
    end else begin
      if (ld_replay_i) ld_wait_q <= 1'b0;
      if (ms_cw || uc_cw) begin
        ld_pend_q <= 1'b0;
        ld_ms_q   <= 1'b0;
        ld_uc_q   <= 1'b0;
      end
      if (l1_read_i && !l1_read_behind_i) begin
        ld_pend_q <= !ld_resolve_i;
        ld_wait_q <= ld_to_wait_i;
        ld_ms_q   <= ld_to_ms_i;
        ld_uc_q   <= ld_to_uc_i;
      end
      // The read behind takes the pending register once the first one is answered.
      if (!ld_pend_q && ld2_q) begin
        ld_pend_q <= 1'b1;
        ld_wait_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld2_q <= 1'b0;
    end else begin
      if (l1_read_behind_i) ld2_q <= 1'b1;
      else if (!ld_pend_q) ld2_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_read_i && !l1_read_behind_i) begin
      ld_addr_q   <= l1_addr_i;
      ld_user_q   <= l1_user_i;
      ld_lock_q   <= l1_lock_i;
      ld_ms_idx_q <= rd_ms_idx_i;
    end else if (!ld_pend_q && ld2_q) begin
      ld_addr_q <= ld2_addr_q;
      ld_user_q <= ld2_user_q;
      ld_lock_q <= ld2_lock_q;
    end
    if (l1_read_behind_i) begin
      ld2_addr_q <= l1_addr_i;
      ld2_user_q <= l1_user_i;
      ld2_lock_q <= l1_lock_i;
    end
  end

  assign ld_pend_o = ld_pend_q;
  assign ld_wait_o = ld_wait_q;
  assign ld_ms_o   = ld_ms_q;
  assign ld_uc_o   = ld_uc_q;
  assign ld_addr_o = ld_addr_q;
  assign ld_user_o = ld_user_q;
  assign ld_lock_o = ld_lock_q;
  assign ld2_o     = ld2_q;
  assign ms_cw_o   = ms_cw;
  assign uc_cw_o   = uc_cw;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The fill buffer and the uncached path never answer one read at once.
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ms_cw && uc_cw));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_ldq
