// ib_lsu_seq_formal: proof harness of ib_lsu_seq for SymbiYosys, every input free (the uop in
// ME, flushes, advances, DTCM grants and responses, device ready and responses). The reference
// is the meaning of the sequencer's performed_o as its header states it (a device access, an
// AMO or an SC write done): the flag rises only in the cycle after the device request was taken
// (valid and ready) or a locked read or a write was granted on the DTCM port; and the device
// handshake of the header: valid held until ready, one request outstanding; and the rule of
// the no-interrupt flag (an interrupt taken while noint_o is low flushes the uop in the next
// cycle): no access is granted while the flag is low unless the uop is the oldest (no interrupt
// is then requested), and the flag is high in the cycle after a grant of the locked read or a
// write, or a device take, unless that cycle or the grant's was a flush. Assumed as the core
// does it: a flush of the uop only in the cycle after one in which noint_o and oldest_i were
// low (commit took an interrupt, which is requested only while oldest_i is low). Properties (one
// expression each, over the previous cycle's handshake seen by this harness):
//   p_performed: performed_o rises only after a take or a grant;
//   p_dev_held: dev_valid_o without dev_ready_i is followed by dev_valid_o;
//   p_grant_noint: a take or grant with noint_o low comes only with oldest_i;
//   p_after_grant: noint_o is high in the cycle after a take or grant outside flush cycles.
module ib_lsu_seq_formal
  import ib_pkg::*;
  import ib_lsu_pkg::*;
(
    input logic                clk_i,             // clock
    input logic                rst_ni,            // reset (the first cycle is in reset)
    input logic                live_i,            // free inputs
    input ib_lsu_kind_e        kind_i,
    input logic                oldest_i,
    input logic                stores_done_i,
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
  logic noint;
  logic took;
  logic flush_q;  // flush_i of the previous cycle
  logic noint_q = 1'b0;  // noint_o of the previous cycle
  logic oldest_q = 1'b0;  // oldest_i of the previous cycle

  ib_lsu_seq #(
      .Cfg(IbCfgFtl)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (live_i),
      .kind_i          (kind_i),
      .oldest_i        (oldest_i),
      .stores_done_i   (stores_done_i),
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
      .noint_o         (noint)
  );

  assign took = (dev_valid && dev_ready_i) || (dtcm_valid && dtcm_gnt_i && (dtcm_lock || dtcm_we));

  always_ff @(posedge clk_i) begin
    started    <= 1'b1;
    perf_q     <= performed;
    took_q     <= rst_ni && took;
    dev_wait_q <= rst_ni && dev_valid && !dev_ready_i;
    flush_q    <= flush_i;
    noint_q    <= rst_ni && noint;
    oldest_q   <= rst_ni && oldest_i;
  end

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);
  a_flush_after_int :
  assume property (@(posedge clk_i) !flush_i || (!noint_q && !oldest_q));

  p_performed :
  assert property (@(posedge clk_i) !rst_ni || !started || !performed || perf_q || took_q);
  p_dev_held :
  assert property (@(posedge clk_i) !rst_ni || !dev_wait_q || dev_valid);
  p_grant_noint :
  assert property (@(posedge clk_i) !rst_ni || !started || !took || noint || oldest_i);
  p_after_grant :
  assert property (@(posedge clk_i) !rst_ni || !started || !took_q || flush_q || noint);

endmodule : ib_lsu_seq_formal
