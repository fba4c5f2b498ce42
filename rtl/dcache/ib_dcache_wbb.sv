// ib_dcache_wbb: write-back buffer of the D-cache (one line).
// Function: loaded with a dirty line's address (victim, cache-block clean or flush, walk); takes
//   the line's four rows from the data RAMs (SECDED-decoded, single errors corrected) as the
//   maintenance engine reads them; then writes the line with one INCR burst (AW, then its W beats
//   in order) and frees on the B response, or on a timeout (the data master then sends any W
//   beats still owed). A bus error on B, or a double-bit error in a copied
//   word (written as read), is reported for a fatal event; each half of a copied row reports
//   its own single- or double-bit error (two detectors).
//   A line loaded for a snoop (load_snp_i) is never written: it holds the copied line for the
//   snoop's answer (snp_beat_i reads any beat once copied_o) until release_i. A line loaded
//   for an Evict (load_ev_i) copies nothing and sends no W beats: its request, then the
//   completion (b_valid_i). The line is owned from its load until a to-Invalid takes its data
//   (give_up_i): owned_o clear, the write still completes (the L2 takes none of its data).
// Latency: AW requested the cycle after the last row; W beats one per W handshake; free the
//   cycle after B (a snoop's line: the cycle after release_i).
// Handshakes: aw_valid_o/aw_gnt_i and w_valid_o/w_gnt_i (taken into the master's registers;
//   payload held until then); B routed by ID, never back-pressured.
module ib_dcache_wbb
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned AxiDw  = Cfg.AxiDataWidth,
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned Beats  = (DcLineBytes * 8) / AxiDw,
    localparam int unsigned BeatW  = $clog2(Beats)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Load (from the lookup stage or the walk)
    input  logic                            load_i,
    input  logic [DcLineW-1:0]              load_line_i,
    input  logic [ IndexW-1:0]              load_index_i,
    input  logic [        1:0]              load_way_i,
    input  logic                            load_snp_i,    // for a snoop's answer: no write
    input  logic                            load_ev_i,     // an Evict: request only, no data
    // Rows read by the engine (data RAM outputs of the copied way)
    output logic                            copy_o,        // rows still to be read
    output logic [ IndexW-1:0]              copy_index_o,
    output logic [        1:0]              copy_way_o,
    input  logic                            row_valid_i,
    input  logic [ DcRowW-1:0]              row_i,
    input  logic [        1:0][DcCodeW-1:0] row_code_i,
    // AXI write address and data
    output logic                            aw_valid_o,
    output logic [       31:0]              aw_addr_o,
    input  logic                            aw_gnt_i,
    output logic                            w_valid_o,
    output logic [  AxiDw-1:0]              w_data_o,
    output logic                            w_last_o,
    input  logic                            w_gnt_i,
    // AXI write response of the write-back ID
    input  logic                            b_valid_i,
    input  logic                            b_err_i,       // SLVERR, DECERR or timeout
    // Snoop answer: any beat of the copied line; release of a snoop's line
    input  logic [  BeatW-1:0]              snp_beat_i,
    output logic [  AxiDw-1:0]              snp_data_o,
    output logic                            copied_o,      // every row is in
    input  logic                            release_i,
    input  logic                            give_up_i,     // a snoop took the line's data
    output logic                            owned_o,       // no snoop has taken the line
    // Status
    output logic                            busy_o,
    output logic [DcLineW-1:0]              line_o,
    // Error reports (one cycle), per half of the row copied in this cycle
    output logic [        1:0]              ecc_single_o,
    output logic [        1:0]              ecc_double_o,
    output logic [        1:0][        6:0] syndrome_o,
    output logic                            b_err_o
);

  typedef enum logic [2:0] {
    WB_IDLE,
    WB_COPY,  // rows being read from the data RAMs
    WB_AW,    // AW requested
    WB_W,     // W beats
    WB_B,     // waiting for B
    WB_HOLD   // a snoop's line: held until released
  } wb_state_e;

  wb_state_e                           state_q;
  wb_state_e                           state_d;
  logic      [      DcLineW-1:0]       line_q;
  logic      [       IndexW-1:0]       index_q;
  logic      [              1:0]       way_q;
  logic      [       DcRows-1:0]       rows_q;  // rows received
  logic      [        BeatW-1:0]       beat_q;
  logic      [DcLineBytes*8-1:0]       data_q;
  logic      [              1:0][31:0] dec_data;
  logic      [              1:0][ 6:0] dec_synd;
  logic      [              1:0]       dec_single;
  logic      [              1:0]       dec_double;
  logic                                last_row;
  logic                                w_take_last;
  logic                                snp_q;  // loaded for a snoop
  logic                                ev_q;  // loaded for an Evict
  logic                                owned_q;  // the core still owns the line

  for (genvar h = 0; h < 2; h++) begin : g_dec
    ib_secded_dec u_dec (
        .code_i      (row_code_i[h]),
        .data_o      (dec_data[h]),
        .syndrome_o  (dec_synd[h]),
        .single_err_o(dec_single[h]),
        .double_err_o(dec_double[h])
    );
  end

  assign last_row    = row_valid_i && ((rows_q | (DcRows'(1) << row_i)) == '1);
  assign w_take_last = w_gnt_i && (beat_q == BeatW'(Beats - 1));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WB_IDLE: if (load_i) state_d = load_ev_i ? WB_AW : WB_COPY;
      WB_COPY: if (last_row) state_d = snp_q ? WB_HOLD : WB_AW;
      WB_HOLD: if (release_i) state_d = WB_IDLE;
      // An Evict may complete in the cycle of its request (the AXI bridge answers at once).
      WB_AW: begin
        if (aw_gnt_i && ev_q) state_d = b_valid_i ? WB_IDLE : WB_B;
        else if (aw_gnt_i) state_d = WB_W;
      end
      // A timeout may complete the write while beats are still owed: the master sends them.
      WB_W: begin
        if (b_valid_i) state_d = WB_IDLE;
        else if (w_take_last) state_d = WB_B;
      end
      WB_B:    if (b_valid_i) state_d = WB_IDLE;
      default: state_d = WB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WB_IDLE;
      snp_q   <= 1'b0;
      ev_q    <= 1'b0;
      owned_q <= 1'b0;
      rows_q  <= '0;
      beat_q  <= '0;
    end else begin
      state_q <= state_d;
      if (load_i) snp_q <= load_snp_i;
      if (load_i) ev_q <= load_ev_i;
      if (load_i) owned_q <= 1'b1;
      else if (give_up_i) owned_q <= 1'b0;
      if (load_i) rows_q <= '0;
      else if (row_valid_i) rows_q <= rows_q | (DcRows'(1) << row_i);
      if (load_i) beat_q <= '0;
      else if (w_gnt_i) beat_q <= beat_q + BeatW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      line_q  <= load_line_i;
      index_q <= load_index_i;
      way_q   <= load_way_i;
    end
    if (row_valid_i) data_q[row_i*64+:64] <= {dec_data[1], dec_data[0]};
  end

  assign copy_o       = (state_q == WB_COPY);
  assign copy_index_o = index_q;
  assign copy_way_o   = way_q;
  assign aw_valid_o   = (state_q == WB_AW);
  assign aw_addr_o    = {line_q, 5'(0)};
  assign w_valid_o    = (state_q == WB_W);
  assign w_data_o     = data_q[beat_q*AxiDw+:AxiDw];
  assign w_last_o     = (beat_q == BeatW'(Beats - 1));
  assign busy_o       = (state_q != WB_IDLE);
  assign copied_o     = (state_q != WB_IDLE) && (state_q != WB_COPY);
  assign snp_data_o   = data_q[snp_beat_i*AxiDw+:AxiDw];
  assign line_o       = line_q;
  assign owned_o      = owned_q;

  // Each half reports its own error with its syndrome.
  assign ecc_double_o = row_valid_i ? dec_double : 2'b00;
  assign ecc_single_o = row_valid_i ? (dec_single & ~dec_double) : 2'b00;
  assign syndrome_o   = dec_synd;
  assign b_err_o      = ((state_q == WB_W) || (state_q == WB_B)) && b_valid_i && b_err_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> state_q == WB_IDLE);
  a_row_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> state_q == WB_COPY);
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> (state_q == WB_B) || (state_q == WB_W)
                  || ((state_q == WB_AW) && ev_q && aw_gnt_i));
  a_load_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> !(load_snp_i && load_ev_i));
  a_release_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> state_q == WB_HOLD);
  a_w_in_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_gnt_i |-> state_q == WB_W);
  // Only a snoop's answer from a held line gives it up, once.
  a_give_up_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    give_up_i |-> copied_o && owned_q && !load_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_wbb
