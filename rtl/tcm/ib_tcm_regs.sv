// ib_tcm_regs: TCM configuration page of the core-local register block (LPAGE_TCM).
// Function: the starvation limits of both TCM controllers (AXI slave and drain; scrubbers),
//   enable and interval of the ITCM and
//   DTCM scrubbers, their positions (read only) and their counters (words read, words with a
//   corrected half, words with an uncorrectable half, passes), incremented by the scrubbers'
//   count pulses; 32-bit wrapping counters, a write sets a counter (a pulse of that cycle is
//   lost). Offsets in ib_tcm_pkg; the register map chapter of the specification lists them.
// Handshakes: page port of ib_local_regs: reg_valid_i one-cycle access, reg_rsp_o combinational
//   from registers in the same cycle (err for an unmapped offset); writes at the clock edge.
// Latency: a written value drives its output from the next cycle.
module ib_tcm_regs
  import ib_pkg::*;
  import ib_tcm_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned LostW = $bits(Cfg.TcmStarveReset),
    localparam int unsigned NumT  = IbScrubTcms,
    localparam int unsigned IntW  = IbScrubIntW
) (
    // Clock and reset
    input  logic                              clk_i,             // clock
    input  logic                              rst_ni,            // asynchronous reset, active low
    // Page port
    input  logic                              reg_valid_i,       // access this cycle
    input  ib_reg_req_t                       reg_req_i,         // offset, we, be, wdata
    output ib_reg_rsp_t                       reg_rsp_o,         // rdata, err (same cycle)
    // TCM controllers
    output logic        [LostW-1:0]           starve_limit_o,    // both controllers
    output logic        [LostW-1:0]           scrub_starve_o,    // both controllers, scrubbers
    // Scrubbers, index 0 ITCM, 1 DTCM
    output logic        [ NumT-1:0]           scrub_en_o,        // enable
    output logic        [ NumT-1:0][IntW-1:0] scrub_interval_o,  // cycles between reads
    input  logic        [ NumT-1:0][    31:0] scrub_word_i,      // next word index
    input  logic        [ NumT-1:0]           cnt_word_i,        // count pulses
    input  logic        [ NumT-1:0]           cnt_corr_i,
    input  logic        [ NumT-1:0]           cnt_uncorr_i,
    input  logic        [ NumT-1:0]           cnt_pass_i
);

  localparam int unsigned NumCnt = 4;  // counters per scrubber: words, corr, uncorr, passes
  localparam int unsigned CntWords = 0;
  localparam int unsigned CntCorr = 1;
  localparam int unsigned CntUncorr = 2;
  localparam int unsigned CntPasses = 3;

  if (LostW > 32 || LostW != $bits(IbScrubStarveReset)) begin : g_chk_lost
    $error("ib_tcm_regs: TcmStarveReset must be at most 32 bits, as wide as IbScrubStarveReset");
  end

  // ---------------------------------------------------------------------------------------------
  // Decode: the starvation register, or register r of scrubber block k
  // ---------------------------------------------------------------------------------------------
  logic [    31:0] wmask;  // byte enables as a bit mask
  logic            hit_starve;
  logic            hit_sstarve;  // scrubbers' starvation limit
  logic [NumT-1:0] hit_blk;  // offset inside scrubber block k
  logic [     4:0] blk_off;  // offset inside a block

  assign hit_starve  = (reg_req_i.offset == TcmRegStarve);
  assign hit_sstarve = (reg_req_i.offset == TcmRegScrubStarve);
  always_comb begin
    for (int unsigned k = 0; k < NumT; k++) begin
      hit_blk[k] = (reg_req_i.offset >= (TcmRegScrubBase + 12'(k) * TcmRegScrubStride))
                && (reg_req_i.offset < (TcmRegScrubBase + 12'(k + 1) * TcmRegScrubStride));
    end
    for (int unsigned b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.be[b]}};
    end
  end
  // Offset inside a block: the blocks follow each other at the stride from the block base.
  assign blk_off = 5'(reg_req_i.offset - TcmRegScrubBase);

  logic wr;  // a write access this cycle
  assign wr = reg_valid_i && reg_req_i.we;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] m);
    return (old & ~m) | (wdata & m);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic [LostW-1:0]                   starve_q;
  logic [LostW-1:0]                   sstarve_q;
  logic [ NumT-1:0]                   en_q;
  logic [ NumT-1:0][  IntW-1:0]       interval_q;
  logic [ NumT-1:0][NumCnt-1:0][31:0] cnt_q;
  logic [ NumT-1:0][NumCnt-1:0]       cnt_inc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= Cfg.TcmStarveReset;
    end else if (wr && hit_starve) begin
      starve_q <= LostW'(merge(32'(starve_q), reg_req_i.wdata, wmask));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sstarve_q <= IbScrubStarveReset;
    end else if (wr && hit_sstarve) begin
      sstarve_q <= LostW'(merge(32'(sstarve_q), reg_req_i.wdata, wmask));
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumT; k++) begin
      cnt_inc[k][CntWords]  = cnt_word_i[k];
      cnt_inc[k][CntCorr]   = cnt_corr_i[k];
      cnt_inc[k][CntUncorr] = cnt_uncorr_i[k];
      cnt_inc[k][CntPasses] = cnt_pass_i[k];
    end
  end

  for (genvar k = 0; k < NumT; k++) begin : g_blk
    logic              wr_ctrl;
    logic              wr_int;
    logic [NumCnt-1:0] wr_cnt;

    assign wr_ctrl           = wr && hit_blk[k] && (blk_off == TcmRegScrubCtrl);
    assign wr_int            = wr && hit_blk[k] && (blk_off == TcmRegScrubInterval);
    assign wr_cnt[CntWords]  = wr && hit_blk[k] && (blk_off == TcmRegScrubWords);
    assign wr_cnt[CntCorr]   = wr && hit_blk[k] && (blk_off == TcmRegScrubCorr);
    assign wr_cnt[CntUncorr] = wr && hit_blk[k] && (blk_off == TcmRegScrubUncorr);
    assign wr_cnt[CntPasses] = wr && hit_blk[k] && (blk_off == TcmRegScrubPasses);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        en_q[k]       <= 1'b0;
        interval_q[k] <= IbScrubIntReset;
      end else begin
        if (wr_ctrl && reg_req_i.be[0]) en_q[k] <= reg_req_i.wdata[0];
        if (wr_int) interval_q[k] <= IntW'(merge(32'(interval_q[k]), reg_req_i.wdata, wmask));
      end
    end

    for (genvar c = 0; c < NumCnt; c++) begin : g_cnt
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cnt_q[k][c] <= '0;
        end else if (wr_cnt[c]) begin
          cnt_q[k][c] <= merge(cnt_q[k][c], reg_req_i.wdata, wmask);
        end else if (cnt_inc[k][c]) begin
          cnt_q[k][c] <= cnt_q[k][c] + 32'd1;
        end
      end
    end
  end

  assign starve_limit_o   = starve_q;
  assign scrub_starve_o   = sstarve_q;
  assign scrub_en_o       = en_q;
  assign scrub_interval_o = interval_q;

  // ---------------------------------------------------------------------------------------------
  // Read (combinational from the registers)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    reg_rsp_o     = '0;
    reg_rsp_o.err = 1'b1;
    if (hit_starve) begin
      reg_rsp_o.rdata = 32'(starve_q);
      reg_rsp_o.err   = 1'b0;
    end
    if (hit_sstarve) begin
      reg_rsp_o.rdata = 32'(sstarve_q);
      reg_rsp_o.err   = 1'b0;
    end
    for (int unsigned k = 0; k < NumT; k++) begin
      if (hit_blk[k]) begin
        reg_rsp_o.err = 1'b0;
        unique case (blk_off)
          TcmRegScrubCtrl:     reg_rsp_o.rdata = 32'(en_q[k]);
          TcmRegScrubInterval: reg_rsp_o.rdata = 32'(interval_q[k]);
          TcmRegScrubPos:      reg_rsp_o.rdata = scrub_word_i[k];
          TcmRegScrubWords:    reg_rsp_o.rdata = cnt_q[k][CntWords];
          TcmRegScrubCorr:     reg_rsp_o.rdata = cnt_q[k][CntCorr];
          TcmRegScrubUncorr:   reg_rsp_o.rdata = cnt_q[k][CntUncorr];
          TcmRegScrubPasses:   reg_rsp_o.rdata = cnt_q[k][CntPasses];
          default:             reg_rsp_o.err = 1'b1;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_blocks_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hit_starve, hit_sstarve, hit_blk}
  ))
  else $error("ib_tcm_regs: offset decodes to more than one register block");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(reg_valid_i))
  else $error("ib_tcm_regs: reg_valid_i unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_regs
