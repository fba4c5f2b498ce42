// ib_tcm_pkg: constants of the TCM controller (requester indices of its arbitration) and of the
// TCM recovery paths and configuration page (core-local page LPAGE_TCM): scrub interval width and
// reset value, scrub starvation reset value, register offsets.
// Constants only: no logic, no latency, no handshakes.
package ib_tcm_pkg;

  // Requesters of a TCM controller's banks in priority order (index 0 wins): core B, core A, the
  // store-buffer drain, the AXI slave, the write-back of bank 0 and of bank 1, the scrubber.
  localparam int unsigned TcmReqCoreB = 0;
  localparam int unsigned TcmReqCoreA = 1;
  localparam int unsigned TcmReqDrain = 2;
  localparam int unsigned TcmReqAxi = 3;
  localparam int unsigned TcmReqFix0 = 4;
  localparam int unsigned TcmReqFix1 = 5;
  localparam int unsigned TcmReqScrub = 6;
  localparam int unsigned TcmNumReq = 7;
  localparam int unsigned TcmNumBanks = 2;  // interleaved on 64-bit words (address bit 3)

  // Scrub interval register width and reset value (cycles between two scrub reads).
  localparam int unsigned IbScrubIntW = 24;
  localparam logic [IbScrubIntW-1:0] IbScrubIntReset = 24'd4096;

  // TCMs with a scrubber block in the page: 0 ITCM, 1 DTCM.
  localparam int unsigned IbScrubTcms = 2;

  // Register offsets in the page (bytes). The scrubber block of TCM k starts at
  // TcmRegScrubBase + k * TcmRegScrubStride.
  localparam logic [11:0] TcmRegStarve = 12'h000;  // LIMIT [7:0]
  localparam logic [11:0] TcmRegScrubStarve = 12'h004;  // LIMIT [7:0], scrubbers

  // Reset value of the scrubbers' starvation limit (bank cycles a scrub read may lose before it
  // wins its bank).
  localparam logic [7:0] IbScrubStarveReset = 8'd16;
  localparam logic [11:0] TcmRegScrubBase = 12'h010;
  localparam logic [11:0] TcmRegScrubStride = 12'h020;
  localparam logic [4:0] TcmRegScrubCtrl = 5'h00;  // EN [0]
  localparam logic [4:0] TcmRegScrubInterval = 5'h04;  // INTERVAL [23:0]
  localparam logic [4:0] TcmRegScrubPos = 5'h08;  // RO: next word index
  localparam logic [4:0] TcmRegScrubWords = 5'h0C;  // words read
  localparam logic [4:0] TcmRegScrubCorr = 5'h10;  // words with a corrected half
  localparam logic [4:0] TcmRegScrubUncorr = 5'h14;  // words with an uncorrectable half
  localparam logic [4:0] TcmRegScrubPasses = 5'h18;  // completed passes

endpackage : ib_tcm_pkg
