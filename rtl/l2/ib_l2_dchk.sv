// ib_l2_dchk: data check stage (P4) of an L2 bank (doc/l2.rst, pipeline and ECC).
// Function: registers the decision stage's outcome, decodes the line read from the data array
//   (its corrected words arrive the cycle after the read) and sends it on: into the response
//   queue of the requesting core (ib_l2_rspq; completions too, in pass order), or to the
//   write-back buffer entry taken for it. A single-bit error in a line that stays in the L2 is
//   held for a scrub pass that writes the corrected line back (dropped when the line is written
//   first); a double error answers SLVERR (its entry still waits for the acknowledge, which
//   the L1 sends after an error answer too) or marks the write-back line bad. Reports one data
//   error event per read.
// Latency: a response is at its queue's head the cycle after this stage; events registered.
module ib_l2_dchk
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    parameter  ib_err_src_e ErrSrc = ESRC_DCACHE,
    localparam int unsigned IdxW   = l2_index_w(Cfg),
    localparam int unsigned NC     = L2Cores,
    localparam int unsigned WbW    = $clog2(L2WbbEntries)
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Outcome of the decision stage (P3)
    input  logic                        p3_v_i,        // a pass is in P3
    input  logic                        rsp_i,         // it queues a response
    input  logic                        dread_i,       // it reads the data array
    input  logic                        to_wbb_i,      // the line read goes to the buffer
    input  logic          [ L2SrcW-1:0] src_i,         // requester
    input  l2_rsp_t                     rsp_info_i,    // the response (no data)
    input  logic          [    WbW-1:0] slot_i,        // buffer entry taken
    input  logic          [   IdxW-1:0] set_i,
    input  logic          [        2:0] way_i,
    input  logic                        keep_i,        // the line stays valid in the L2
    input  logic                        dirty_i,       // the line read is dirty
    input  logic          [       31:5] line_i,        // line address for events
    // Data array read data (the cycle after the read)
    input  logic          [L2LineW-1:0] rline_i,
    input  logic          [L2Words-1:0] rsgl_i,
    input  logic          [L2Words-1:0] rdbl_i,
    input  logic          [        6:0] rsyn_i,
    // Response beats per core, slot returns
    output logic          [     NC-1:0] rb_valid_o,
    output l2_beat_t      [     NC-1:0] rb_o,
    input  logic          [     NC-1:0] rb_ready_i,
    output logic          [     NC-1:0] rq_free_o,
    // Write-back buffer data
    output logic                        wbb_dvalid_o,
    output logic          [    WbW-1:0] wbb_dslot_o,
    output logic          [L2LineW-1:0] wbb_dline_o,
    output logic                        wbb_dbad_o,
    // Scrub
    input  logic                        scrub_done_i,  // the scrub pass is at P3
    input  logic                        scrub_wr_i,    // another data write at P3 ...
    output logic                        scrub_v_o,     // a corrected line waits
    output logic          [   IdxW-1:0] scrub_set_o,
    output logic          [        2:0] scrub_way_o,
    output logic          [L2LineW-1:0] scrub_line_o,
    // Data error event
    output logic                        ev_valid_o,
    output ib_err_event_t               ev_o
);

  logic                 rsp_q;
  logic                 dread_q;
  logic                 to_wbb_q;
  logic    [L2SrcW-1:0] src_q;
  l2_rsp_t              info_q;
  logic    [   WbW-1:0] slot_q;
  logic    [  IdxW-1:0] set_q;
  logic    [       2:0] way_q;
  logic                 keep_q;
  logic                 dirty_q;
  logic    [      31:5] line_q;
  logic                 sgl;
  logic                 dbl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q    <= 1'b0;
      dread_q  <= 1'b0;
      to_wbb_q <= 1'b0;
    end else begin
      rsp_q    <= rsp_i;
      dread_q  <= dread_i;
      to_wbb_q <= to_wbb_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_v_i) begin
      src_q   <= src_i;
      info_q  <= rsp_info_i;
      slot_q  <= slot_i;
      set_q   <= set_i;
      way_q   <= way_i;
      keep_q  <= keep_i;
      dirty_q <= dirty_i;
      line_q  <= line_i;
    end
  end

  assign sgl = dread_q && (rsgl_i != '0);
  assign dbl = dread_q && (rdbl_i != '0);

  // A read answered from a line with an uncorrectable error carries SLVERR; it is acknowledged
  // as any fill (the interface chapter, Transactions), so its entry waits for that.
  l2_rsp_t push;
  always_comb begin
    push = info_q;
    if (dread_q) push.data = rline_i;
    if (dbl) push.resp = COH_SLVERR;
  end

  for (genvar k = 0; k < NC; k++) begin : g_rspq
    ib_l2_rspq #(
        .Cfg(Cfg)
    ) u_rspq (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_i      (rsp_q && (src_q == L2SrcW'(k))),
        .push_data_i (push),
        .beat_valid_o(rb_valid_o[k]),
        .beat_o      (rb_o[k]),
        .beat_ready_i(rb_ready_i[k]),
        .free_o      (rq_free_o[k])
    );
  end

  assign wbb_dvalid_o = to_wbb_q;
  assign wbb_dslot_o  = slot_q;
  assign wbb_dline_o  = rline_i;
  assign wbb_dbad_o   = dbl;

  // Scrub register: set by a corrected line that stays, cleared by its pass or by a write of
  // the same line (newer data) before it.
  logic               scrub_v_q;
  logic [   IdxW-1:0] scrub_set_q;
  logic [        2:0] scrub_way_q;
  logic [L2LineW-1:0] scrub_line_q;
  logic               scrub_set;
  logic               scrub_cancel;

  assign scrub_set    = sgl && !dbl && keep_q && !scrub_v_q;
  assign scrub_cancel = scrub_wr_i && (set_i == scrub_set_q) && (way_i == scrub_way_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_v_q <= 1'b0;
    else if (scrub_set) scrub_v_q <= 1'b1;
    else if (scrub_done_i || scrub_cancel) scrub_v_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (scrub_set) begin
      scrub_set_q  <= set_q;
      scrub_way_q  <= way_q;
      scrub_line_q <= rline_i;
    end
  end

  assign scrub_v_o    = scrub_v_q;
  assign scrub_set_o  = scrub_set_q;
  assign scrub_way_o  = scrub_way_q;
  assign scrub_line_o = scrub_line_q;

  // Data error event: corrected; uncorrected for a clean line (memory holds it); fatal for a
  // dirty one.
  logic          ev_v_q;
  ib_err_event_t ev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ev_v_q <= 1'b0;
    else ev_v_q <= sgl || dbl;
  end
  always_ff @(posedge clk_i) begin
    if (sgl || dbl) begin
      ev_q.src       <= ErrSrc;
      ev_q.kind      <= dbl ? EKIND_ECC_DOUBLE : EKIND_ECC_SINGLE;
      ev_q.cls       <= !dbl ? ECLS_CORRECTED : (dirty_q ? ECLS_FATAL : ECLS_UNCORRECTED);
      ev_q.requester <= (src_q == L2SrcCtl) ? EREQ_SCRUB : (src_q[0] ? EREQ_CORE_B : EREQ_CORE_A);
      ev_q.addr      <= {line_q, 5'b0};
      ev_q.syndrome  <= rsyn_i;
    end
  end

  assign ev_valid_o = ev_v_q;
  assign ev_o       = ev_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q |-> src_q != L2SrcCtl)
  else $error("ib_l2_dchk: response for the control requester");
  a_wbb_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) to_wbb_q |-> dread_q)
  else $error("ib_l2_dchk: write-back line without a data read");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_dchk
