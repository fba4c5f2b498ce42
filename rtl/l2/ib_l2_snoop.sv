// ib_l2_snoop: snoop channel of one core (doc/l2.rst).
// Function: takes the snoops the two banks' transaction tables want to send to this core
//   (round-robin between the banks) into the registered snoop channel; collects the core's
//   snoop answers (one beat, or the line's beats in ascending order when it returns data) and
//   delivers each complete answer to the bank named by the snoop ID, which always takes it.
// Latency: a snoop is on snp_valid_o the cycle after its grant; an answer reaches its bank the
//   cycle after its last beat.
// Handshakes: snp_valid_o/snp_ready_i, payload held until ready; srsp_ready_o is high always
//   (coherence rule 3: snoop answers never wait).
`include "ib_coh_typedef.svh"

module ib_l2_snoop
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         coh_snp_t  = `IB_COH_SNP_T(L2SnpIdW),
    parameter  type         coh_srsp_t = `IB_COH_SRSP_T(L2SnpIdW, Cfg.AxiDataWidth),
    localparam int unsigned Dw         = Cfg.AxiDataWidth
) (
    // Clock and reset
    input  logic                    clk_i,         // clock
    input  logic                    rst_ni,        // asynchronous reset, active low
    // Snoops wanted by the banks
    input  logic      [L2Banks-1:0] sq_valid_i,    // bank b has a snoop for this core
    input  l2_snpq_t  [L2Banks-1:0] sq_i,
    output logic      [L2Banks-1:0] sq_gnt_o,      // taken into the channel register
    // Snoop channel to the core
    output logic                    snp_valid_o,
    output coh_snp_t                snp_o,
    input  logic                    snp_ready_i,
    // Snoop-response channel from the core
    input  logic                    srsp_valid_i,
    input  coh_srsp_t               srsp_i,
    output logic                    srsp_ready_o,
    // Collected answers to the banks
    output logic      [L2Banks-1:0] ans_valid_o,   // an answer for bank b
    output l2_sans_t                ans_o
);

  localparam int unsigned Beats = L2LineBytes / (Dw / 8);

  // ---------------------------------------------------------------------------------------------
  // Snoop channel: round-robin over the banks into the output register
  // ---------------------------------------------------------------------------------------------
  logic     [L2Banks-1:0] gnt;
  logic                   load;
  logic                   snp_valid_q;
  coh_snp_t               snp_q;

  assign load = !snp_valid_q || snp_ready_i;

  ib_arb_rr #(
      .N(L2Banks)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (sq_valid_i),
      .gnt_o    (gnt),
      .advance_i(load && (sq_valid_i != '0))
  );

  assign sq_gnt_o = load ? gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else if (load) begin
      snp_valid_q <= (sq_valid_i != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && (sq_valid_i != '0)) begin
      snp_q.op   <= gnt[1] ? sq_i[1].op : sq_i[0].op;
      snp_q.line <= gnt[1] ? sq_i[1].line : sq_i[0].line;
      snp_q.id   <= gnt[1] ? {1'b1, sq_i[1].idx} : {1'b0, sq_i[0].idx};
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_o       = snp_q;

  // ---------------------------------------------------------------------------------------------
  // Snoop answers: gather the data beats, deliver the answer with the last beat
  // ---------------------------------------------------------------------------------------------
  logic     [        2:0] beat_q;
  logic     [L2LineW-1:0] line_q;
  logic     [L2LineW-1:0] line_d;
  logic                   ans_valid_q;
  l2_sans_t               ans_q;
  logic                   hs;

  assign srsp_ready_o = 1'b1;
  assign hs           = srsp_valid_i;

  always_comb begin
    line_d = line_q;
    if (Dw == 64) line_d[64*beat_q[1:0]+:64] = 64'(srsp_i.data);
    else line_d[32*beat_q+:32] = 32'(srsp_i.data);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      ans_valid_q <= 1'b0;
    end else begin
      ans_valid_q <= hs && srsp_i.last;
      if (hs) beat_q <= srsp_i.last ? 3'd0 : beat_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hs && srsp_i.data_valid) line_q <= line_d;
    if (hs && srsp_i.last) begin
      ans_q.idx         <= srsp_i.id[L2TtabW-1:0];
      ans_q.was_present <= srsp_i.was_present;
      ans_q.data_valid  <= srsp_i.data_valid;
      ans_q.data        <= line_d;
    end
  end

  logic ans_bank_q;
  always_ff @(posedge clk_i) begin
    if (hs && srsp_i.last) ans_bank_q <= srsp_i.id[L2SnpIdW-1];
  end

  assign ans_valid_o[0] = ans_valid_q && !ans_bank_q;
  assign ans_valid_o[1] = ans_valid_q && ans_bank_q;
  assign ans_o          = ans_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_snp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_valid_o && !snp_ready_i |=> snp_valid_o && $stable(
      snp_o
  ))
  else $error("ib_l2_snoop: snoop changed before it was taken");
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sq_gnt_o))
  else $error("ib_l2_snoop: several snoops granted");
  // An answer without data is one beat; with data, the line's beats.
  a_nodata_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hs && !srsp_i.data_valid |-> srsp_i.last && beat_q == '0)
  else $error("ib_l2_snoop: an answer without data has more than one beat");
  a_data_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hs && srsp_i.data_valid |-> srsp_i.last == (32'(beat_q) == Beats - 1))
  else $error("ib_l2_snoop: data answer with a number of beats other than a line");
  a_data_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hs && srsp_i.data_valid |-> srsp_i.was_present)
  else $error("ib_l2_snoop: data from a core that did not hold the line");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_snoop
