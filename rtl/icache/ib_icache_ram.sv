// ib_icache_ram: the RAM side of the I-cache: the one-action-per-cycle arbitration of the tag and
// data RAMs (ib_icache_arrays), the tag compare of both tag copies (ib_icache_lookup), the
// allocation of a filled line (tag read, victim, write; pseudo-LRU bits), the tag-parity
// injection and the recovery of parity errors (invalidation write, error events).
// Priority, one action per cycle: walk write, invalidation write, read of a restart target,
// allocation (tag read in cycle a, write in a + 1 or, when a restart's read takes that cycle,
// later from the registered victim), replay read of L, read of the new request, line-invalidate
// probe, prefetch probe. RAM outputs are valid in the cycle after the read (owner: the last
// read); the lookup results are combinational from them (the tag compare of the owner's tag).
// The grants (op_*_o) are combinational from the requests of the cycle. Error events and the
// injection acknowledge are registered.
module ib_icache_ram
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned Ways   = Cfg.IcacheWays,
    localparam int unsigned Ent    = Cfg.AxiMaxReads,
    localparam int unsigned EntW   = (Ent > 1) ? $clog2(Ent) : 1,
    localparam int unsigned IndexW = ic_index_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned TagW   = ic_tag_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned Dets   = IbErrIcDets
) (
    // Clock and reset
    input  logic                            clk_i,             // clock
    input  logic                            rst_ni,            // reset, active low
    // Lookup stage L and the new request
    input  logic                            needs_read_i,      // L wants its replay read
    input  logic                            l_rd_i,            // L's read is the last one
    input  logic                            l_dbl_i,           // L: lower block of a double
    input  logic                            l_nrd_i,           // L's read took the next set
    input  logic          [ IcBlkAddrW-1:0] l_addr_i,          // L's block address
    input  logic          [       TagW-1:0] nxt_tag_i,         // the block after it:
    input  logic          [            1:0] nxt_blk_i,         // tag, block in the line
    input  logic                            perr_now_i,        // L found a parity error
    input  logic                            hit_i,             // L hit (pseudo-LRU)
    input  logic                            new_read_i,        // cacheable new request
    input  logic                            new_dbl_i,         // it is a double grant
    input  logic                            new_nxt_i,         // in the last block
    input  logic          [     IndexW-1:0] new_index_i,       // its set
    input  logic                            flush_i,           // fetch restart
    input  logic                            p_valid_i,         // P holds a request
    input  logic                            maint_pulse_i,     // maintenance pulse
    output logic                            op_replay_o,       // L's replay read
    output logic                            op_new_o,          // the new request's read
    output logic                            nxt_o,             // read took the next set
    output logic                            inv_pend_o,        // invalidation pending
    // Lookup results (RAM outputs of the last read)
    output logic          [       Ways-1:0] tag_perr_o,        // of L's set, both copies
    output logic          [       Ways-1:0] match_o,           // per way: line held
    output logic                            hit_o,             // some way holds it
    output logic          [           63:0] data_o,            // L's block, hit way
    output logic                            data_perr_o,       // its parity error
    output logic                            hi_hit_o,          // upper block hits
    output logic          [           63:0] hi_data_o,         // upper block
    output logic                            hi_perr_o,         // its tag or data parity
    // Maintenance: walk, line invalidate
    input  logic                            walk_i,            // walk write
    input  logic          [     IndexW-1:0] walk_index_i,
    input  logic                            linv_probe_req_i,  // line-invalidate probe
    output logic                            linv_probe_gnt_o,
    input  logic                            linv_check_i,      // probe outputs checked
    input  logic          [       TagW-1:0] linv_tag_i,
    input  logic          [     IndexW-1:0] linv_index_i,
    input  logic                            linv_wr_req_i,     // line-invalidate write
    input  logic          [       Ways-1:0] linv_ways_i,
    output logic                            linv_wr_gnt_o,
    // Prefetch probe
    input  logic                            pf_probe_req_i,
    output logic                            pf_probe_gnt_o,
    input  logic                            pf_check_i,        // probe outputs checked
    input  logic          [IcLineAddrW-1:0] pf_line_i,
    // Allocation (fill buffers)
    input  logic                            alloc_req_i,       // a done buffer allocates
    input  logic          [       EntW-1:0] alloc_idx_i,
    output logic          [       EntW-1:0] alloc_rd_idx_o,    // buffer read for it
    input  logic          [IcLineAddrW-1:0] alloc_line_i,      // its line
    input  logic          [    IcLineW-1:0] alloc_data_i,
    input  logic                            alloc_ok_i,        // still clean, not stale
    output logic                            alloc_free_o,      // write cycle: release
    output logic          [        Ent-1:0] alloc_lock_o,      // buffer under allocation
    // Error events (registered), one port per way
    output logic          [       Dets-1:0] err_valid_o,
    output ib_err_event_t [       Dets-1:0] err_o,
    // Error injection: parity flip on the next allocated tag entry
    input  logic                            inject_arm_i,
    output logic                            inject_done_o
);

  localparam int unsigned TagEntW = TagW + 2;

  typedef enum logic [1:0] {
    OWN_L     = 2'd0,  // fetch lookup of L (replay, or the request granted into L)
    OWN_ALLOC = 2'd1,  // allocation: victim choice
    OWN_LINV  = 2'd2,  // line invalidate probe
    OWN_PF    = 2'd3   // prefetch probe
  } ic_owner_e;

  // RAM port
  logic                                   rst_rd;  // a restart's read takes the port
  logic                                   op_walk;
  logic                                   op_allocw;
  logic                                   op_inv;
  logic                                   op_allocr;
  logic                                   op_linv;
  logic                                   op_pf;
  logic                                   arr_rd;
  logic      [  Ways-1:0]                 arr_tag_we;
  logic      [  Ways-1:0]                 arr_data_we;
  logic      [IndexW-1:0]                 arr_index;
  logic      [  Ways-1:0][   TagEntW-1:0] tag_rdata;
  logic      [  Ways-1:0][   TagEntW-1:0] tag2_rdata;
  logic      [  Ways-1:0][IcDataEntW-1:0] data_rdata;
  ic_owner_e                              owner_q;
  logic      [  TagW-1:0]                 cmp_tag;
  logic      [IndexW-1:0]                 l_index;
  // Lookup results
  logic      [  Ways-1:0]                 lk_tag_perr;
  logic      [  Ways-1:0]                 lk_valid;
  logic      [IcWayW-1:0]                 lk_hit_way;
  logic      [  Ways-1:0]                 lk2_tag_perr;
  logic                                   lk2_data_perr;
  // Allocation
  logic                                   alloc_wr_q;  // the write is pending (tag read to write)
  logic                                   alloc_rd_q;  // the RAM outputs are its tag read
  logic      [  EntW-1:0]                 alloc_idx_q;
  logic                                   alloc_ok;
  logic      [  Ways-1:0]                 victim_oh;
  logic      [IcWayW-1:0]                 victim;
  logic      [  Ways-1:0]                 victim_oh_q;
  logic      [IcWayW-1:0]                 victim_q;
  logic      [  Ways-1:0]                 alloc_oh;  // way written by the allocation
  logic      [IcWayW-1:0]                 alloc_way;
  logic      [IcWayW-1:0]                 plru_victim;
  // Error injection
  logic                                   inj_apply;  // this allocation write takes the flip
  logic                                   inj_used_q;  // applied; waiting for the arm to fall
  logic                                   inj_done_q;
  // Invalidation after a parity error
  logic                                   inv_pend_q;
  logic      [IndexW-1:0]                 inv_index_q;
  logic      [  Ways-1:0]                 inv_ways_q;
  logic      [  Ways-1:0]                 perr_ways;

  assign l_index = l_addr_i[IndexW+1:2];

  // ---------------------------------------------------------------------------------------------
  // RAM port: one action per cycle, fixed priority
  // ---------------------------------------------------------------------------------------------
  // The read of a restart target (the request of a flush cycle) goes before the allocation's tag
  // read and write, so a mispredict costs no replay; the allocation write then uses the victim
  // registered from its tag read. Not before an invalidation (its read would be replayed anyway).
  assign rst_rd = flush_i && new_read_i && !inv_pend_q;
  assign op_walk = walk_i;
  assign op_allocw = !op_walk && alloc_wr_q && !rst_rd;
  assign op_inv = !op_walk && !alloc_wr_q && (inv_pend_q || linv_wr_req_i);
  assign op_allocr = !op_walk && !alloc_wr_q && !op_inv && alloc_req_i && !maint_pulse_i && !rst_rd;
  assign op_replay_o = !op_walk && !alloc_wr_q && !op_inv && !op_allocr && needs_read_i;
  assign op_new_o    = !op_walk && !op_allocw && !op_inv && !op_allocr && !needs_read_i &&
                       new_read_i && (flush_i || !p_valid_i);
  assign op_linv     = !op_walk && !alloc_wr_q && !op_inv && !op_allocr && !needs_read_i &&
                       !op_new_o && linv_probe_req_i;
  assign op_pf       = !op_walk && !alloc_wr_q && !op_inv && !op_allocr && !needs_read_i &&
                       !op_new_o && !linv_probe_req_i && pf_probe_req_i;

  assign arr_rd = op_allocr || op_replay_o || op_new_o || op_linv || op_pf;
  assign nxt_o = (op_new_o && new_dbl_i && new_nxt_i) ||
                 (op_replay_o && l_dbl_i && (l_addr_i[1:0] == 2'd3));

  assign linv_probe_gnt_o = op_linv;
  assign linv_wr_gnt_o = op_inv && !inv_pend_q;
  assign pf_probe_gnt_o = op_pf;
  assign alloc_free_o = op_allocw;
  assign inv_pend_o = inv_pend_q;

  always_comb begin
    arr_index   = l_index;
    arr_tag_we  = '0;
    arr_data_we = '0;
    if (op_walk) begin
      arr_index  = walk_index_i;
      arr_tag_we = '1;
    end else if (op_allocw) begin
      arr_index   = alloc_line_i[IndexW-1:0];
      arr_tag_we  = alloc_ok ? alloc_oh : '0;
      arr_data_we = alloc_ok ? alloc_oh : '0;
    end else if (op_inv) begin
      arr_index  = inv_pend_q ? inv_index_q : linv_index_i;
      arr_tag_we = inv_pend_q ? inv_ways_q : linv_ways_i;
    end else if (op_allocr) begin
      arr_index = alloc_line_i[IndexW-1:0];
    end else if (op_new_o) begin
      arr_index = new_index_i;
    end else if (op_linv) begin
      arr_index = linv_index_i;
    end else if (op_pf) begin
      arr_index = pf_line_i[IndexW-1:0];
    end
  end

  ib_icache_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i       (clk_i),
      .rd_i        (arr_rd),
      .data_rd_i   (op_replay_o || op_new_o),
      .nxt_i       (nxt_o),
      .tag_we_i    (arr_tag_we),
      .data_we_i   (arr_data_we),
      .index_i     (arr_index),
      .wr_tag_i    (op_allocw ? alloc_line_i[IcLineAddrW-1:IndexW] : '0),
      .wr_valid_i  (op_allocw),
      .wr_line_i   (alloc_data_i),
      .tag_rdata_o (tag_rdata),
      .tag2_rdata_o(tag2_rdata),
      .data_rdata_o(data_rdata),
      .tag_flip_i  (inj_apply)
  );

  // Error injection: the next allocation write (a valid tag entry) while the arm is high takes
  // the inverted parity bit; the arm is then used until it falls, so a still-high arm after the
  // done pulse flips nothing more.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_used_q <= inject_arm_i && (inj_used_q || inj_apply);
      inj_done_q <= inj_apply;
    end
  end

  assign inj_apply     = inject_arm_i && !inj_used_q && alloc_ok;
  assign inject_done_o = inj_done_q;

  // Owner of the RAM outputs: the last read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= OWN_L;
    end else if (arr_rd) begin
      owner_q <= op_allocr ? OWN_ALLOC : op_linv ? OWN_LINV : op_pf ? OWN_PF : OWN_L;
    end
  end

  always_comb begin
    unique case (owner_q)
      OWN_ALLOC: cmp_tag = alloc_line_i[IcLineAddrW-1:IndexW];
      OWN_LINV:  cmp_tag = linv_tag_i;
      OWN_PF:    cmp_tag = pf_line_i[IcLineAddrW-1:IndexW];
      default:   cmp_tag = l_addr_i[IcBlkAddrW-1:IndexW+2];
    endcase
  end

  ib_icache_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .tag_rdata_i (tag_rdata),
      .data_rdata_i(data_rdata),
      .cmp_tag_i   (cmp_tag),
      .blk_i       (l_addr_i[1:0]),
      .tag_perr_o  (lk_tag_perr),
      .valid_o     (lk_valid),
      .match_o     (match_o),
      .hit_o       (hit_o),
      .hit_way_o   (lk_hit_way),
      .blk_data_o  (data_o),
      .data_perr_o (data_perr_o)
  );

  // Second tag copy: the upper block of a double grant (the next block of the line, or block 0
  // of the next line) and the parity of the copy at L's set (only when it was read at that set).
  /* verilator lint_off PINCONNECTEMPTY */
  ib_icache_lookup #(
      .Cfg(Cfg)
  ) u_lookup2 (
      .tag_rdata_i (tag2_rdata),
      .data_rdata_i(data_rdata),
      .cmp_tag_i   (nxt_tag_i),
      .blk_i       (nxt_blk_i),
      .tag_perr_o  (lk2_tag_perr),
      .valid_o     (),
      .match_o     (),
      .hit_o       (hi_hit_o),
      .hit_way_o   (),
      .blk_data_o  (hi_data_o),
      .data_perr_o (lk2_data_perr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A tag parity error of the second copy declines the upper block's fast path; at L's own set
  // it is also a tag parity error of L.
  assign hi_perr_o  = lk2_data_perr || (lk2_tag_perr != '0);
  assign tag_perr_o = lk_tag_perr | (l_nrd_i ? '0 : lk2_tag_perr);

  // ---------------------------------------------------------------------------------------------
  // Allocation: tag read of the set (op_allocr), then the write of one way (op_allocw), in the
  // next cycle or, when a restart's read takes that cycle, later with the registered victim
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_wr_q <= 1'b0;
      alloc_rd_q <= 1'b0;
    end else begin
      alloc_wr_q <= op_allocr || (alloc_wr_q && !op_allocw);
      alloc_rd_q <= op_allocr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_allocr) begin
      alloc_idx_q <= alloc_idx_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_rd_q) begin
      victim_q    <= victim;
      victim_oh_q <= victim_oh;
    end
  end

  assign alloc_way      = alloc_rd_q ? victim : victim_q;
  assign alloc_oh       = alloc_rd_q ? victim_oh : victim_oh_q;

  assign alloc_rd_idx_o = alloc_wr_q ? alloc_idx_q : alloc_idx_i;
  // A maintenance pulse in the write cycle cancels the write (the line is fetched again).
  assign alloc_ok       = op_allocw && alloc_ok_i && !maint_pulse_i;

  for (genvar e = 0; e < Ent; e++) begin : g_lock
    assign alloc_lock_o[e] = alloc_wr_q && (alloc_idx_q == EntW'(e));
  end

  // Victim: the way already holding the line, else the lowest way that is not valid (or has a
  // tag parity error), else the pseudo-LRU way.
  always_comb begin
    logic found;
    victim = plru_victim;
    found  = 1'b0;
    if (hit_o) begin
      victim = lk_hit_way;
      found  = 1'b1;
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      if (!found && !lk_valid[w]) begin
        victim = IcWayW'(w);
        found  = 1'b1;
      end
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      victim_oh[w] = (victim == IcWayW'(w));
    end
  end

  ib_icache_plru #(
      .Cfg(Cfg)
  ) u_plru (
      .clk_i      (clk_i),
      .vic_index_i(alloc_line_i[IndexW-1:0]),
      .victim_o   (plru_victim),
      .upd_valid_i(alloc_ok || hit_i),
      .upd_index_i(alloc_ok ? alloc_line_i[IndexW-1:0] : l_index),
      .upd_way_i  (alloc_ok ? alloc_way : lk_hit_way),
      .clr_valid_i(op_walk),
      .clr_index_i(walk_index_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Parity errors: invalidate the erring ways, report (L is replayed)
  // ---------------------------------------------------------------------------------------------
  assign perr_ways = tag_perr_o | ((hit_o && data_perr_o) ? match_o : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_pend_q <= 1'b0;
    end else if (perr_now_i) begin
      inv_pend_q <= 1'b1;
    end else if (op_inv || walk_i) begin
      inv_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (perr_now_i) begin
      inv_index_q <= l_index;
      inv_ways_q  <= perr_ways;
    end
  end

  // Error events (registered), one port per way: fetch block address, the way, its tag / data
  // flags. Ports of ways the configuration does not have stay idle.
  if (Ways > Dets) begin : g_det_err
    $error("ib_icache_ram: one error event port per way (IbErrIcDets)");
  end

  logic          [Dets-1:0] err_valid_q;
  logic          [Dets-1:0] err_valid_d;
  ib_err_event_t [Dets-1:0] err_q;
  ib_err_event_t [Dets-1:0] err_d;

  always_comb begin
    err_valid_d = '0;
    err_d       = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      err_valid_d[w]         = perr_now_i && perr_ways[w];
      err_d[w].src           = ESRC_ICACHE;
      err_d[w].kind          = EKIND_PARITY;
      err_d[w].cls           = ECLS_CORRECTED;
      err_d[w].requester     = EREQ_CORE_A;
      err_d[w].addr          = {l_addr_i, 3'b000};
      err_d[w].syndrome[2:0] = 3'(w);
      err_d[w].syndrome[3]   = tag_perr_o[w];  // either tag copy
      err_d[w].syndrome[4]   = hit_o && data_perr_o && match_o[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= err_valid_d;
    end
  end

  for (genvar w = 0; w < Dets; w++) begin : g_err
    always_ff @(posedge clk_i) begin
      if (err_valid_d[w]) begin
        err_q[w] <= err_d[w];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_rd_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_rd_i |-> owner_q == OWN_L)
  else $error("ib_icache_ram: L's RAM data read by another action");
  a_alloc_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_rd_q |-> owner_q == OWN_ALLOC)
  else $error("ib_icache_ram: allocation victim taken from another read");
  a_alloc_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_allocr |-> !alloc_wr_q)
  else $error("ib_icache_ram: allocation tag read while a write is pending");
  a_linv_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) linv_check_i |-> owner_q == OWN_LINV)
  else $error("ib_icache_ram: line invalidate check without its probe");
  a_pf_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_check_i |-> owner_q == OWN_PF)
  else $error("ib_icache_ram: prefetch check without its probe");
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {op_walk, op_allocw, op_inv, op_allocr, op_replay_o, op_new_o, op_linv, op_pf}
  ))
  else $error("ib_icache_ram: two RAM actions in one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_icache_ram
