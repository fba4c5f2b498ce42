// ib_dcache_snoop: the snoop port of the D-side L1 (doc/coherence.rst, Races): takes one snoop
//   at a time, has its line looked up in the lookup pipeline (priority over the core's
//   requests) and sends the answer on the snoop-response channel.
// Function: the lookup's stage L1 decides (ib_dcache_lookup): a miss or a line only in an
//   MSHR answers was-present clear; a clean line answers was-present; a dirty line is copied
//   into the snoop line of the write-back buffer, and a line a write-back line holds is
//   answered from that line: the line's beats in ascending order with data valid, once every
//   row is copied; the snoop line is then released. A to-Invalid invalidates the line in the
//   cache, a to-Shared keeps it Shared and clean. A lookup that cannot decide yet (a parity
//   error on the set, a copy in progress) is looked up again. A write-back line whose data a
//   to-Invalid took is given up (give_up_o): a later snoop of it answers was-present clear.
// Latency: lookup requested the cycle after the snoop is taken; answer the cycle after the
//   lookup's stage L1 (a single beat) or from the cycle after the copy's last row (data).
// Handshakes: snoop and snoop response valid/ready; lookup lk_req_o/lk_gnt_i (held until
//   granted), its result res_valid_i exactly one cycle after the grant.
`include "ib_coh_typedef.svh"

module ib_dcache_snoop
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter type coh_snp_t = `IB_COH_SNP_T(4),
    parameter type coh_srsp_t = `IB_COH_SRSP_T(4, Cfg.AxiDataWidth),
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned NB = dc_wb_slots(Cfg),  // write-back lines, snoop line
    localparam int unsigned NbW = $clog2(NB),
    localparam int unsigned Beats = (DcLineBytes * 8) / AxiDw,
    localparam int unsigned BeatW = $clog2(Beats)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Snoop and snoop response
    input  logic                                 snp_valid_i,
    input  coh_snp_t                             snp_i,
    output logic                                 snp_ready_o,
    output logic                                 srsp_valid_o,
    output coh_srsp_t                            srsp_o,
    input  logic                                 srsp_ready_i,
    // Lookup of the snooped line
    output logic                                 lk_req_o,
    output logic        [DcLineW-1:0]            lk_line_o,
    output logic                                 lk_keep_o,     // to Shared: keep the line
    input  logic                                 lk_gnt_i,
    input  logic                                 res_valid_i,   // the lookup's L1 decision
    input  dc_snp_res_e                          res_i,
    input  logic        [    NbW-1:0]            res_buf_i,     // buffer line holding the data
    // Buffer lines: copy status and the beat the answer reads
    input  logic        [     NB-1:0]            buf_copied_i,  // every row of the line is in
    output logic        [  BeatW-1:0]            beat_o,
    input  logic        [     NB-1:0][AxiDw-1:0] buf_data_i,
    input  logic        [     NB-1:0]            buf_owned_i,   // no to-Invalid took the line yet
    output logic        [     NB-1:0]            give_up_o,     // this to-Invalid took the line
    output logic                                 release_o,     // the snoop line's answer is sent
    output logic                                 answering_o    // an answer is being sent
);

  typedef enum logic [2:0] {
    SN_IDLE,
    SN_LOOKUP,  // lookup requested
    SN_L1,      // lookup in stage L1
    SN_ANSWER,  // one beat without data
    SN_DATA     // the line's beats
  } sn_state_e;

  sn_state_e             state_q;
  sn_state_e             state_d;
  coh_snp_t              snp_q;
  logic                  present_q;
  logic      [  NbW-1:0] buf_q;
  logic      [BeatW-1:0] beat_q;
  logic                  srsp_hs;
  logic                  last_beat;
  logic                  buf_owned;  // the answering buffer line is still the core's
  logic                  data_end;  // the answer's last response beat in SN_DATA

  assign srsp_hs   = srsp_valid_o && srsp_ready_i;
  assign last_beat = (beat_q == BeatW'(Beats - 1));
  // Read from registers only (buf_q and the buffer line's flag), never from the lookup: a line
  // given up by an earlier snoop answers one beat, was-present clear and no data, as a line
  // whose Evict is on its way.
  assign buf_owned = buf_owned_i[buf_q];
  assign data_end  = srsp_hs && (last_beat || !buf_owned);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SN_IDLE:   if (snp_valid_i) state_d = SN_LOOKUP;
      SN_LOOKUP: if (lk_gnt_i) state_d = SN_L1;
      SN_L1: begin
        unique case (res_i)
          SNP_RES_RETRY: state_d = SN_LOOKUP;
          SNP_RES_DATA:  state_d = SN_DATA;
          default:       state_d = SN_ANSWER;
        endcase
      end
      SN_ANSWER: if (srsp_hs) state_d = SN_IDLE;
      SN_DATA:   if (data_end) state_d = SN_IDLE;
      default:   state_d = SN_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= SN_IDLE;
      present_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == SN_L1) present_q <= (res_i != SNP_RES_MISS);
      if (state_q == SN_L1) beat_q <= '0;
      else if (state_q == SN_DATA && srsp_hs) beat_q <= beat_q + BeatW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_ready_o && snp_valid_i) snp_q <= snp_i;
    if (state_q == SN_L1) buf_q <= res_buf_i;
  end

  assign snp_ready_o = (state_q == SN_IDLE);
  assign lk_req_o    = (state_q == SN_LOOKUP);
  assign lk_line_o   = snp_q.line;
  assign lk_keep_o   = (snp_q.op == ib_coh_pkg::COH_SNP_TO_SHARED);
  assign beat_o      = beat_q;

  // Data beats wait until the buffer line holds every row of the line.
  always_comb begin
    srsp_valid_o       = 1'b0;
    srsp_o             = '0;
    srsp_o.id          = snp_q.id;
    srsp_o.was_present = present_q;
    srsp_o.last        = 1'b1;
    if (state_q == SN_ANSWER) begin
      srsp_valid_o = 1'b1;
    end else if (state_q == SN_DATA && !buf_owned) begin
      srsp_valid_o       = 1'b1;
      srsp_o.was_present = 1'b0;
    end else if (state_q == SN_DATA) begin
      srsp_valid_o       = buf_copied_i[buf_q];
      srsp_o.was_present = 1'b1;
      srsp_o.data_valid  = 1'b1;
      srsp_o.data        = buf_data_i[buf_q];
      srsp_o.last        = last_beat;
    end
  end

  // An Evict waits while an answer is sent: the L2 sees a snoop's answer before an Evict that
  // the L1 presents during it.
  assign answering_o = (state_q == SN_ANSWER) || (state_q == SN_DATA);

  // The snoop line (the last buffer line) frees once its answer is sent.
  assign release_o   = (state_q == SN_DATA) && data_end && (32'(buf_q) == NB - 1);

  // The last data beat of a to-Invalid gives the line up; the buffer line still sends its
  // WriteBack, which the L2 completes without its data. A to-Shared keeps it: the L2 records a
  // Shared copy that no other core may write until the WriteBack tells the L2 it left, so the
  // buffer's data stay current and a later snoop is answered from them again.
  always_comb begin
    give_up_o = '0;
    if ((state_q == SN_DATA) && srsp_hs && last_beat && buf_owned
        && (snp_q.op == ib_coh_pkg::COH_SNP_TO_INVALID)) begin
      give_up_o[buf_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The lookup's decision comes exactly one cycle after its grant.
  a_res_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) res_valid_i == (state_q == SN_L1));
  a_srsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    srsp_valid_o && !srsp_ready_i |=> srsp_valid_o && $stable(
      srsp_o
  ));
  // Data come only for a line that can be dirty: a buffer line that holds it.
  a_data_from_buf :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    srsp_valid_o && srsp_o.data_valid |-> buf_copied_i[buf_q]);
  // No data from a given-up line; the flag holds while an answer is sent; one line at a time.
  a_no_data_given_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    srsp_valid_o && srsp_o.data_valid |-> buf_owned);
  a_owned_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == SN_DATA) && !data_end |=> $stable(
      buf_owned
  ));
  a_give_up_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(give_up_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_snoop
