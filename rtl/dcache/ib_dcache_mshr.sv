// ib_dcache_mshr: one miss status holding register of the D-cache with its fill buffer and store
//   overlay.
// Function: allocated by the lookup stage with the line, the way (the victim, or the Shared
//   line's way for an upgrade), the critical word, the request (ReadShared for a load miss,
//   ReadUnique for a store, AMO or LR miss, CleanUnique for an upgrade of a Shared line) and
//   optionally a store; requests one WRAP line transfer starting at the critical beat;
//   collects the beats in the fill buffer with an arrived and an error flag per beat; serves
//   the word fb_word_i of a read bound to it (fb_valid_o once that word's beat has arrived,
//   overlay merged); merges later stores to the line into the overlay (byte enables over the
//   line); when every beat has arrived, asks the maintenance engine to write the line
//   (fill_req_o) and gives it row by row with the overlay merged; freed by fill_done_i. A bus
//   error or timeout on any beat marks the fill as failed (the line is not written); a timeout
//   marks every beat still owed as arrived with an error. A good beat granted Modified makes
//   the line dirty as a store does (has_store_o: the engine writes it dirty); the grant of the
//   first good beat tells whether the line is installed Shared (fill_shared_o). An upgrade
//   answered by a completion (granted Exclusive) asks the engine to make the line unique
//   (fill_upg_o); answered by data (a snoop took the line meanwhile), it fills as a ReadUnique.
//   A store merges into the overlay of any fill (merge_ok_o; not of an upgrade without line
//   data): a ReadShared granted Shared with stores is installed Shared without them, and the
//   MSHR then asks CleanUnique for the line and holds it (fb_line_o: reads of the line are
//   served from the buffer, overlay merged, and stores merge) until the upgrade's answer, when
//   the engine writes the line with the overlay, unique and dirty. A to-Invalid snoop of the
//   line meanwhile (snp_take_i) marks the buffer's beats stale: the data answer refills them.
// Latency: AR requested the cycle after allocation; fb_valid_o from registers, the cycle after
//   the word's beat is presented (two cycles after its R handshake); fill_req_o the cycle after
//   the last beat.
// Handshakes: ar_valid_o/ar_gnt_i (AR taken into the master's register); R beats never
//   back-pressured (the buffer has room for every beat of the burst).
module ib_dcache_mshr
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned AxiDw = Cfg.AxiDataWidth
) (
    input logic clk_i,
    input logic rst_ni,
    // Allocation (lookup stage)
    input logic alloc_i,
    input logic [DcLineW-1:0] alloc_line_i,
    input logic [1:0] alloc_way_i,
    input logic [2:0] alloc_word_i,  // critical 32-bit word in the line
    input logic alloc_user_i,
    input logic snp_take_i,  // a to-Invalid snoop takes the line
    input ib_coh_pkg::coh_req_op_e alloc_op_i,  // ReadShared, ReadUnique or CleanUnique
    // Store into the overlay (with the allocation, or a later store to the line)
    input logic store_i,
    input logic [DcRowW-1:0] store_row_i,
    input logic [7:0] store_be_i,
    input logic [63:0] store_data_i,
    // AXI read address
    output logic ar_valid_o,
    output logic [31:0] ar_addr_o,
    output logic ar_user_o,
    output ib_coh_pkg::coh_req_op_e ar_op_o,
    input logic ar_gnt_i,
    // AXI read data of this MSHR's ID (registered by the master)
    input logic r_valid_i,
    input logic [AxiDw-1:0] r_data_i,
    input logic r_err_i,  // SLVERR, DECERR or timeout
    input logic r_last_i,
    input logic r_comp_i,  // the answer is a completion (an upgrade's)
    input logic r_mod_i,  // granted Modified: the line arrives dirty
    input logic r_shared_i,  // granted Shared
    // Fill-buffer read: the word of the pending read bound to this MSHR
    input logic [2:0] fb_word_i,  // 32-bit word in the line
    output logic fb_valid_o,  // its beat has arrived (registered terms)
    output logic [31:0] fb_data_o,  // overlay merged
    output logic fb_err_o,  // its beat had a bus error or timed out
    // Fill write by the maintenance engine
    output logic fill_req_o,  // every beat arrived
    output logic fill_err_o,  // a beat failed: do not write the line
    output logic fill_upg_o,  // an upgrade granted without data
    output logic fill_shared_o,  // the line is granted Shared
    output logic fill_lost_o,  // an upgrade answered by data (line lost)
    input logic [DcRowW-1:0] fill_row_i,
    output logic [63:0] fill_data_o,  // row fill_row_i, overlay merged
    input logic fill_done_i,  // line written or dropped: free
    // Status
    output logic active_o,
    output logic [DcLineW-1:0] line_o,
    output logic [1:0] way_o,
    output logic has_store_o,  // the line is dirty: a store, or granted Modified
    output logic upg_o,  // the request is an upgrade (CleanUnique)
    output logic merge_ok_o,  // a store may merge into the overlay
    output logic fb_line_o,  // the buffer holds the line for its upgrade
    output logic beat_err_o  // a beat failed in this cycle
);

  if (AxiDw != 32 && AxiDw != 64) begin : g_chk_dw
    $error("ib_dcache_mshr: AxiDataWidth must be 32 or 64");
  end

  localparam int unsigned Beats = (DcLineBytes * 8) / AxiDw;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned BeatBytesLog2 = $clog2(AxiDw / 8);
  localparam int unsigned WordsPerBeat = AxiDw / 32;

  typedef enum logic [1:0] {
    MS_IDLE,
    MS_AR,    // AR requested, not yet taken
    MS_FILL,  // beats arriving
    MS_WRITE  // every beat in: waiting for the engine's fill write
  } ms_state_e;

  ms_state_e state_q;
  ms_state_e state_d;
  logic [DcLineW-1:0] line_q;
  logic [1:0] way_q;
  logic user_q;
  logic [BeatW-1:0] beat_q;  // position of the next beat
  logic [Beats-1:0] arr_q;  // beat arrived
  logic [Beats-1:0] berr_q;  // beat failed
  logic err_q;
  logic has_store_q;
  ib_coh_pkg::coh_req_op_e op_q;
  logic granted_q;  // a good data beat or the completion has arrived
  logic shared_q;  // ... granted Shared
  logic upg_q;  // the upgrade was granted by a completion
  logic fbl_q;  // the upgrade of a fill granted Shared with stores: the buffer holds the line
  logic chain;  // the fill ends in its upgrade
  logic [DcLineBytes*8-1:0] buf_q;
  logic [DcLineBytes-1:0] ov_be_q;
  logic [DcLineBytes*8-1:0] ov_data_q;
  logic [BeatW-1:0] crit_beat;
  logic beat;  // a data beat
  logic comp;  // a completion (upgrade granted, or its error)

  assign chain     = (op_q == ib_coh_pkg::COH_READ_SHARED) && shared_q && has_store_q && !err_q;
  assign beat      = r_valid_i && (state_q == MS_FILL) && !r_comp_i;
  assign comp      = r_valid_i && (state_q == MS_FILL) && r_comp_i;
  assign crit_beat = BeatW'(alloc_word_i >> $clog2(WordsPerBeat));

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      MS_IDLE:  if (alloc_i) state_d = MS_AR;
      MS_AR:    if (ar_gnt_i) state_d = MS_FILL;
      MS_FILL:  if ((beat && r_last_i) || comp) state_d = MS_WRITE;
      MS_WRITE: if (fill_done_i) state_d = chain ? MS_AR : MS_IDLE;
      default:  state_d = MS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= MS_IDLE;
      arr_q       <= '0;
      berr_q      <= '0;
      err_q       <= 1'b0;
      has_store_q <= 1'b0;
      ov_be_q     <= '0;
      op_q        <= ib_coh_pkg::COH_READ_SHARED;
      granted_q   <= 1'b0;
      shared_q    <= 1'b0;
      upg_q       <= 1'b0;
      fbl_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      if (alloc_i) begin
        arr_q       <= '0;
        berr_q      <= '0;
        err_q       <= 1'b0;
        has_store_q <= store_i;
        ov_be_q     <= '0;
        op_q        <= alloc_op_i;
        granted_q   <= 1'b0;
        shared_q    <= 1'b0;
        upg_q       <= 1'b0;
        fbl_q       <= 1'b0;
      end
      // A fill granted Shared with stores installed: its upgrade follows (its acknowledge
      // first: the memory side holds the request until then), the line's beats kept.
      if (fill_done_i && chain) begin
        op_q      <= ib_coh_pkg::COH_CLEAN_UNIQUE;
        fbl_q     <= 1'b1;
        granted_q <= 1'b0;
        shared_q  <= 1'b0;
      end
      if (snp_take_i && fbl_q) begin
        arr_q  <= '0;
        berr_q <= '0;
      end
      // The grant of the first good beat holds for the line; a completion answers an upgrade.
      if (beat && !r_err_i && !granted_q) begin
        granted_q <= 1'b1;
        shared_q  <= r_shared_i;
      end
      if (comp) begin
        granted_q <= 1'b1;
        upg_q     <= 1'b1;
        if (r_err_i) err_q <= 1'b1;
      end
      // The last beat (or a timeout, which comes as a failed last beat) ends the burst: every beat
      // not arrived by then failed.
      if (beat) begin
        arr_q[beat_q]  <= 1'b1;
        berr_q[beat_q] <= r_err_i;
        if (r_last_i) begin
          arr_q  <= '1;
          berr_q <= berr_q | (~arr_q & ~(Beats'(1) << beat_q)) | (Beats'(r_err_i) << beat_q);
        end
        if (r_err_i) err_q <= 1'b1;
        if (r_mod_i && !r_err_i) has_store_q <= 1'b1;
      end
      if (store_i) begin
        has_store_q               <= 1'b1;
        ov_be_q[store_row_i*8+:8] <= (alloc_i ? 8'h00 : ov_be_q[store_row_i*8+:8]) | store_be_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q <= alloc_line_i;
      way_q  <= alloc_way_i;
      user_q <= alloc_user_i;
      beat_q <= crit_beat;
    end else if (beat) begin
      beat_q <= beat_q + BeatW'(1);
    end
    if (beat) buf_q[beat_q*AxiDw+:AxiDw] <= r_data_i;
    if (store_i) begin
      for (int unsigned b = 0; b < 8; b++) begin
        if (store_be_i[b]) ov_data_q[store_row_i*64+b*8+:8] <= store_data_i[b*8+:8];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign ar_valid_o = (state_q == MS_AR);
  assign ar_addr_o  = {line_q, 5'(0)} | (32'(beat_q) << BeatBytesLog2);
  assign ar_user_o  = user_q;

  // Fill-buffer read: the word's beat, its flags and the word with the overlay merged.
  logic [BeatW-1:0] fb_beat;

  assign fb_beat    = BeatW'(fb_word_i >> $clog2(WordsPerBeat));
  assign fb_valid_o = arr_q[fb_beat];
  assign fb_err_o   = berr_q[fb_beat];

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      fb_data_o[b*8+:8] = ov_be_q[fb_word_i*4+b] ? ov_data_q[fb_word_i*32+b*8+:8]
                                                  : buf_q[fb_word_i*32+b*8+:8];
    end
  end

  assign fill_req_o    = (state_q == MS_WRITE);
  assign fill_err_o    = err_q;
  assign fill_upg_o    = upg_q && !fbl_q;
  assign fill_shared_o = shared_q;
  assign fill_lost_o   = (op_q == ib_coh_pkg::COH_CLEAN_UNIQUE) && !upg_q && !fbl_q;
  assign fb_line_o     = fbl_q;
  assign ar_op_o       = op_q;

  // A fill granted Shared is installed without the overlay (its stores wait for the upgrade).
  always_comb begin
    for (int unsigned b = 0; b < 8; b++) begin
      fill_data_o[b*8+:8] = (ov_be_q[fill_row_i*8+b] && !shared_q)
                          ? ov_data_q[fill_row_i*64+b*8+:8] : buf_q[fill_row_i*64+b*8+:8];
    end
  end

  assign active_o    = (state_q != MS_IDLE);
  assign line_o      = line_q;
  assign way_o       = way_q;
  assign has_store_o = has_store_q;
  assign upg_o       = (op_q == ib_coh_pkg::COH_CLEAN_UNIQUE) && !fbl_q;
  assign beat_err_o  = (beat || comp) && r_err_i;
  // A store merges into any fill, and into the upgrade of a fill that holds the line.
  assign merge_ok_o  = !upg_o;


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> state_q == MS_IDLE);
  a_store_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_i && !alloc_i |-> state_q inside {MS_AR, MS_FILL, MS_WRITE});
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> state_q == MS_FILL);
  // Only an upgrade is answered by a completion; a store merges only where the line's data
  // will be written.
  a_comp_upgrade :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_i && r_comp_i |-> op_q == ib_coh_pkg::COH_CLEAN_UNIQUE);
  a_alloc_store_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_i && alloc_i |-> alloc_op_i == ib_coh_pkg::COH_READ_UNIQUE);
  a_merge_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_i && !alloc_i |-> merge_ok_o);
  // Cover points of the upgrades: granted by a completion, answered by data, the upgrade of a
  // fill granted Shared with stores, and a snoop taking that line meanwhile.
  c_upg_comp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comp && !r_err_i && !fbl_q);
  c_upg_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    beat && r_last_i && (op_q == ib_coh_pkg::COH_CLEAN_UNIQUE) && !fbl_q);
  c_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_done_i && chain);
  c_chain_comp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comp && !r_err_i && fbl_q);
  c_chain_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snp_take_i && fbl_q);
  a_fill_done_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_done_i |-> state_q == MS_WRITE);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_mshr
