// ib_dcache_held: the requests the D-cache lookup stage holds between lookups.
// Function: the answer of the sequenced port and its hold: an operation is answered from its
//   lookup (performed, failed or faulted) or with "again" once the cache has started what it
//   needs (a refill, a write-back, the FENCE.I walk) or found its line busy; the hold then keeps
//   the port closed until that has ended (and keeps a refill error for the AMO's next lookup).
//   Also the AMO old word for the engine's write in the next cycle, the stores waiting for a
//   replay (two, in order) with the drop of one whose line's upgrade failed, and the corrected
//   word of a read to scrub. Set from the action of stage L1 (ib_dcache_lookup), read by stage
//   L0 (ib_dcache_l0) for its replays and grants.
// Latency: registers only; the sequenced answer one cycle after its lookup (after the AMO's
//   write), the FENCE.I clean's one cycle after its grant.
// Handshakes: none (ib_dcache_ctrl's takes and the engine's scrub take and cancel).
// Every output is registered except ms_st_wait_o (the waiting store's and the MSHRs' registers).
module ib_dcache_held
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned Mshrs  = Cfg.DcacheMshrs,
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned MsW    = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Sequenced port: request taken in L0 (lookup) or without lookup (FENCE.I clean)
    input dcs_req_t dcs_req_i,
    input logic dcs_take_i,
    input logic dcs_all_take_i,
    input logic any_dirty_i,
    input logic hold_ok_i,  // nothing holds the held line now
    output logic sq_pend_o,  // taken, not answered
    output logic hold_o,  // the port waits for a hold to end
    output logic fill_err_o,  // the held AMO's refill failed, or the
                              // held SC's upgrade failed or lost
    output logic [DcLineW-1:0] fill_err_line_o,
    output dcs_req_t sq_req_o,
    output logic dcs_done_o,  // answer of the sequenced port
    output dcs_rsp_t dcs_rsp_o,
    // Stage L1: the request in it and the action of its lookup
    input logic [31:0] l1_addr_i,
    input logic [7:0] l1_be_i,
    input logic [63:0] l1_wdata_i,
    input logic l1_user_i,
    input logic l1_sq_i,
    input logic sq_resolve_i,
    input dcs_rsp_t sq_rsp_i,
    input logic sq_to_wait_i,
    input logic sq_to_ms_i,
    input logic sq_to_wbb_i,
    input logic sq_to_amo_i,
    input logic [MsW-1:0] free_idx_i,
    input logic [31:0] hit_word_i,
    input logic [1:0] hit_way_i,
    input logic l1_store_i,
    input logic l1_st_rep_i,  // the store in L1 is a replay
    input logic l1_store_behind_i,
    input logic sr_to_wait_i,
    input logic scrub_set_i,
    input logic wr_hit_i,  // L1 writes a data RAM
    // Completions the pending operation waits for
    input logic [Mshrs-1:0] fill_done_i,
    input logic [Mshrs-1:0] ms_fill_err_i,
    input logic [Mshrs-1:0] ms_fill_lost_i,  // an upgrade lost its line to a snoop
    // The MSHRs' lines and upgrades, and the waiting store's drop after a failed upgrade
    input logic [Mshrs-1:0] ms_active_i,
    input logic [Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input logic [Mshrs-1:0] ms_upg_i,  // the MSHR's request is an upgrade
    output logic [Mshrs-1:0] ms_st_wait_o,  // the waiting store waits for MSHR i
    output logic st_drop_o,  // the waiting store's lookup drops it
    input logic wb_busy_i,
    input logic walk_active_i,
    input logic uc_idle_i,  // the uncached path holds no transfer
    // Waiting stores
    output logic sr_pend_o,
    output logic sr1_o,
    output logic [31:0] sr_addr_o,
    output logic [7:0] sr_be_o,
    output logic [63:0] sr_data_o,
    output logic sr_user_o,
    // AMO result for the engine
    output logic amo_o,
    output logic [31:0] amo_old_o,
    output logic [31:0] amo_src_o,
    output ib_amo_op_e amo_op_o,
    output logic [IndexW-1:0] amo_index_o,
    output logic [DcRowW-1:0] amo_row_o,
    output logic amo_half_o,
    output logic [1:0] amo_way_o,
    // Corrected word to scrub
    output logic scrub_o,
    output logic [IndexW-1:0] scrub_index_o,
    output logic [DcRowW-1:0] scrub_row_o,
    output logic scrub_half_o,
    output logic [1:0] scrub_way_o,
    output logic [31:0] scrub_word_o,
    input logic scrub_take_i,
    input logic scrub_cancel_i  // a data write since
);

  // Sequenced operation taken and not answered, and the hold after an answer "again".
  logic                   sq_pend_q;
  logic                   hd_wait_q;  // until no MSHR or buffer line holds the line
  logic                   hd_ms_q;  // until the refill of MSHR sq_ms_idx_q has ended, then wait
  logic     [    MsW-1:0] sq_ms_idx_q;
  logic                   hd_wbb_q;  // until the write-back buffer is idle
  logic                   hd_walk_q;  // until the walk has ended and the buffer is idle
  logic                   hd_uc_q;  // until the uncached path is idle (a posted store's B)
  logic                   ferr_q;  // the held AMO's refill (SC's upgrade) failed: its next lookup
                                   // faults (fails)
  logic     [DcLineW-1:0] ferr_line_q;
  dcs_req_t               sq_req_q;
  // Store waiting for a replay.
  logic                   sr_pend_q;
  logic     [       31:0] sr_addr_q;
  logic     [        7:0] sr_be_q;
  logic     [       63:0] sr_data_q;
  logic                   sr_user_q;
  logic                   sr1_q;
  logic     [       31:0] sr1_addr_q;
  logic     [        7:0] sr1_be_q;
  logic     [       63:0] sr1_data_q;
  logic                   sr1_user_q;
  // AMO old word for the engine's write in the next cycle.
  logic                   amo_q;
  logic     [       31:0] amo_old_q;
  logic     [ IndexW-1:0] amo_index_q;
  logic     [ DcRowW-1:0] amo_row_q;
  logic                   amo_half_q;
  logic     [        1:0] amo_way_q;
  // Corrected word to scrub.
  logic                   scrub_q;
  logic     [ IndexW-1:0] scrub_index_q;
  logic     [ DcRowW-1:0] scrub_row_q;
  logic                   scrub_half_q;
  logic     [        1:0] scrub_way_q;
  logic     [       31:0] scrub_word_q;
  // Registered answer of the sequenced port.
  logic                   done_q;
  dcs_rsp_t               done_rsp_q;

  logic     [ IndexW-1:0] l1_index;
  logic     [ DcRowW-1:0] l1_row;
  logic                   l1_half;

  assign l1_index = l1_addr_i[DcOffW+:IndexW];
  assign l1_row   = l1_addr_i[4:3];
  assign l1_half  = l1_addr_i[2];

  // ---------------------------------------------------------------------------------------------
  // Answer of the sequenced port, its hold, the AMO write
  // ---------------------------------------------------------------------------------------------
  // A taken operation is answered by its lookup: resolved (done, failed or faulted), an AMO hit
  // (done after the engine's write in the next cycle), or not performed ("again": the lookup
  // allocated the refill, copied the dirty line to the write-back buffer, or found the line or
  // the resources it needs busy). The FENCE.I clean is answered in the cycle after its grant:
  // done when no line is dirty and the write-back buffer is idle, else "again" (its walk started
  // with the grant). After "again" the hold keeps the port closed until what it waits for has
  // ended; the requester then asks again, and the operation finds that work done. A CBO clean
  // or flush and the FENCE.I clean that wait for a posted uncached store hold until the
  // uncached path is idle, not until their line is free: asked again before its B they would
  // only be answered "again" once more.
  logic     l1_again;
  logic     all_again;
  logic     sq_cbo_wb;  // the operation in L1 is a CBO clean or flush
  logic     l1_uc_wait;  // it waits for the uncached path
  logic     ms_end;
  logic     hd_end;
  logic     done_d;
  dcs_rsp_t done_rsp_d;

  assign l1_again = l1_sq_i && !sq_resolve_i && !sq_to_amo_i;
  // FENCE.I clean: done once no line is dirty, the write-back buffer is idle and no posted
  // uncached store is still on its way to memory.
  assign all_again = any_dirty_i || wb_busy_i || !uc_idle_i;
  assign ms_end = hd_ms_q && fill_done_i[sq_ms_idx_q];
  assign hd_end    = (hd_wait_q && hold_ok_i) || (hd_wbb_q && !wb_busy_i)
                  || (hd_walk_q && !walk_active_i && !wb_busy_i) || (hd_uc_q && uc_idle_i);
  // The lookup sends a CBO clean or flush to wait first of all when the uncached path is busy
  // (the same uc_idle_i in the same cycle), so that wait is the uncached path's.
  assign sq_cbo_wb = (sq_req_q.op == DCS_CBO_CLEAN) || (sq_req_q.op == DCS_CBO_FLUSH);
  assign l1_uc_wait = sq_to_wait_i && sq_cbo_wb && !uc_idle_i;

  always_comb begin
    done_d     = 1'b0;
    done_rsp_d = '0;
    if (l1_sq_i && sq_resolve_i) begin
      done_d     = 1'b1;
      done_rsp_d = sq_rsp_i;
    end else if (l1_again) begin
      done_d           = 1'b1;
      done_rsp_d.again = 1'b1;
    end else if (amo_q) begin
      done_d           = 1'b1;
      done_rsp_d.rdata = amo_old_q;
    end else if (dcs_all_take_i) begin
      done_d           = 1'b1;
      done_rsp_d.again = all_again;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_pend_q <= 1'b0;
      hd_wait_q <= 1'b0;
      hd_ms_q   <= 1'b0;
      hd_wbb_q  <= 1'b0;
      hd_walk_q <= 1'b0;
      hd_uc_q   <= 1'b0;
      ferr_q    <= 1'b0;
      amo_q     <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      done_q <= done_d;
      amo_q  <= l1_sq_i && sq_to_amo_i;
      if (dcs_take_i) sq_pend_q <= 1'b1;
      else if (done_d) sq_pend_q <= 1'b0;
      if (hd_end) begin
        hd_wait_q <= 1'b0;
        hd_wbb_q  <= 1'b0;
        hd_walk_q <= 1'b0;
        hd_uc_q   <= 1'b0;
      end
      // After the refill the hold waits, as for a busy line, until no MSHR holds the line.
      if (ms_end) begin
        hd_ms_q   <= 1'b0;
        hd_wait_q <= !ms_fill_err_i[sq_ms_idx_q];
      end
      if (l1_again) begin
        hd_wait_q <= sq_to_wait_i && !l1_uc_wait;
        hd_uc_q   <= l1_uc_wait;
        hd_ms_q   <= sq_to_ms_i;
        hd_wbb_q  <= sq_to_wbb_i;
      end
      if (dcs_all_take_i) begin
        hd_walk_q <= any_dirty_i;
        hd_wbb_q  <= !any_dirty_i && wb_busy_i;
        hd_uc_q   <= !any_dirty_i && !wb_busy_i && !uc_idle_i;
      end
      // A refill error is kept for the next lookup of the sequenced port (which faults if it is
      // an AMO of that line); a successful refill leaves the line in the cache.
      if (l1_sq_i) ferr_q <= 1'b0;
      if (ms_end && (ms_fill_err_i[sq_ms_idx_q]
                     || (ms_fill_lost_i[sq_ms_idx_q] && (sq_req_q.op == DCS_SC)))) begin
        ferr_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dcs_take_i || dcs_all_take_i) sq_req_q <= dcs_req_i;
    if (l1_sq_i) sq_ms_idx_q <= free_idx_i;
    if (ms_end) ferr_line_q <= sq_req_q.addr[31:DcOffW];
    if (l1_sq_i && sq_to_amo_i) begin
      amo_old_q   <= hit_word_i;
      amo_index_q <= l1_index;
      amo_row_q   <= l1_row;
      amo_half_q  <= l1_half;
      amo_way_q   <= hit_way_i;
    end
    if (done_d) done_rsp_q <= done_rsp_d;
  end

  assign dcs_done_o  = done_q;
  assign dcs_rsp_o   = done_rsp_q;
  assign amo_o       = amo_q;
  assign amo_old_o   = amo_old_q;
  assign amo_src_o   = sq_req_q.wdata;
  assign amo_op_o    = sq_req_q.amo_op;
  assign amo_index_o = amo_index_q;
  assign amo_row_o   = amo_row_q;
  assign amo_half_o  = amo_half_q;
  assign amo_way_o   = amo_way_q;

  // ---------------------------------------------------------------------------------------------
  // Store waiting for a replay
  // ---------------------------------------------------------------------------------------------
  // The waiting store stays in sr_*_q until its replay is written, merged or allocated; a store
  // granted in the cycle the first one started to wait follows it in sr1_*_q (stores in order).
  logic sr_pop;
  logic sr_take;

  assign sr_pop  = l1_store_i && l1_st_rep_i && !sr_to_wait_i;
  assign sr_take = l1_store_i && !l1_st_rep_i && !l1_store_behind_i && sr_to_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sr_pend_q <= 1'b0;
      sr1_q     <= 1'b0;
    end else begin
      if (sr_pop) begin
        sr_pend_q <= sr1_q;
        sr1_q     <= 1'b0;
      end
      if (sr_take) sr_pend_q <= 1'b1;
      if (l1_store_behind_i) sr1_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sr_take) begin
      sr_addr_q <= l1_addr_i;
      sr_be_q   <= l1_be_i;
      sr_data_q <= l1_wdata_i;
      sr_user_q <= l1_user_i;
    end else if (sr_pop) begin
      sr_addr_q <= sr1_addr_q;
      sr_be_q   <= sr1_be_q;
      sr_data_q <= sr1_data_q;
      sr_user_q <= sr1_user_q;
    end
    if (l1_store_behind_i) begin
      sr1_addr_q <= l1_addr_i;
      sr1_be_q   <= l1_be_i;
      sr1_data_q <= l1_wdata_i;
      sr1_user_q <= l1_user_i;
    end
  end

  // The waiting store waits for the upgrade (CleanUnique) of an MSHR that holds its line. If
  // that upgrade is answered with an error the store cannot be performed: its memory-side
  // event is fatal (ms_st_wait_o), and the store's next lookup drops it (st_drop_o) instead of
  // asking for the upgrade again, so an L2 that fails every upgrade of the line cannot keep it
  // waiting. The flag belongs to the store in sr_*_q, which leaves only with its replay.
  logic [Mshrs-1:0] ms_st_wait;
  logic             st_drop_q;

  always_comb begin
    for (int unsigned i = 0; i < Mshrs; i++) begin
      ms_st_wait[i] = sr_pend_q && ms_active_i[i] && ms_upg_i[i]
                   && (ms_line_i[i] == sr_addr_q[31:DcOffW]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) st_drop_q <= 1'b0;
    else if (sr_pop) st_drop_q <= 1'b0;
    else if ((fill_done_i & ms_fill_err_i & ms_st_wait) != '0) st_drop_q <= 1'b1;
  end

  assign ms_st_wait_o = ms_st_wait;
  assign st_drop_o    = st_drop_q;

  // ---------------------------------------------------------------------------------------------
  // Scrub of a corrected read word (dropped when a data write may have changed it)
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= 1'b0;
    end else begin
      if (scrub_take_i || scrub_cancel_i || wr_hit_i) scrub_q <= 1'b0;
      if (scrub_set_i) scrub_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_set_i) begin
      scrub_index_q <= l1_index;
      scrub_row_q   <= l1_row;
      scrub_half_q  <= l1_half;
      scrub_way_q   <= hit_way_i;
      scrub_word_q  <= hit_word_i;
    end
  end

  assign scrub_o         = scrub_q;
  assign scrub_index_o   = scrub_index_q;
  assign scrub_row_o     = scrub_row_q;
  assign scrub_half_o    = scrub_half_q;
  assign scrub_way_o     = scrub_way_q;
  assign scrub_word_o    = scrub_word_q;

  assign sq_pend_o       = sq_pend_q;
  assign hold_o          = hd_wait_q || hd_ms_q || hd_wbb_q || hd_walk_q || hd_uc_q;
  assign fill_err_o      = ferr_q;
  assign fill_err_line_o = ferr_line_q;
  assign sq_req_o        = sq_req_q;
  assign sr_pend_o       = sr_pend_q;
  assign sr1_o           = sr1_q;
  assign sr_addr_o       = sr_addr_q;
  assign sr_be_o         = sr_be_q;
  assign sr_data_o       = sr_data_q;
  assign sr_user_o       = sr_user_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_two_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1_store_behind_i |-> !sr1_q);
  a_store_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1_store_i && l1_st_rep_i |-> sr_pend_q);
  // The sequenced port is used one operation at a time, and not while a hold lasts.
  a_seq_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1_sq_i |-> sq_pend_q);
  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dcs_take_i || dcs_all_take_i) |-> !sq_pend_q && !done_q && !hold_o);
  // An answer "again" leaves a hold (or one that has already ended: a free line) with exactly
  // one reason: hd_end ends a wait and a write-back-buffer hold on either one's end, so a second
  // reason would end the hold before its cause.
  a_again_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1_again |-> $onehot(
      {sq_to_wait_i, sq_to_ms_i, sq_to_wbb_i}
  ));
  // Only a CBO clean or flush and the FENCE.I clean wait for the uncached path.
  a_uc_hold_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hd_uc_q |-> (sq_req_q.op inside {
      DCS_CBO_CLEAN, DCS_CBO_FLUSH, DCS_CLEAN_ALL}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_held
