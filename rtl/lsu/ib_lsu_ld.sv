// ib_lsu_ld: ME-stage read path of the load-store unit.
// Function: the load data of the uop in ME: store-buffer forwarding (full coverage, partial
//   overlap or none), the TCM or D-cache response of this cycle, the choice between them and the
//   access fault of an uncorrectable half; whether ME must request the read again; the kept
//   answer of a TCM read made while the load was held in EX; tracking of outstanding, dropped
//   and stale D-cache reads.
// Latency: word_o and err_o are combinational in the cycle of the data; the completion is given
//   for both outcomes of the D-cache answer of this cycle (ok_dc_o, ok_nodc_o, from registered
//   terms), for the caller to select by the answer's valid last. A TCM read granted in t is the
//   load's data in t+1 (a kept answer: in the cycle after the load leaves EX); a D-cache read in
//   order, one or more cycles after its grant. kept_err_o is combinational from the TCM answer
//   in the cycle it is kept (registered after).
// Handshakes: none of its own; the caller's ports are valid/gnt (TCM responses one cycle after a
//   granted read, D-cache responses in order, never back-pressured).
module ib_lsu_ld
  import ib_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     mem_rsp_t = ib_pkg::ib_mem_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    // Uop in ME (registered)
    input logic vld_i,  // the ME register holds a uop
    input logic read_i,  // its ME action is a read (load, LR)
    input ib_region_e region_i,  // region of its address
    input logic [WordAddrW-1:0] word_i,  // its 64-bit word address
    input logic half_i,  // its 32-bit half (address bit HalfBit)
    input logic [IbTcmBeW-1:0] need_i,  // its bytes in the 64-bit word
    input logic leave_i,  // it leaves ME (advances or is flushed)
    // Store-buffer lookup of word_i
    input logic [IbTcmBeW-1:0] sb_cov_i,  // byte covered by some entry
    input logic [IbTcmW-1:0] sb_data_i,  // youngest covering entry's byte
    // TCM reads (ib_lsu_port): a usable ITCM read granted now, data in the next cycle; the DTCM
    // response of this cycle is the ME load's data (from the registered DTCM grant)
    input logic tcm_gnt_i,
    input logic dtcm_want_i,
    // Kept TCM read of the load held in EX (ib_lsu_port)
    input logic kept_cap_i,  // this cycle's TCM answer is that read's
    input logic kept_dtcm_i,  // ... on the DTCM port (else ITCM)
    input logic kept_want_i,  // the kept answer is the ME load's data (registered)
    output logic kept_err_o,  // that answer found an ECC error
    // D-cache reads granted in this cycle (for the uop in ME or the one entering ME)
    input logic dc_gnt_i,  // any D-cache read
    input logic dc_gnt_mine_i,  // a usable D-cache read of the ME uop
    input logic dc_gnt_drop_i,  // an unusable D-cache read (rsp dropped)
    // Drain grants (a drained entry is missed by an outstanding D-cache read)
    input logic sb_leave_i,  // a drained entry leaves the buffer now
    input logic [WordAddrW-1:0] sb_leave_word_i,  // its word address
    input logic [IbTcmBeW-1:0] sb_leave_be_i,  // its byte enables
    // Read responses
    input mem_rsp_t itcm_rsp_i,  // ITCM (one cycle after a granted read)
    input mem_rsp_t dtcm_rsp_i,  // DTCM (one cycle after a granted read)
    input logic dc_rsp_valid_i,  // D-cache response valid (in order)
    input mem_rsp_t dc_rsp_i,  // D-cache response
    // Load result and read control
    output logic ok_dc_o,  // the load data is complete in this cycle if the D-cache answers
    output logic ok_nodc_o,  // ... if it does not (both from registered terms)
    output logic [31:0] word_o,  // the load's 32-bit word (lane-aligned)
    output logic err_o,  // uncorrectable or bus error on that word
    output logic rd_need_o,  // ME reads again (registered terms)
    output logic dc_room_o,  // a D-cache read may be requested
    output logic partial_o,  // partial overlap: waits for the drain
    output logic dc_next_mine_o  // the D-cache's next answer is the ME uop's
);

  // The read path has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  // Outstanding D-cache reads at most.
  localparam int unsigned DcCntW = 2;
  localparam logic [DcCntW-1:0] DcMaxOut = DcCntW'(2);

  logic                  tcm_want_q;  // the ITCM response of this cycle is the ME load's data
  logic                  tcm_want;  // the TCM response of this cycle is the ME load's data
  mem_rsp_t              kept_rsp_q;  // answer of the read made while the load was held in EX
  logic                  kept_err_q;  // it found an ECC error (corrected or not)
  mem_rsp_t              kept_rsp;  // the answer being kept in this cycle
  logic                  dc_q;  // the ME load has a D-cache read outstanding
  logic                  dc_stale_q;  // an overlapping entry drained since that read's grant
  logic     [DcCntW-1:0] dc_out_q;  // D-cache reads outstanding
  logic     [DcCntW-1:0] dc_drop_q;  // of which the responses are dropped

  // ---------------------------------------------------------------------------------------------
  // Load data
  // ---------------------------------------------------------------------------------------------
  logic                  fwd_full;
  logic                  overlap;
  logic     [      31:0] fwd_word;
  logic                  dc_rsp_mine;
  logic                  dc_usable;  // the D-cache answer of this cycle, if any, is the data
  logic                  tcm_usable;  // a TCM answer or the kept answer is the data
  /* verilator lint_off UNUSEDSIGNAL */
  // The corrected-error flags are not needed by the load (the TCM reports the event itself).
  mem_rsp_t              ld_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [      31:0] mem_word;
  logic                  mem_err;

  // Forwarding: full coverage, partial overlap or none (registered address against entries).
  assign fwd_full    = &(sb_cov_i | ~need_i);
  assign overlap     = |(sb_cov_i & need_i);
  assign fwd_word    = half_i ? sb_data_i[63:32] : sb_data_i[31:0];

  // Memory data of this cycle for the ME load. The D-cache answer's valid comes late (its tag
  // compare and the cacheability of the address): the completion is formed for both outcomes
  // from registered terms, and the caller selects it by the valid as the last gate of the ME
  // stall.
  assign dc_rsp_mine = dc_rsp_valid_i && dc_next_mine_o;
  assign dc_usable   = (region_i == REGION_AXIMEM) && dc_next_mine_o && !dc_stale_q;
  assign tcm_usable  = (region_i != REGION_AXIMEM) && (tcm_want || kept_want_i);

  always_comb begin
    unique case (region_i)
      REGION_ITCM: ld_rsp = itcm_rsp_i;
      REGION_DTCM: ld_rsp = dtcm_rsp_i;
      default:     ld_rsp = dc_rsp_i;
    endcase
    if (kept_want_i) ld_rsp = kept_rsp_q;
  end

  assign mem_word  = half_i ? ld_rsp.rdata[63:32] : ld_rsp.rdata[31:0];
  assign mem_err   = ld_rsp.uncorr[half_i] || ld_rsp.err;

  assign ok_nodc_o = fwd_full || (tcm_usable && !overlap);
  assign ok_dc_o   = fwd_full || ((tcm_usable || dc_usable) && !overlap);
  assign word_o    = fwd_full ? fwd_word : mem_word;
  assign err_o     = !fwd_full && mem_err;

  // Read again from ME: no overlap, nothing outstanding for this uop (registered terms only).
  assign rd_need_o = vld_i && read_i && !overlap && !tcm_want && !kept_want_i && !dc_q;
  assign dc_room_o = dc_out_q < DcMaxOut;
  assign partial_o = overlap && !fwd_full;

  // Answers come in order: the next one is the ME uop's when it has a read outstanding and no
  // dropped read is ahead of it (registered terms only).
  always_comb dc_next_mine_o = dc_q && (dc_drop_q == '0);

  // ---------------------------------------------------------------------------------------------
  // TCM response flag: exactly one cycle after the grant (the ITCM's here; the DTCM's from the
  // registered grant in ib_lsu_port).
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcm_want_q <= 1'b0;
    end else begin
      tcm_want_q <= tcm_gnt_i;
    end
  end

  assign tcm_want   = tcm_want_q || dtcm_want_i;

  // Kept answer: loaded in the cycle after a read granted while the load was held in EX
  // (corrected data with its ECC flags), used in the cycle after the load leaves EX with it.
  // An answer with an ECC error is not used: the TCM dropped its check (no event, no
  // write-back), and the load reads the word again.
  assign kept_rsp   = kept_dtcm_i ? dtcm_rsp_i : itcm_rsp_i;
  assign kept_err_o = kept_cap_i ? ((kept_rsp.corr | kept_rsp.uncorr) != '0) : kept_err_q;

  always_ff @(posedge clk_i) begin
    if (kept_cap_i) begin
      kept_rsp_q <= kept_rsp;
      kept_err_q <= kept_err_o;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // D-cache reads: in order, one or more cycles after the grant. Count outstanding reads and
  // those whose responses are dropped (unusable reads, reads of uops that left ME or were
  // flushed).
  // ---------------------------------------------------------------------------------------------
  logic              dc_abandon;
  logic              dc_drop_rsp;
  logic              drain_hits;
  logic [DcCntW-1:0] dc_out_d;
  logic [DcCntW-1:0] dc_drop_d;
  logic              dc_d;
  logic              dc_stale_d;

  assign dc_abandon = dc_q && !dc_rsp_mine && leave_i;
  assign dc_drop_rsp = dc_rsp_valid_i && (dc_drop_q != '0);

  // A D-cache read answers one or more cycles after its grant: an entry that leaves the buffer
  // meanwhile (drained: it stays visible to the lookup until the cycle after its grant) and
  // overlaps the load may not be in the read data and is no longer in the buffer. Such a read is
  // marked stale; its response is dropped and the read is requested again.
  assign drain_hits = sb_leave_i && (sb_leave_word_i == word_i) && ((sb_leave_be_i & need_i) != '0);

  always_comb begin
    dc_out_d  = dc_out_q + DcCntW'(dc_gnt_i) - DcCntW'(dc_rsp_valid_i);
    dc_drop_d = dc_drop_q - DcCntW'(dc_drop_rsp) + DcCntW'(dc_abandon) + DcCntW'(dc_gnt_drop_i);
  end

  always_comb begin
    dc_d = dc_q;
    if (dc_gnt_mine_i) dc_d = 1'b1;
    else if (dc_rsp_mine || leave_i) dc_d = 1'b0;
  end

  always_comb begin
    dc_stale_d = dc_stale_q;
    if (dc_gnt_mine_i || !dc_d) dc_stale_d = 1'b0;
    else if (dc_q && drain_hits) dc_stale_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_out_q   <= '0;
      dc_drop_q  <= '0;
      dc_q       <= 1'b0;
      dc_stale_q <= 1'b0;
    end else begin
      dc_out_q   <= dc_out_d;
      dc_drop_q  <= dc_drop_d;
      dc_q       <= dc_d;
      dc_stale_q <= dc_stale_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A kept answer and a granted read are never both the ME load's data.
  a_tcm_one_src :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tcm_want && kept_want_i));
  // A kept answer that is used found no ECC error.
  a_kept_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_want_i |-> !kept_err_q);
  // D-cache: at most two reads outstanding, no response without one, no more drops than reads.
  a_dc_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_out_q <= DcMaxOut);
  a_dc_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_rsp_valid_i |-> dc_out_q != '0);
  a_dc_drop_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_drop_q <= dc_out_q);
  a_dc_gnt_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_gnt_i |-> dc_room_o);
  // A usable or dropped D-cache read is one granted read.
  a_dc_gnt_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dc_gnt_mine_i || dc_gnt_drop_i) |-> dc_gnt_i && !(dc_gnt_mine_i && dc_gnt_drop_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_ld
