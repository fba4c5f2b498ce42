// ib_dcache_wbuf: the write-back buffer of the D-side L1: dc_wb_lines(Cfg) write-back lines, the
//   evict line (the Evict of a clean line leaving the cache) and the snoop line (a dirty line a
//   snoop takes, copied for the answer and never written back), one ib_dcache_wbb each.
// Function: loads a dirty line into the lowest idle write-back line, a clean line leaving the
//   cache into the evict line, a snoop's dirty line into the snoop line; selects the one line
//   that copies (the engine copies one line at a time: no line is loaded while another copies)
//   for the engine's row reads; gives the memory side the write-back lines' requests and the
//   evict line's Evict, and the snoop port the lines' data.
// Latency: as ib_dcache_wbb; the load steering and the copy select are combinational.
// Handshakes: a load is taken in its cycle (load_i only when the line can be loaded: full_o,
//   sl_free_o, el_free_o); memory-side requests valid/gnt, completions one-cycle pulses.
module ib_dcache_wbuf
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    localparam int unsigned WbN = dc_wb_lines(Cfg),
    localparam int unsigned NB = dc_wb_slots(Cfg),  // write-back, evict, snoop line
    localparam int unsigned EvL = WbN,  // the evict line
    localparam int unsigned SnL = NB - 1,  // the snoop line
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned BeatW = $clog2((DcLineBytes * 8) / AxiDw)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Load of a line leaving the cache (the lookup's write-back buffer load)
    input  logic                            load_i,
    input  logic [DcLineW-1:0]              load_line_i,
    input  logic [ IndexW-1:0]              load_index_i,
    input  logic [        1:0]              load_way_i,
    input  logic                            load_snp_i,     // into the snoop line
    input  logic                            load_ev_i,      // into the evict line
    // State of the lines: busy, no write-back line free, snoop and evict line free, the line
    // each holds and the set and way it was copied from
    output logic [     NB-1:0]              busy_o,
    output logic                            full_o,
    output logic                            sl_free_o,
    output logic                            el_free_o,
    output logic [     NB-1:0][DcLineW-1:0] line_o,
    output logic [     NB-1:0][ IndexW-1:0] index_o,
    output logic [     NB-1:0][        1:0] way_o,
    // The line that copies: its set, way and line, the ECC results of its copy; the engine's
    // rows of the copied way
    output logic                            copy_o,
    output logic [ IndexW-1:0]              copy_index_o,
    output logic [        1:0]              copy_way_o,
    output logic [DcLineW-1:0]              copy_line_o,
    output logic [        1:0]              ecc_single_o,
    output logic [        1:0]              ecc_double_o,
    output logic [        1:0][        6:0] syndrome_o,
    input  logic                            row_valid_i,
    input  logic [ DcRowW-1:0]              row_i,
    input  logic [        1:0][DcCodeW-1:0] row_code_i,
    // Memory side: the write-back lines' writes (address, data, grants, completion, error) and
    // the evict line's Evict
    output logic [    WbN-1:0]              wb_aw_valid_o,
    output logic [    WbN-1:0][       31:0] wb_aw_addr_o,
    input  logic [    WbN-1:0]              wb_aw_gnt_i,
    output logic [    WbN-1:0]              wb_w_valid_o,
    output logic [    WbN-1:0][  AxiDw-1:0] wb_w_data_o,
    output logic [    WbN-1:0]              wb_w_last_o,
    input  logic [    WbN-1:0]              wb_w_gnt_i,
    input  logic [    WbN-1:0]              wb_b_valid_i,
    input  logic                            wb_b_err_i,
    output logic [    WbN-1:0]              wb_b_err_o,
    output logic                            ev_valid_o,
    output logic [       31:0]              ev_addr_o,
    input  logic                            ev_gnt_i,
    input  logic                            ev_done_i,
    // Snoop port: the beat read, the lines' data, copied and owned flags, give-up and the
    // snoop line's release
    input  logic [  BeatW-1:0]              snp_beat_i,
    output logic [     NB-1:0][  AxiDw-1:0] snp_data_o,
    output logic [     NB-1:0]              copied_o,
    output logic [     NB-1:0]              owned_o,
    input  logic [     NB-1:0]              give_up_i,
    input  logic                            release_i
);

  logic [NB-1:0]                 wbe_load;
  logic [NB-1:0]                 wbe_copy;
  logic [NB-1:0][      1:0]      wbe_ecc_single;
  logic [NB-1:0][      1:0]      wbe_ecc_double;
  logic [NB-1:0][      1:0][6:0] wbe_syndrome;
  logic [NB-1:0]                 wb_aw_valid;
  logic [NB-1:0][     31:0]      wb_aw_addr;
  logic [NB-1:0]                 wb_w_valid;
  logic [NB-1:0][AxiDw-1:0]      wb_w_data;
  logic [NB-1:0]                 wb_w_last;
  logic [NB-1:0]                 wb_b_err;

  // Write-back lines: a dirty line loads into the lowest idle line; a clean line leaving the
  // cache into the evict line; a snoop's dirty line into the snoop line. The engine copies one
  // line at a time (its copy lookups and row outputs are shared): no line is loaded while
  // another copies, so at most one line copies and takes the row outputs. full_o: no
  // write-back line can be loaded; sl_free_o and el_free_o: the snoop line and the evict line
  // can.

  always_comb begin
    wbe_load = '0;
    for (int i = WbN - 1; i >= 0; i--) begin
      if (!busy_o[i]) wbe_load = NB'(1) << i;
    end
    // The evict line and the snoop line are loaded by their own requests (never both in one
    // cycle: a snoop sends no Evict).
    if (load_ev_i || load_snp_i) wbe_load = '0;
    if (load_ev_i) wbe_load[EvL] = 1'b1;
    if (load_snp_i) wbe_load[SnL] = 1'b1;
    if (!load_i) wbe_load = '0;
  end

  assign full_o    = (busy_o[WbN-1:0] == '1) || (wbe_copy != '0);
  assign sl_free_o = !busy_o[SnL] && (wbe_copy == '0);
  assign el_free_o = !busy_o[EvL];

  always_comb begin
    copy_o       = 1'b0;
    copy_index_o = index_o[0];
    copy_way_o   = way_o[0];
    copy_line_o  = line_o[0];
    ecc_single_o = '0;
    ecc_double_o = '0;
    syndrome_o   = wbe_syndrome[0];
    for (int unsigned i = 0; i < NB; i++) begin
      if (wbe_copy[i]) begin
        copy_o       = 1'b1;
        copy_index_o = index_o[i];
        copy_way_o   = way_o[i];
        copy_line_o  = line_o[i];
        ecc_single_o = wbe_ecc_single[i];
        ecc_double_o = wbe_ecc_double[i];
        syndrome_o   = wbe_syndrome[i];
      end
    end
  end

  // Buffer lines 0 .. WbN-1 write back; line WbN (the evict line) sends Evicts; the last (the
  // snoop line) holds a snoop's copy and never requests.
  for (genvar i = 0; i < NB; i++) begin : g_wbb
    logic wr_grant;
    logic wr_done;
    logic dat_grant;

    if (i < WbN) begin : g_wr
      assign wr_grant  = wb_aw_gnt_i[i];
      assign dat_grant = wb_w_gnt_i[i];
      assign wr_done   = wb_b_valid_i[i];
    end else if (i == EvL) begin : g_ev
      assign wr_grant  = ev_gnt_i;
      assign dat_grant = 1'b0;
      assign wr_done   = ev_done_i;
    end else begin : g_snp
      assign wr_grant  = 1'b0;
      assign dat_grant = 1'b0;
      assign wr_done   = 1'b0;
    end

    ib_dcache_wbb #(
        .Cfg(Cfg)
    ) u_wbb (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (wbe_load[i]),
        .load_line_i (load_line_i),
        .load_index_i(load_index_i),
        .load_way_i  (load_way_i),
        .load_snp_i  (i == SnL),
        .load_ev_i   (i == EvL),
        .copy_o      (wbe_copy[i]),
        .copy_index_o(index_o[i]),
        .copy_way_o  (way_o[i]),
        .row_valid_i (row_valid_i && wbe_copy[i]),
        .row_i       (row_i),
        .row_code_i  (row_code_i),
        .aw_valid_o  (wb_aw_valid[i]),
        .aw_addr_o   (wb_aw_addr[i]),
        .aw_gnt_i    (wr_grant),
        .w_valid_o   (wb_w_valid[i]),
        .w_data_o    (wb_w_data[i]),
        .w_last_o    (wb_w_last[i]),
        .w_gnt_i     (dat_grant),
        .b_valid_i   (wr_done),
        .b_err_i     (wb_b_err_i),
        .snp_beat_i  (snp_beat_i),
        .snp_data_o  (snp_data_o[i]),
        .copied_o    (copied_o[i]),
        .release_i   (release_i && (i == SnL)),
        .give_up_i   (give_up_i[i]),
        .owned_o     (owned_o[i]),
        .busy_o      (busy_o[i]),
        .line_o      (line_o[i]),
        .ecc_single_o(wbe_ecc_single[i]),
        .ecc_double_o(wbe_ecc_double[i]),
        .syndrome_o  (wbe_syndrome[i]),
        .b_err_o     (wb_b_err[i])
    );
  end

  assign wb_aw_valid_o = wb_aw_valid[WbN-1:0];
  assign wb_aw_addr_o  = wb_aw_addr[WbN-1:0];
  assign wb_w_valid_o  = wb_w_valid[WbN-1:0];
  assign wb_w_data_o   = wb_w_data[WbN-1:0];
  assign wb_w_last_o   = wb_w_last[WbN-1:0];
  assign wb_b_err_o    = wb_b_err[WbN-1:0];
  assign ev_valid_o    = wb_aw_valid[EvL];
  assign ev_addr_o     = wb_aw_addr[EvL];

  // The snoop line requests nothing; the evict line sends no data and reports no error (its
  // completion carries none: an Evict needs no bus transaction).
  logic unused_sl;
  assign unused_sl = ^{wb_aw_valid[SnL], wb_aw_addr[SnL], wb_w_valid[SnL], wb_w_data[SnL],
                       wb_w_last[SnL], wb_b_err[SnL], wb_w_valid[EvL], wb_w_data[EvL],
                       wb_w_last[EvL], wb_b_err[EvL]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_wb_copy_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wbe_copy));
  a_wb_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && !load_ev_i && !load_snp_i |-> !full_o);
  a_wb_load_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      wbe_load
  ) || (wbe_load == ((NB'(1) << EvL) | (NB'(1) << SnL))));
  a_ev_snp_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_i && load_ev_i && load_snp_i));
  a_sl_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i && load_snp_i |-> sl_free_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_wbuf
