// ib_lsu_seq_formal: proof harness of ib_lsu_seq for SymbiYosys, every input free (the uop in
// ME, flushes, advances, DTCM grants and responses, device ready and responses). The reference
// is the meaning of the sequencer's performed_o as its header states it (a device access, an
// AMO or an SC write done): the flag rises only in the cycle after the device request was taken
// (valid and ready) or a locked read or a write was granted on the DTCM port; and the device
// handshake of the header: valid held until ready, one request outstanding. Properties (one
// expression each, over the previous cycle's handshake seen by this harness):
//   p_performed: performed_o rises only after a take or a grant;
//   p_dev_held: dev_valid_o without dev_ready_i is followed by dev_valid_o.
module ib_lsu_seq_formal
  import ib_pkg::*;
  import ib_lsu_pkg::*;
(
    input logic                clk_i,             // clock
    input logic                rst_ni,            // reset (the first cycle is in reset)
    input logic                live_i,            // free inputs
    input ib_lsu_kind_e        kind_i,
    input logic                oldest_i,
    input logic                sb_empty_i,
    input logic                flush_i,
    input logic                adv_i,
    input logic                half_i,
    input ib_amo_op_e          amo_op_i,
    input logic         [31:0] src_i,
    input logic                sc_ok_i,
    input logic                dtcm_gnt_i,
    input logic                dtcm_rsp_valid_i,
    input logic         [63:0] dtcm_rdata_i,
    input logic         [ 1:0] dtcm_uncorr_i,
    input logic                dev_ready_i,
    input logic                dev_rsp_valid_i,
    input logic         [31:0] dev_rdata_i,
    input logic                dev_err_i
);

  logic dtcm_valid;
  logic dtcm_we;
  logic dtcm_lock;
  logic dev_valid;
  logic performed;
  logic started = 1'b0;  // set after the first clock edge
  logic perf_q;  // performed_o of the previous cycle
  logic took_q;  // a device take or a locked or writing DTCM grant in the previous cycle
  logic dev_wait_q;  // dev_valid_o without dev_ready_i in the previous cycle (out of reset)

  ib_lsu_seq #(
      .Cfg(IbCfgFtl)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live_i),
      .kind_i          (kind_i),
      .oldest_i        (oldest_i),
      .sb_empty_i      (sb_empty_i),
      .flush_i         (flush_i),
      .adv_i           (adv_i),
      .half_i          (half_i),
      .amo_op_i        (amo_op_i),
      .src_i           (src_i),
      .sc_ok_i         (sc_ok_i),
      .dtcm_valid_o    (dtcm_valid),
      .dtcm_we_o       (dtcm_we),
      .dtcm_lock_o     (dtcm_lock),
      .dtcm_be_o       (),
      .dtcm_wdata_o    (),
      .dtcm_gnt_i      (dtcm_gnt_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_rdata_i    (dtcm_rdata_i),
      .dtcm_uncorr_i   (dtcm_uncorr_i),
      .dtcm_own_o      (),
      .dev_valid_o     (dev_valid),
      .dev_ready_i     (dev_ready_i),
      .dev_rsp_valid_i (dev_rsp_valid_i),
      .dev_rdata_i     (dev_rdata_i),
      .dev_err_i       (dev_err_i),
      .done_o          (),
      .busy_o          (),
      .rdata_o         (),
      .amo_new_o       (),
      .err_o           (),
      .sc_fail_o       (),
      .performed_o     (performed),
      .sc_clear_o      (),
      .dev_wait_o      (),
      .noint_o         ()
  );

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    perf_q <= performed;
    took_q <= (dev_valid && dev_ready_i) || (dtcm_valid && dtcm_gnt_i && (dtcm_lock || dtcm_we));
    dev_wait_q <= rst_ni && dev_valid && !dev_ready_i;
  end

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  p_performed :
  assert property (@(posedge clk_i) !rst_ni || !started || !performed || perf_q || took_q);
  p_dev_held :
  assert property (@(posedge clk_i) !rst_ni || !dev_wait_q || dev_valid);

endmodule : ib_lsu_seq_formal
