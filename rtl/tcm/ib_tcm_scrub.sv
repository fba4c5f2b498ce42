// ib_tcm_scrub: background scrubber of one TCM, on the controller's scrub requester port.
// Function: walks the 64-bit words 0 .. SizeBytes/8 - 1 in order, one read every
//   max(interval_i, 1) cycles while en_i is high; the controller writes a corrected half back
//   (its write-back register), so reading is how the scrubber corrects in place. The scrub
//   requester has the lowest priority: it is granted idle bank cycles, or by its starvation
//   counter in the controller. Count pulses per word read, per word with a corrected half, per
//   word with an uncorrectable half, per pass.
// Handshakes: scrub_valid_o/scrub_req_o held until scrub_gnt_i or until en_i falls (withdrawn;
//   the position is kept); the response comes one cycle after the grant (scrub_rsp_valid_i),
//   never back-pressured.
// Latency: a request when the interval counter reaches zero; count pulses registered, in the
//   cycle after the response (word, corrected, uncorrectable) or after the grant (pass).
module ib_tcm_scrub
  import ib_pkg::*;
  import ib_tcm_pkg::*;
#(
    parameter  ib_cfg_t            Cfg       = IbCfgDefault,
    parameter  int unsigned        SizeBytes = Cfg.DtcmBytes,
    parameter  logic        [31:0] BaseAddr  = Cfg.DtcmBase,
    parameter  type                tcm_req_t = ib_tcm_req_t,
    parameter  type                mem_rsp_t = ib_mem_rsp_t,
    localparam int unsigned        Words     = SizeBytes / 8,
    localparam int unsigned        WordW     = $clog2(Words),
    localparam int unsigned        IntW      = IbScrubIntW
) (
    // Clock and reset
    input  logic                clk_i,              // clock
    input  logic                rst_ni,             // asynchronous reset, active low
    // Configuration (TCM configuration page)
    input  logic                en_i,               // scrubbing enabled
    input  logic     [IntW-1:0] interval_i,         // cycles between two reads (0 as 1)
    // Scrub requester port of the controller
    output logic                scrub_valid_o,      // read request
    output tcm_req_t            scrub_req_o,        // address of the word
    input  logic                scrub_gnt_i,        // granted this cycle
    input  logic                scrub_rsp_valid_i,  // response, cycle after the grant
    input  mem_rsp_t            scrub_rsp_i,        // corr/uncorr flags per half
    // Status and count pulses
    output logic     [    31:0] word_o,             // index of the next word read
    output logic                cnt_word_o,         // a word was read
    output logic                cnt_corr_o,         // ... with a corrected half
    output logic                cnt_uncorr_o,       // ... with an uncorrectable half
    output logic                cnt_pass_o          // the last word of a pass was read
);

  if ((SizeBytes & (SizeBytes - 1)) != 0 || SizeBytes < 8 * 1024) begin : g_size_err
    $error("ib_tcm_scrub: SizeBytes %0d must be a power of two of at least 8 KiB", SizeBytes);
  end
  if ((BaseAddr & (SizeBytes - 1)) != 0) begin : g_base_err
    $error("ib_tcm_scrub: BaseAddr must be aligned to SizeBytes");
  end

  logic [WordW-1:0] word_q;  // next word
  logic [ IntW-1:0] timer_q;  // cycles left before the next request
  logic [ IntW-1:0] reload;  // max(interval, 1) - 1
  logic             gnt;
  logic             last;  // the word requested is the last of the TCM

  assign reload = (interval_i == '0) ? '0 : interval_i - IntW'(1);
  assign gnt    = scrub_valid_o && scrub_gnt_i;
  assign last   = (word_q == WordW'(Words - 1));

  // Interval counter: reloaded while disabled and after each grant, counts down to zero, where
  // the request is made and held until granted.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (!en_i || gnt) begin
      timer_q <= reload;
    end else if (timer_q != '0) begin
      timer_q <= timer_q - IntW'(1);
    end
  end

  // Position: wraps after the last word (Words is a power of two).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (gnt) begin
      word_q <= word_q + WordW'(1);
    end
  end

  assign scrub_valid_o = en_i && (timer_q == '0);

  always_comb begin
    scrub_req_o      = '0;
    scrub_req_o.addr = BaseAddr | {{(29 - WordW) {1'b0}}, word_q, 3'b000};
  end

  assign word_o = 32'(word_q);

  // Count pulses (registered).
  logic cnt_word_q;
  logic cnt_corr_q;
  logic cnt_uncorr_q;
  logic cnt_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_word_q   <= 1'b0;
      cnt_corr_q   <= 1'b0;
      cnt_uncorr_q <= 1'b0;
      cnt_pass_q   <= 1'b0;
    end else begin
      cnt_word_q   <= scrub_rsp_valid_i;
      cnt_corr_q   <= scrub_rsp_valid_i && (scrub_rsp_i.corr != '0);
      cnt_uncorr_q <= scrub_rsp_valid_i && (scrub_rsp_i.uncorr != '0);
      cnt_pass_q   <= gnt && last;
    end
  end

  assign cnt_word_o   = cnt_word_q;
  assign cnt_corr_o   = cnt_corr_q;
  assign cnt_uncorr_o = cnt_uncorr_q;
  assign cnt_pass_o   = cnt_pass_q;

  // Unused fields of the response: the data (the controller writes the correction back).
  logic unused_rsp;
  assign unused_rsp = ^{scrub_rsp_i.rdata, scrub_rsp_i.err};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  logic gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= 1'b0;
    end else begin
      gnt_q <= gnt;
    end
  end

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scrub_valid_o && !scrub_gnt_i && en_i
                   |=> !en_i || (scrub_valid_o && $stable(
      scrub_req_o
  )))
  else $error("ib_tcm_scrub: request withdrawn before its grant");
  a_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_rsp_valid_i == gnt_q)
  else $error("ib_tcm_scrub: response not one cycle after a grant");
  a_req_in_tcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_valid_o |-> ib_in_tcm(
      scrub_req_o.addr, BaseAddr, SizeBytes
  ))
  else $error("ib_tcm_scrub: request outside the TCM");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_scrub
