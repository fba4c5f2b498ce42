// ib_common_lint_top: instantiates every common cell, in the configurations the design uses, so
// that lint and elaboration see all of them in one run (with all package constants in use).
// Not a test: it has no stimulus and no checks of its own.
module ib_common_lint_top (
    // Clocks and resets
    input  logic        clk_i,        // main clock
    input  logic        rst_ni,       // main reset
    input  logic        clk2_i,       // unrelated second clock
    input  logic        rst2_ni,      // reset of the second clock domain
    input  logic        test_mode_i,  // scan test mode
    // Stimulus
    input  logic        req_i,        // RAM request
    input  logic        we_i,         // RAM write
    input  logic [12:0] addr_i,       // RAM address
    input  logic [63:0] data_i,       // any data
    input  logic [ 7:0] vec_i,        // any control vector
    // Observed results
    output logic [63:0] data_o,       // XOR of all data results
    output logic [15:0] flags_o       // control results
);

  logic [38:0] ram_tcm_rdata;
  logic [63:0] ram_wide_rdata;
  logic [31:0] ram_small_rdata;
  logic [63:0] rf_big_rdata;
  logic [15:0] rf_small_rdata;
  logic [38:0] code;
  logic [31:0] dec_data;
  logic [ 6:0] syndrome;
  logic        single_err;
  logic        double_err;
  logic        parity;
  logic        fifo_push_ready;
  logic        fifo_pop_valid;
  logic [31:0] fifo_pop_data;
  logic [ 2:0] fifo_count;
  logic        fifo_ft_push_ready;
  logic        fifo_ft_pop_valid;
  logic [ 7:0] fifo_ft_pop_data;
  logic [ 0:0] fifo_ft_count;
  logic        spill_in_ready;
  logic        spill_out_valid;
  logic [63:0] spill_out_data;
  logic [ 4:0] gnt_rr;
  logic [ 3:0] gnt_prio;
  logic [ 5:0] lzc_cnt;
  logic        lzc_empty;
  logic [ 4:0] tzc_cnt;
  logic        tzc_empty;
  logic [ 1:0] sync_q;
  logic        rst_sync_n;
  logic        gated_clk;
  logic        pulse_dst;
  logic        hs_src_ready;
  logic        hs_dst_valid;
  logic [15:0] hs_dst_data;

  ib_ram_sp #(
      .Depth(8192),
      .Width(39)
  ) u_ram_tcm (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(data_i[38:0]),
      .rdata_o(ram_tcm_rdata)
  );

  ib_ram_sp #(
      .Depth(1024),
      .Width(64)
  ) u_ram_wide (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i[9:0]),
      .wdata_i(data_i),
      .rdata_o(ram_wide_rdata)
  );

  ib_ram_sp #(
      .Depth(48),
      .Width(32)
  ) u_ram_small (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i[5:0]),
      .wdata_i(data_i[31:0]),
      .rdata_o(ram_small_rdata)
  );

  ib_ram_1r1w #(
      .Depth(256),
      .Width(64)
  ) u_rf_big (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(addr_i[7:0]),
      .wdata_i(data_i),
      .re_i   (req_i),
      .raddr_i(addr_i[12:5]),
      .rdata_o(rf_big_rdata)
  );

  ib_ram_1r1w #(
      .Depth(16),
      .Width(16)
  ) u_rf_small (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(addr_i[3:0]),
      .wdata_i(data_i[15:0]),
      .re_i   (req_i),
      .raddr_i(addr_i[7:4]),
      .rdata_o(rf_small_rdata)
  );

  ib_secded_enc u_enc (
      .data_i(data_i[31:0]),
      .code_o(code)
  );

  ib_secded_dec u_dec (
      .code_i      (code ^ data_i[63:25]),
      .data_o      (dec_data),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  ib_parity #(
      .Width(21)
  ) u_parity (
      .data_i  (data_i[20:0]),
      .parity_o(parity)
  );

  ib_fifo #(
      .Depth(6),
      .T    (logic [31:0])
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (vec_i[0]),
      .push_valid_i(vec_i[1]),
      .push_ready_o(fifo_push_ready),
      .push_data_i (data_i[31:0]),
      .pop_valid_o (fifo_pop_valid),
      .pop_ready_i (vec_i[2]),
      .pop_data_o  (fifo_pop_data),
      .count_o     (fifo_count)
  );

  ib_fifo #(
      .Depth      (1),
      .T          (logic [7:0]),
      .FallThrough(1'b1)
  ) u_fifo_ft (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (vec_i[0]),
      .push_valid_i(vec_i[3]),
      .push_ready_o(fifo_ft_push_ready),
      .push_data_i (data_i[39:32]),
      .pop_valid_o (fifo_ft_pop_valid),
      .pop_ready_i (vec_i[4]),
      .pop_data_o  (fifo_ft_pop_data),
      .count_o     (fifo_ft_count)
  );

  ib_spill_reg #(
      .T(logic [63:0])
  ) u_spill (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (vec_i[0]),
      .in_valid_i (vec_i[5]),
      .in_ready_o (spill_in_ready),
      .in_data_i  (data_i),
      .out_valid_o(spill_out_valid),
      .out_ready_i(vec_i[6]),
      .out_data_o (spill_out_data)
  );

  ib_arb_rr #(
      .N(5)
  ) u_arb_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (vec_i[4:0]),
      .gnt_o    (gnt_rr),
      .advance_i(vec_i[7])
  );

  ib_arb_prio #(
      .N(4)
  ) u_arb_prio (
      .req_i(vec_i[3:0]),
      .gnt_o(gnt_prio)
  );

  ib_lzc #(
      .Width   (32),
      .Trailing(1'b0)
  ) u_lzc (
      .in_i   (data_i[31:0]),
      .cnt_o  (lzc_cnt),
      .empty_o(lzc_empty)
  );

  ib_lzc #(
      .Width   (13),
      .Trailing(1'b1)
  ) u_tzc (
      .in_i   (data_i[44:32]),
      .cnt_o  (tzc_cnt),
      .empty_o(tzc_empty)
  );

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b1),
      .Width     (2)
  ) u_sync (
      .clk_i (clk2_i),
      .rst_ni(rst2_ni),
      .d_i   (vec_i[1:0]),
      .q_o   (sync_q)
  );

  ib_rst_sync u_rst_sync (
      .clk_i      (clk2_i),
      .rst_ni     (rst2_ni),
      .test_mode_i(test_mode_i),
      .rst_no     (rst_sync_n)
  );

  ib_clock_gate u_clock_gate (
      .clk_i    (clk_i),
      .en_i     (vec_i[0]),
      .test_en_i(test_mode_i),
      .clk_o    (gated_clk)
  );

  ib_cdc_pulse u_cdc_pulse (
      .src_clk_i  (gated_clk),
      .src_rst_ni (rst_ni),
      .src_pulse_i(vec_i[2]),
      .dst_clk_i  (clk2_i),
      .dst_rst_ni (rst_sync_n),
      .dst_pulse_o(pulse_dst)
  );

  ib_cdc_handshake #(
      .T(logic [15:0])
  ) u_cdc_handshake (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(vec_i[3]),
      .src_ready_o(hs_src_ready),
      .src_data_i (data_i[15:0]),
      .dst_clk_i  (clk2_i),
      .dst_rst_ni (rst_sync_n),
      .dst_valid_o(hs_dst_valid),
      .dst_ready_i(vec_i[4]),
      .dst_data_o (hs_dst_data)
  );

  assign data_o = {25'd0, ram_tcm_rdata} ^ ram_wide_rdata ^ {32'd0, ram_small_rdata}
                ^ rf_big_rdata ^ {48'd0, rf_small_rdata} ^ {32'd0, dec_data}
                ^ {32'd0, fifo_pop_data} ^ {56'd0, fifo_ft_pop_data} ^ spill_out_data
                ^ {48'd0, hs_dst_data} ^ {57'd0, syndrome};

  assign flags_o = {
    single_err ^ double_err ^ parity,
    fifo_push_ready ^ fifo_pop_valid ^ (^fifo_count),
    fifo_ft_push_ready ^ fifo_ft_pop_valid ^ fifo_ft_count[0],
    spill_in_ready ^ spill_out_valid,
    ^gnt_rr,
    ^gnt_prio,
    (^lzc_cnt) ^ lzc_empty,
    (^tzc_cnt) ^ tzc_empty,
    sync_q,
    pulse_dst,
    hs_src_ready,
    hs_dst_valid,
    3'd0
  };

endmodule : ib_common_lint_top
