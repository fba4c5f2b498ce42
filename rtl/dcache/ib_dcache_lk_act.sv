// ib_dcache_lk_act: the action of the lookup in stage L1 of the D-cache (combinational).
// Function: from the kind of the request in L1 and the lookup's results (hit, parity, decoded
//   word status, line held by an MSHR or the write-back buffer, victim state, walk way), the
//   decision of the cycle: a read answered, sent to an MSHR, uncached or to wait; a store
//   written, merged into an MSHR, allocated, uncached or to wait; a sequenced operation (AMO,
//   SC, cache-block operation) done, to an MSHR, to the write-back buffer, to the AMO or to
//   wait; a snoop's answer; a walk step; with the MSHR allocation (a refill, ReadShared for a
//   load and ReadUnique otherwise, or the upgrade of a Shared line a store, SC or AMO needs),
//   the invalidation, sharing and write of the hit way, the scrub, the write-back buffer load
//   of a CBO or walk step, and the error event's kind and class. Requests behind a pending
//   read or a waiting store take no action.
// Latency: combinational (ib_dcache_lookup, within stage L1).
// Handshakes: none.
module ib_dcache_lk_act
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned Ways      = Cfg.DcacheWays,
    localparam int unsigned NB        = dc_wb_slots(Cfg),      // write-back lines, snoop line
    localparam int unsigned NbW       = $clog2(NB),
    localparam int unsigned EvL       = dc_wb_lines(Cfg)       // the evict line
) (
    // Clock and reset of the assertions (the module is combinational)
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Cache and request state
    input  logic                     dc_en_i,
    input  logic                     rd_deny_i,       // the read is PMP-denied
    input  logic                     rd_live_i,       // the read answered next has a live uop
    input  logic                     rd_oldest_i,     // ... which is the oldest
    input  logic                     scrub_busy_i,    // the scrub register is full
    // Kind of the request in L1
    input  logic                     read_i,
    input  logic                     read_behind_i,   // behind a pending read
    input  logic                     read_lock_i,     // the read is an LR
    input  logic                     store_i,
    input  logic                     store_behind_i,  // behind a waiting store
    input  logic                     st_drop_i,       // the store's line's upgrade failed
    input  logic                     seq_i,           // sequenced operation
    input  dcs_op_e                  seq_op_i,
    input  logic                     snp_i,
    input  logic                     walk_i,
    input  logic                     aximem_i,        // the address lies in AXI memory
    input  logic                     st_part_i,       // a partial store of its word
    // Lookup: tag compare, parity, decoded hit word
    input  logic                     hit_i,
    input  logic          [Ways-1:0] way_hit_i,
    input  logic          [Ways-1:0] way_perr_i,
    input  logic                     perr_i,          // parity error on a valid way
    input  logic                     hit_single_i,
    input  logic                     hit_double_i,
    input  logic                     hit_dirty_i,
    input  logic                     hit_unique_i,    // the hit line is Exclusive or Modified
    input  logic          [    31:0] hit_word_i,
    // Line held elsewhere, allocation, buffers, uncached path
    input  logic                     in_ms_i,
    input  logic                     in_ms_upg_i,     // ... for an upgrade (CleanUnique)
    input  logic                     in_ms_merge_i,   // ... whose fill takes a store
    input  logic                     in_ms_fbl_i,     // ... which holds the line (its upgrade)
    input  logic                     can_alloc_i,
    input  logic                     can_upg_i,       // an upgrade MSHR may be allocated
    input  logic                     snp_keep_i,      // the snoop is to Shared
    input  logic                     in_wbb_i,
    input  logic          [ NbW-1:0] in_wbb_idx_i,
    input  logic                     wb_full_i,       // no write-back line can be loaded
    input  logic                     el_free_i,       // the evict line can be loaded
    input  logic                     sl_free_i,       // the snoop line can be loaded
    input  logic                     uc_idle_i,
    input  logic                     dev_valid_i,
    // Walk step: the way of the step
    input  logic                     walk_perr_i,
    input  logic                     walk_valid_i,
    input  logic                     walk_dirty_i,
    input  logic                     walk_held_i,
    input  dc_walk_op_e              walk_op_i,
    // Read answer and read decisions
    output logic                     rsp_valid_o,
    output mem_rsp_t                 rsp_o,
    output logic                     ld_resolve_o,
    output logic                     ld_to_wait_o,
    output logic                     ld_to_ms_o,
    output logic                     ld_to_uc_o,
    // Sequenced operation and store decisions
    output logic                     sq_resolve_o,
    output dcs_rsp_t                 sq_rsp_o,
    output logic                     sq_to_wait_o,
    output logic                     sq_to_ms_o,
    output logic                     sq_to_wbb_o,
    output logic                     sq_to_amo_o,
    output logic                     sr_to_wait_o,
    output logic                     sr_resolve_o,
    // Actions on the cache state, the MSHRs and the buffers
    output logic                     scrub_set_o,
    output logic                     alloc_o,
    output logic                     alloc_unique_o,  // the refill asks ReadUnique
    output logic                     upg_o,           // allocate an upgrade of the hit line
    output logic                     alloc_store_o,
    output logic                     merge_o,
    output logic                     inval_hit_o,     // invalidate the hit way
    output logic                     share_hit_o,     // the hit way becomes Shared (clean)
    output logic                     wr_hit_o,        // write the hit way's word
    output logic                     walk_adv_o,
    output logic                     wb_load_act_o,   // a CBO or walk step loads the buffer
    output logic                     uc_rd_o,
    output logic                     uc_wr_o,
    output logic                     snp_load_o,      // a snoop loads the snoop line
    output dc_snp_res_e              snp_res_o,
    output logic          [ NbW-1:0] snp_buf_o,
    // Error event: kind and class
    output logic                     ev_par_o,
    output logic                     ev_ecc_o,
    output ib_err_class_e            ecc_cls_o
);

  logic                    l1_rsp_valid;
  mem_rsp_t                l1_rsp;
  logic                    ld_resolve;  // the read in L1 is answered
  logic                    ld_to_wait;
  logic                    ld_to_ms;
  logic                    ld_to_uc;
  logic                    sq_resolve;  // the sequenced operation is done now
  dcs_rsp_t                sq_rsp;
  logic                    sq_to_wait;
  logic                    sq_to_ms;
  logic                    sq_to_wbb;
  logic                    sq_to_amo;
  logic                    sr_to_wait;
  logic                    sr_resolve;
  logic                    scrub_set;
  logic                    alloc;
  logic                    alloc_unique;
  logic                    upg;
  logic                    share_hit;
  logic                    alloc_store;
  logic                    merge;
  logic                    ev_par;
  logic                    ev_ecc;
  ib_err_class_e           ecc_cls;
  logic                    inval_hit;
  logic                    walk_adv;
  logic                    wr_hit;
  logic                    wb_load_act;
  logic                    snp_load;
  dc_snp_res_e             snp_res;
  logic          [NbW-1:0] snp_buf;

  always_comb begin
    l1_rsp_valid = 1'b0;
    l1_rsp       = '0;
    l1_rsp.rdata = {hit_word_i, hit_word_i};
    ld_resolve   = 1'b0;
    ld_to_wait   = 1'b0;
    ld_to_ms     = 1'b0;
    ld_to_uc     = 1'b0;
    sq_resolve   = 1'b0;
    sq_rsp       = '0;
    sq_rsp.rdata = hit_word_i;
    sq_to_wait   = 1'b0;
    sq_to_ms     = 1'b0;
    sq_to_wbb    = 1'b0;
    sq_to_amo    = 1'b0;
    sr_to_wait   = 1'b0;
    sr_resolve   = 1'b0;
    scrub_set    = 1'b0;
    alloc        = 1'b0;
    alloc_unique = 1'b1;
    upg          = 1'b0;
    share_hit    = 1'b0;
    alloc_store  = 1'b0;
    merge        = 1'b0;
    ev_par       = 1'b0;
    ev_ecc       = 1'b0;
    ecc_cls      = ECLS_CORRECTED;
    inval_hit    = 1'b0;
    wr_hit       = 1'b0;
    walk_adv     = 1'b0;
    wb_load_act  = 1'b0;
    uc_rd_o      = 1'b0;
    uc_wr_o      = 1'b0;
    snp_load     = 1'b0;
    snp_res      = SNP_RES_MISS;
    snp_buf      = in_wbb_idx_i;

    // A parity error on a valid way of the set: that way is invalidated and the lookup repeated.
    if (read_behind_i || store_behind_i) begin
      // Behind a pending read or a waiting store: waits in the controller's second read or
      // store register, no action now.
    end else if (read_i && !rd_live_i) begin
      // No live uop waits for this read (wrong path, flushed, or its answer is dropped): answered
      // at once, no refill, no uncached read, no state change, no error event, so that only the
      // access that commits sees an error and takes its action.
      l1_rsp_valid = 1'b1;
      l1_rsp.err   = 1'b1;
      ld_resolve   = 1'b1;
    end else if ((read_i || store_i || seq_i) && perr_i) begin
      ev_par = 1'b1;
      if (read_i) ld_to_wait = 1'b1;
      if (store_i) sr_to_wait = 1'b1;
      if (seq_i) sq_to_wait = 1'b1;
    end else if (read_i) begin
      if (!aximem_i) begin
        // A read the LSU requested in EX from the base register's region whose address left AXI
        // memory (it drops the answer): answered at once, no bus access, no change of the cache
        // state.
        l1_rsp_valid = 1'b1;
        l1_rsp.err   = 1'b1;
        ld_resolve   = 1'b1;
      end else if (hit_i && !(in_ms_i && in_ms_fbl_i)) begin
        // (The Shared copy of a line whose upgrade holds the core's stores in its MSHR is not
        // read: that MSHR's buffer answers, below.)
        // A hit is looked up whatever the PMP result (it arrives late in the cycle): the
        // pseudo-LRU, the scrub, the invalidation of a clean line with a double error and the
        // error event do not depend on it; only the answer does (a PMP-denied read is answered
        // with an error, and the LSU raises the access fault).
        l1_rsp_valid = 1'b1;
        l1_rsp.err = rd_deny_i;
        l1_rsp.corr = {2{hit_single_i && !rd_deny_i}};
        l1_rsp.uncorr = {2{hit_double_i && !rd_deny_i}};
        ld_resolve = 1'b1;
        scrub_set = hit_single_i && !scrub_busy_i;
        ev_ecc = hit_single_i || hit_double_i;
        ecc_cls = !hit_double_i ? ECLS_CORRECTED : (hit_dirty_i ? ECLS_FATAL : ECLS_UNCORRECTED);
        // An LR of a Shared line starts the line's upgrade when it can (its SC then finds the
        // line unique), and is answered from the line now (not after the late PMP result:
        // a denied LR's upgrade is harmless; never with the line's invalidation below).
        upg = read_lock_i && !hit_unique_i && !hit_double_i && can_upg_i;
        // A clean line with a double-bit error is dropped (its Evict needs the evict line, and
        // no other transaction of the line in flight); else it stays, and a later access
        // finds the error again.
        inval_hit = hit_double_i && !hit_dirty_i && el_free_i && !in_wbb_i && !in_ms_i;
      end else if (rd_deny_i) begin
        // A miss that PMP denies (the LSU raises the access fault): answered at once, no bus
        // access, no change of the cache state.
        l1_rsp_valid = 1'b1;
        l1_rsp.err   = 1'b1;
        ld_resolve   = 1'b1;
      end else if (!dc_en_i) begin
        // Uncached: only for the oldest uop, so that no branch kills it after the bus read; not
        // while the write-back buffer holds the line (the read would pass its write-back).
        if (rd_oldest_i && uc_idle_i && !dev_valid_i && !in_wbb_i) begin
          uc_rd_o  = 1'b1;
          ld_to_uc = 1'b1;
        end else begin
          ld_to_wait = 1'b1;
        end
      end else if (in_ms_i && !in_ms_upg_i) begin
        // The line is being filled: the read is served from that MSHR's fill buffer (overlay
        // merged) once its word's beat has arrived. An upgrade may end without data: a read
        // waits for it.
        ld_to_ms = 1'b1;
      end else if (can_alloc_i) begin
        alloc        = 1'b1;
        alloc_unique = read_lock_i;  // an LR asks for the line unique
        ld_to_ms     = 1'b1;
      end else begin
        ld_to_wait = 1'b1;
      end
    end else if (store_i) begin
      if (st_drop_i) begin
        // The waiting store's upgrade was answered with an error: the store is lost (its
        // memory-side event was fatal) and dropped, as a store merged into a failed refill, and
        // never asks for the upgrade again.
        sr_resolve = 1'b1;
      end else if (!dc_en_i) begin
        // Disabled: written to memory uncached; a line still in the cache (the cache was not
        // cleaned before it was disabled) takes the store too, so that a later write-back does
        // not overwrite it with older data. Not while the write-back buffer holds the line (its
        // write-back would land over the store). Not while an MSHR fills the line either (its
        // refill may have read memory before this write): the store then hits the filled line.
        if (uc_idle_i && !dev_valid_i && !in_wbb_i && !in_ms_i) begin
          uc_wr_o    = 1'b1;
          sr_resolve = 1'b1;
          wr_hit     = (way_hit_i != '0) && !(st_part_i && hit_double_i);
        end else begin
          sr_to_wait = 1'b1;
        end
      end else if (hit_i && hit_unique_i) begin
        // A partial store over an uncorrectable word is dropped: never re-encode bad data.
        sr_resolve = 1'b1;
        wr_hit     = !(st_part_i && hit_double_i);
        ev_ecc     = st_part_i && (hit_single_i || hit_double_i);
        ecc_cls    = hit_double_i ? ECLS_FATAL : ECLS_CORRECTED;
      end else if (in_ms_i && in_ms_merge_i) begin
        merge      = 1'b1;
        sr_resolve = 1'b1;
      end else if (hit_i) begin
        // A Shared line: the store waits for the line's upgrade (CleanUnique), started now
        // when an MSHR is free and no other transaction of the line is in flight.
        upg        = can_upg_i;
        sr_to_wait = 1'b1;
      end else if (in_ms_i) begin
        // An upgrade without the line's data: written once the line is unique.
        sr_to_wait = 1'b1;
      end else if (can_alloc_i) begin
        alloc       = 1'b1;
        alloc_store = 1'b1;
        sr_resolve  = 1'b1;
      end else begin
        sr_to_wait = 1'b1;
      end
    end else if (seq_i) begin
      unique case (seq_op_i)
        DCS_AMO: begin
          if (!dc_en_i) begin
            sq_resolve = 1'b1;
            sq_rsp.err = 1'b1;
          end else if (hit_i) begin
            ev_ecc = hit_single_i || hit_double_i;
            ecc_cls = !hit_double_i ? ECLS_CORRECTED
                    : (hit_dirty_i ? ECLS_FATAL : ECLS_UNCORRECTED);
            if (hit_double_i) begin
              sq_resolve = 1'b1;
              sq_rsp.err = 1'b1;
              inval_hit  = !hit_dirty_i && el_free_i && !in_wbb_i && !in_ms_i;
            end else if (hit_unique_i) begin
              sq_to_amo = 1'b1;
            end else if (can_upg_i) begin
              // A Shared line: its upgrade first, then the AMO is asked again.
              upg      = 1'b1;
              sq_to_ms = 1'b1;
            end else begin
              sq_to_wait = 1'b1;
            end
          end else if (can_alloc_i) begin
            alloc    = 1'b1;
            sq_to_ms = 1'b1;
          end else begin
            sq_to_wait = 1'b1;
          end
        end
        DCS_SC: begin
          if (hit_i && hit_unique_i) begin
            wr_hit     = 1'b1;
            sq_resolve = 1'b1;
          end else if (hit_i && can_upg_i) begin
            // A Shared line: its upgrade first, then the SC is asked again (and fails if a snoop
            // took the line meanwhile: ib_dcache_held).
            upg      = 1'b1;
            sq_to_ms = 1'b1;
          end else if (hit_i || (in_ms_i && dc_en_i)) begin
            sq_to_wait = 1'b1;
          end else begin
            sq_resolve     = 1'b1;
            sq_rsp.sc_fail = 1'b1;
          end
        end
        DCS_CBO_CLEAN, DCS_CBO_FLUSH: begin
          if (!uc_idle_i) begin
            // A posted uncached store (one drained after the cache was enabled may be to the
            // block) reaches memory before the operation is done.
            sq_to_wait = 1'b1;
          end else if (hit_i && hit_dirty_i) begin
            if (wb_full_i || in_wbb_i) begin
              sq_to_wait = 1'b1;
            end else begin
              wb_load_act = 1'b1;
              sq_to_wbb   = 1'b1;
              inval_hit   = (seq_op_i == DCS_CBO_FLUSH);
            end
          end else if (in_ms_i && dc_en_i) begin
            sq_to_wait = 1'b1;
          end else if (hit_i && (seq_op_i == DCS_CBO_FLUSH) && (!el_free_i || in_wbb_i)) begin
            // Its Evict needs the evict line, and follows the line's write-back in flight.
            sq_to_wait = 1'b1;
          end else begin
            inval_hit  = hit_i && (seq_op_i == DCS_CBO_FLUSH);
            sq_to_wbb  = in_wbb_i;
            sq_resolve = !in_wbb_i;
          end
        end
        default: begin  // DCS_CBO_INVAL
          if ((in_ms_i && dc_en_i) || (hit_i && (!el_free_i || in_wbb_i))) begin
            sq_to_wait = 1'b1;
          end else begin
            inval_hit  = hit_i;
            sq_resolve = 1'b1;
          end
        end
      endcase
    end else if (snp_i) begin
      // Snoop: whatever the cache enable (a disabled cache may still hold lines). To Invalid
      // gives the line up, to Shared keeps it Shared: a dirty line is copied into the snoop
      // line for the answer (and is clean from now on), a line a buffer line holds is
      // answered from there (a copy of it in the cache is then clean).
      if (way_perr_i != '0) begin
        ev_par  = 1'b1;
        snp_res = SNP_RES_RETRY;
      end else if ((way_hit_i != '0) && hit_dirty_i) begin
        if (sl_free_i) begin
          snp_load  = 1'b1;
          inval_hit = !snp_keep_i;
          share_hit = snp_keep_i;
          snp_res   = SNP_RES_DATA;
          snp_buf   = NbW'(NB - 1);
        end else begin
          snp_res = SNP_RES_RETRY;
        end
      end else if (in_wbb_i && (32'(in_wbb_idx_i) == EvL)) begin
        snp_res = SNP_RES_MISS;  // its Evict is on its way
      end else if (in_wbb_i) begin
        inval_hit = (way_hit_i != '0) && !snp_keep_i;
        share_hit = (way_hit_i != '0) && snp_keep_i;
        snp_res   = SNP_RES_DATA;
      end else if (way_hit_i != '0) begin
        inval_hit = !snp_keep_i;
        share_hit = snp_keep_i;
        snp_res   = SNP_RES_CLEAN;
      end
    end else if (walk_i) begin
      // One way of one set: write back a dirty line (clean, flush), invalidate (inval, flush).
      walk_adv = 1'b1;
      if (walk_perr_i) begin
        ev_par = 1'b1;
      end else if (walk_valid_i && walk_dirty_i && (walk_op_i != WALK_INVAL)) begin
        if (wb_full_i || walk_held_i) walk_adv = 1'b0;
        else wb_load_act = 1'b1;
      end else if (walk_valid_i && (walk_op_i != WALK_CLEAN) && (!el_free_i || walk_held_i)) begin
        walk_adv = 1'b0;  // the line's Evict needs the evict line, after its write-back
      end
    end
  end

  assign rsp_valid_o    = l1_rsp_valid;
  assign rsp_o          = l1_rsp;
  assign ld_resolve_o   = ld_resolve;
  assign ld_to_wait_o   = ld_to_wait;
  assign ld_to_ms_o     = ld_to_ms;
  assign ld_to_uc_o     = ld_to_uc;
  assign sq_resolve_o   = sq_resolve;
  assign sq_rsp_o       = sq_rsp;
  assign sq_to_wait_o   = sq_to_wait;
  assign sq_to_ms_o     = sq_to_ms;
  assign sq_to_wbb_o    = sq_to_wbb;
  assign sq_to_amo_o    = sq_to_amo;
  assign sr_to_wait_o   = sr_to_wait;
  assign sr_resolve_o   = sr_resolve;
  assign scrub_set_o    = scrub_set;
  assign alloc_o        = alloc;
  assign alloc_unique_o = alloc_unique;
  assign upg_o          = upg;
  assign share_hit_o    = share_hit;
  assign alloc_store_o  = alloc_store;
  assign merge_o        = merge;
  assign inval_hit_o    = inval_hit;
  assign wr_hit_o       = wr_hit;
  assign walk_adv_o     = walk_adv;
  assign wb_load_act_o  = wb_load_act;
  assign snp_load_o     = snp_load;
  assign snp_res_o      = snp_res;
  assign snp_buf_o      = snp_buf;
  assign ev_par_o       = ev_par;
  assign ev_ecc_o       = ev_ecc;
  assign ecc_cls_o      = ecc_cls;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Two MSHRs never hold the same line.
  a_alloc_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc || upg) |-> !in_ms_i);
  // An upgrade is of a Shared line; a store, SC or AMO writes only a unique line.
  a_upg_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upg |-> hit_i && !hit_unique_i);
  a_write_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_hit || sq_to_amo) && dc_en_i |-> hit_unique_i);
  // Only the waiting store's replay is dropped.
  a_drop_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_drop_i |-> store_i);
  // A snoop takes a dirty line only into the idle snoop line.
  a_snp_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_load |-> sl_free_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_lk_act
