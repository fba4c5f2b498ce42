// ib_icache: instruction cache behind the fetch port (4-way ftl, 2-way channel, 32-byte lines).
// Fetch port: req_valid_i/gnt_o in one cycle (gnt_o from registers: low while busy); responses
// in grant order, at least one cycle after the grant, never back-pressured; flush_i abandons
// every request granted before the cycle and not answered in it. At most two requests are held:
// the lookup stage L and the pending stage P.
// Hit: RAM address in the grant cycle (F1), tag compare, parity check and way select on the RAM
// outputs in the next cycle (F2), response in that cycle. Double grant (dbl_gnt_o, with gnt_o,
// for a cacheable req_dbl_i into an empty or flushed unit): when both blocks hit in the read of
// the grant cycle (the next line's set is read with it) the response carries the following block
// too (rsp_hi_o, rsp_hi_valid_o); otherwise the lower block is answered alone when ready and,
// when fetch uses the following block (req_dbl_use_i), L takes it as its next request.
// PMP (req_deny_i, registered with the request) and nonspec_i gate the bus reads. A request in L
// that no fill buffer holds and whose RAM read was not made re-reads the RAMs (replay).
// Miss: a fill buffer (ib_icache_lfb) reads the line with one WRAP burst from the critical
// block; the request is answered in the cycle its beat is written into the buffer; the next
// line is prefetched into a free buffer. Uncached fetches use single transfers.
// Maintenance (ib_icache_maint): tag walk after reset and on invalidate-all, line invalidate.
// Parity errors on a lookup invalidate the erring ways and replay the request; an error event
// (corrected) is reported in the next cycle. One RAM action per cycle, fixed priority.
module ib_icache
  import ib_pkg::*;
  import ib_icache_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         imem_req_t = ib_pkg::ib_imem_req_t,
    parameter  type         mem_rsp_t  = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned NumIds     = 2 ** IcAxiIdW,
    localparam int unsigned Ent        = Cfg.AxiMaxReads,
    localparam int unsigned Dets       = IbErrIcDets,
    localparam int unsigned PmpW       = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input  logic                       clk_i,             // clock
    input  logic                       rst_ni,            // asynchronous reset, active low
    // Fetch port
    input  logic                       req_valid_i,       // request of a 64-bit block
    input  imem_req_t                  req_i,
    input  logic                       req_dbl_i,         // the following block is asked too
    input  logic                       req_dbl_use_i,     // and used (fetch pushed its segment)
    input  logic                       req_deny_i,        // PMP: no granule of it executable
    output logic                       gnt_o,             // request taken
    output logic                       dbl_gnt_o,         // with gnt_o: both blocks taken
    input  logic                       flush_i,           // drop the requests not answered
    output logic                       rsp_valid_o,       // response of the oldest request
    output mem_rsp_t                   rsp_o,
    output mem_rsp_t                   rsp_hi_o,          // following block of a double grant
    output logic                       rsp_hi_valid_o,    // with rsp_valid_o: rsp_hi_o holds it
    output logic                       idle_o,            // no request held (registered)
    // Speculation and PMP state of the core
    input  logic                       nonspec_i,         // no older instruction in flight
    input  ib_pmp_entry_t [  PmpW-1:0] pmp_entry_i,       // decoded PMP entries
    // Cache control and status
    input  ib_cache_ctl_t              ctl_i,             // enable and maintenance pulses
    output logic                       busy_o,            // walk or line invalidate running
    // Instruction master
    output logic                       fill_valid_o,      // read request of a fill buffer
    output ic_fill_req_t               fill_req_o,
    input  logic                       fill_ready_i,
    input  logic                       beat_valid_i,      // R beat (registered)
    input  ic_fill_beat_t              beat_i,
    input  logic          [NumIds-1:0] expire_i,          // the ID's transaction expired
    input  logic          [NumIds-1:0] quarantine_i,      // the ID must not be issued
    // Error events
    output logic          [  Dets-1:0] err_valid_o,       // parity error (corrected), per way
    output ib_err_event_t [  Dets-1:0] err_o,
    // Performance events (registered)
    output logic                       perf_miss_o,       // a demand miss took a fill buffer
    output logic                       perf_fill_wait_o,  // L waits for a fill
    // Error injection (fault collector): parity flip on the next allocated tag entry
    input  logic                       inject_arm_i,      // armed until inject_done_o
    output logic                       inject_done_o      // applied (one cycle, after the write)
);

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned IndexW = ic_index_w(Cfg.IcacheBytes, Cfg.IcacheWays);
  localparam int unsigned TagW = ic_tag_w(Cfg.IcacheBytes, Cfg.IcacheWays);
  localparam int unsigned TagEntW = TagW + 2;
  localparam int unsigned EntW = (Ent > 1) ? $clog2(Ent) : 1;
  localparam int unsigned LineOffW = $clog2(IcLineBytes);

  if (Cfg.CacheLineBytes != IcLineBytes) begin : g_line_err
    $error("ib_icache: CacheLineBytes must be 32");
  end
  if (Ways != 2 && Ways != 4) begin : g_ways_err
    $error("ib_icache: IcacheWays must be 2 or 4");
  end
  localparam int unsigned Sets = ic_sets(Cfg.IcacheBytes, Cfg.IcacheWays);

  if (Cfg.IcacheBytes != Sets * Ways * IcLineBytes || (Sets & (Sets - 1)) != 0) begin : g_size_err
    $error("ib_icache: IcacheBytes must be ways x 32 x a power of two");
  end

  typedef enum logic [1:0] {
    OWN_L     = 2'd0,  // fetch lookup of L (replay, or the request granted into L)
    OWN_ALLOC = 2'd1,  // allocation: victim choice
    OWN_LINV  = 2'd2,  // line invalidate probe
    OWN_PF    = 2'd3   // prefetch probe
  } ic_owner_e;


  // ---------------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------------
  // Request stages
  logic l_valid_q;
  logic [IcBlkAddrW-1:0] l_addr_q;  // block address
  logic l_user_q;
  ic_req_kind_e l_kind_q;
  logic l_rd_q;  // the RAM outputs are this request's read
  logic l_wait_q;  // waiting on fill buffer l_ent_q
  logic [EntW-1:0] l_ent_q;
  logic l_nofree_q;  // missed with no usable fill buffer
  logic l_deny_q;  // PMP: no bus read, answered with err
  logic l_dbl_q;  // lower block of a used double grant, its upper block not answered yet
  logic l_nrd_q;  // the RAM read of L took the next line's set (nxt)
  logic [IcBlkAddrW-1:0] l_nxt_q;  // block after l_addr_q (upper block of a double grant)
  logic p_valid_q;
  logic [IcBlkAddrW-1:0] p_addr_q;
  logic p_user_q;
  ic_req_kind_e p_kind_q;
  logic p_deny_q;
  // Double grant
  logic new_dbl;  // the request granted in this cycle is a double
  logic new_nxt;  // and its upper block lies in the next line
  logic [TagW-1:0] nxt_tag;
  logic ram2_eval;
  logic hi_fast;  // the upper block hits in this cycle's read
  logic hi_deny;  // PMP: no granule of l_nxt_q executable
  logic l_done;  // L's block is answered
  logic hi_next;  // L's lower block is answered alone, L takes the upper block
  // Lookup of the second tag copy
  logic [Ways-1:0][TagEntW-1:0] tag2_rdata;
  logic [Ways-1:0] lk2_tag_perr;
  logic lk2_hit;
  logic [63:0] lk2_data;
  logic lk2_data_perr;
  logic lfb_dev_busy;  // a device read is outstanding
  logic [Ways-1:0] l_tag_perr;  // tag parity errors of L's set (both copies)
  logic arr_nxt;  // this cycle's read takes the next set for the second copy and lower half
  // New request
  logic new_fire;
  ic_req_kind_e new_kind;
  ib_region_e new_region;
  // L decode
  logic [IcLineAddrW-1:0] l_line;
  logic [IndexW-1:0] l_index;
  logic [TagW-1:0] l_tag;
  logic l_cached;
  logic l_unc;
  logic use_lfb;
  logic ram_eval;
  logic ram_hit;
  logic ram_miss;
  logic perr_now;
  logic respond;
  logic adv;  // L is free at the end of the cycle
  logic create_demand;
  logic create_unc;
  logic l_create;
  logic nofree;
  logic needs_read;
  logic new_to_l;  // the new request enters L
  // RAM port
  logic op_walk;
  logic op_allocw;
  logic op_inv;
  logic op_allocr;
  logic op_replay;
  logic op_new;
  logic op_linv;
  logic op_pf;
  logic arr_rd;
  logic [Ways-1:0] arr_tag_we;
  logic [Ways-1:0] arr_data_we;
  logic [IndexW-1:0] arr_index;
  logic [Ways-1:0][TagEntW-1:0] tag_rdata;
  logic [Ways-1:0][IcDataEntW-1:0] data_rdata;
  ic_owner_e owner_q;
  logic [TagW-1:0] cmp_tag;
  // Error injection
  logic inj_apply;  // this allocation write takes the parity flip
  logic inj_used_q;  // applied; waiting for the arm to fall
  logic inj_done_q;
  // Lookup results
  logic [Ways-1:0] lk_tag_perr;
  logic [Ways-1:0] lk_valid;
  logic [Ways-1:0] lk_match;
  logic lk_hit;
  logic [IcWayW-1:0] lk_hit_way;
  logic [63:0] lk_data;
  logic lk_data_perr;
  // Fill buffers
  logic [EntW-1:0] lfb_create_idx;
  logic lfb_free_any;
  logic lfb_free_two;
  logic lfb_match;
  logic [EntW-1:0] lfb_match_idx;
  logic lfb_pf_match;
  logic [EntW-1:0] lfb_rd_idx;
  logic lfb_ready;
  logic [63:0] lfb_data;
  logic lfb_err;
  logic [Ent-1:0] lfb_hold;
  logic lfb_create;
  ic_fill_kind_e lfb_create_kind;
  logic [IcBlkAddrW-1:0] lfb_create_addr;
  logic lfb_create_user;
  // Allocation
  logic alloc_req;
  logic [EntW-1:0] alloc_idx;
  logic alloc_wr_q;  // the allocation write is pending (from the tag read until the write)
  logic alloc_rd_q;  // the RAM outputs are the allocation's tag read
  logic rst_rd;  // a restart's read takes the port from the allocation
  logic [Ways-1:0] victim_oh_q;
  logic [IcWayW-1:0] victim_q;
  logic [Ways-1:0] alloc_oh;  // way written by the allocation
  logic [IcWayW-1:0] alloc_way;
  logic [EntW-1:0] alloc_idx_q;
  logic [EntW-1:0] alloc_rd_idx;
  logic [IcLineAddrW-1:0] alloc_line;
  logic [IcLineW-1:0] alloc_data;
  logic alloc_ok;
  logic lfb_alloc_ok;
  logic [Ent-1:0] alloc_lock;
  logic [Ways-1:0] victim_oh;
  logic [IcWayW-1:0] victim;
  logic [IcWayW-1:0] plru_victim;
  // Invalidation after a parity error
  logic inv_pend_q;
  logic [IndexW-1:0] inv_index_q;
  logic [Ways-1:0] inv_ways_q;
  logic [Ways-1:0] perr_ways;
  // Maintenance
  logic walk;
  logic [IndexW-1:0] walk_index;
  logic linv_probe_req;
  logic linv_check;
  logic [TagW-1:0] linv_tag;
  logic [IndexW-1:0] linv_index;
  logic linv_wr_req;
  logic [Ways-1:0] linv_ways;
  logic maint_pulse;
  // Prefetch
  logic pf_probe_req;
  logic pf_check;
  logic [IcLineAddrW-1:0] pf_line;
  logic pf_user;
  logic pf_create;

  // ---------------------------------------------------------------------------------------------
  // New request: grant and kind
  // ---------------------------------------------------------------------------------------------
  assign maint_pulse = ctl_i.ic_inval_all || ctl_i.ic_inval_line;
  assign gnt_o = !busy_o && !maint_pulse;
  assign new_fire = req_valid_i && gnt_o;
  assign new_region = ib_region(Cfg, req_i.addr);

  // Double grant: a cacheable request into L (the unit empty or flushed) whose following block
  // lies in the same 4 KiB (so in the same region).
  assign dbl_gnt_o = gnt_o && req_dbl_i && (new_kind == IC_REQ_CACHED) && (flush_i || idle_o) &&
                     !(&req_i.addr[11:3]);
  assign new_dbl = new_fire && dbl_gnt_o;
  assign new_nxt = req_dbl_i && (req_i.addr[4:3] == 2'd3);

  always_comb begin
    unique case (new_region)
      REGION_AXIMEM: new_kind = ctl_i.ic_en ? IC_REQ_CACHED : IC_REQ_UNC_MEM;
      REGION_AXIDEV: new_kind = IC_REQ_UNC_DEV;
      default:       new_kind = IC_REQ_ERR;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Lookup stage L
  // ---------------------------------------------------------------------------------------------
  assign l_line = l_addr_q[IcBlkAddrW-1:2];
  assign l_index = l_line[IndexW-1:0];
  assign l_tag = l_line[IcLineAddrW-1:IndexW];
  assign l_cached = (l_kind_q == IC_REQ_CACHED);
  assign l_unc = (l_kind_q == IC_REQ_UNC_MEM) || (l_kind_q == IC_REQ_UNC_DEV);

  // A fill buffer that holds the line answers before the RAMs (a line is never in both).
  assign use_lfb = l_wait_q || (l_cached && lfb_match);
  assign lfb_rd_idx = l_wait_q ? l_ent_q : lfb_match_idx;

  // While an invalidation is pending the RAM outputs predate it: the request is replayed.
  // Both tag copies of L's set are checked (the second one only when it was read at that set).
  assign ram_eval = l_valid_q && l_cached && !use_lfb && l_rd_q && !inv_pend_q;
  assign l_tag_perr = lk_tag_perr | (l_nrd_q ? '0 : lk2_tag_perr);
  assign perr_now = ram_eval && ((l_tag_perr != '0) || (lk_hit && lk_data_perr));
  assign ram_hit = ram_eval && lk_hit && !perr_now;
  assign ram_miss = ram_eval && !lk_hit && (l_tag_perr == '0);

  // A PMP-denied request is answered with err in L without a bus read.
  assign l_done    = l_valid_q && ((l_kind_q == IC_REQ_ERR) || l_deny_q || (use_lfb && lfb_ready) ||
                                   ram_hit);
  // Upper block of a double grant from the read of the grant cycle: the hit way's next block, or
  // the next line's block 0 (second tag copy and lower data half read at the next set).
  assign ram2_eval = l_valid_q && l_dbl_q && l_rd_q && !inv_pend_q;
  assign hi_fast = ram2_eval && lk2_hit && !lk2_data_perr && (lk2_tag_perr == '0);
  assign hi_next = l_done && l_dbl_q && !hi_fast;
  assign respond = l_done;
  assign adv = !l_valid_q || (respond && !hi_next);

  // Fill buffers are taken only for a request that is not flushed, and not in the cycle of a
  // maintenance pulse (it marks the buffers of the line, or all of them, stale); never for a
  // PMP-denied request; for a device read only when nothing older is in flight and no other
  // device read is outstanding (device reads are not speculative).
  logic unc_ok;

  assign unc_ok = (l_kind_q != IC_REQ_UNC_DEV) || (nonspec_i && !lfb_dev_busy);
  assign create_demand = ram_miss && !l_deny_q && lfb_free_any && !flush_i && !maint_pulse;
  assign create_unc    = l_valid_q && l_unc && !l_deny_q && !l_wait_q && lfb_free_any && unc_ok &&
                         !flush_i && !maint_pulse;
  assign l_create = create_demand || create_unc;
  assign nofree = (ram_miss || (l_valid_q && l_unc && !l_wait_q)) && !lfb_free_any;

  // Replay: L needs its RAM read; after a miss without a usable buffer only once one is free;
  // after a parity error only once the invalidation is written.
  assign needs_read    = l_valid_q && l_cached && !l_deny_q && !use_lfb && !l_rd_q && !flush_i &&
                         (!l_nofree_q || lfb_free_any) && !inv_pend_q;

  assign new_to_l = new_fire && (flush_i || (adv && !p_valid_q));

  always_comb begin
    rsp_o = '0;
    if ((l_kind_q == IC_REQ_ERR) || l_deny_q) begin
      rsp_o.err = 1'b1;
    end else if (use_lfb) begin
      rsp_o.rdata = lfb_data;
      rsp_o.err   = lfb_err;
    end else begin
      rsp_o.rdata = lk_data;
    end
  end

  always_comb begin
    rsp_hi_o       = '0;
    rsp_hi_o.rdata = lk2_data;
  end

  // A lower block answered alone leaves its upper block in L, answered as the next response.
  assign rsp_valid_o    = respond;
  assign rsp_hi_valid_o = l_dbl_q && hi_fast;

  // L and P: control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
      p_valid_q <= 1'b0;
    end else if (flush_i) begin
      l_valid_q <= new_fire;
      p_valid_q <= 1'b0;
    end else if (adv) begin
      l_valid_q <= p_valid_q || new_fire;
      p_valid_q <= p_valid_q && new_fire;
    end else begin
      p_valid_q <= p_valid_q || new_fire;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_rd_q     <= 1'b0;
      l_wait_q   <= 1'b0;
      l_ent_q    <= '0;
      l_nofree_q <= 1'b0;
    end else if (flush_i || adv || hi_next) begin
      l_rd_q     <= new_to_l && op_new;
      l_wait_q   <= 1'b0;
      l_nofree_q <= 1'b0;
    end else begin
      l_rd_q     <= op_replay;
      l_nofree_q <= l_nofree_q || nofree;
      if (l_create) begin
        l_wait_q <= 1'b1;
        l_ent_q  <= lfb_create_idx;
      end else if (use_lfb && !l_wait_q) begin
        l_wait_q <= 1'b1;
        l_ent_q  <= lfb_match_idx;
      end
    end
  end

  // Double grant: L holds the lower block (l_dbl_q) of a double that fetch uses; after the lower
  // block is answered alone, the upper one as an ordinary request. A double that fetch does not
  // use is looked up as a single request (its upper block, when read, is answered unused).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_dbl_q <= 1'b0;
      l_nrd_q <= 1'b0;
    end else if (flush_i || adv) begin
      l_dbl_q <= new_to_l && new_dbl && req_dbl_use_i;
      l_nrd_q <= new_to_l && new_dbl && new_nxt && op_new;
    end else if (hi_next) begin
      l_dbl_q <= 1'b0;
      l_nrd_q <= 1'b0;
    end else if (op_replay) begin
      l_nrd_q <= arr_nxt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_to_l && new_dbl) begin
      l_nxt_q <= req_i.addr[31:3] + IcBlkAddrW'(1);
    end
  end

  // PMP result of each request, registered with it (fetch's F1 check); the upper block of a
  // double grant is checked here from l_nxt_q (registered) when L takes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_deny_q <= 1'b0;
      p_deny_q <= 1'b0;
    end else begin
      if (new_to_l) begin
        l_deny_q <= req_deny_i;
      end else if (adv && !flush_i && p_valid_q) begin
        l_deny_q <= p_deny_q;
      end else if (hi_next && !flush_i) begin
        l_deny_q <= hi_deny;
      end
      if (new_fire && !new_to_l) begin
        p_deny_q <= req_deny_i;
      end
    end
  end

  logic [1:0] hi_allow;

  for (genvar g = 0; g < 2; g++) begin : g_hi_pmp
    logic [PmpW-1:0] match;

    ib_pmp_match #(
        .Cfg(Cfg)
    ) u_match (
        .entry_i(pmp_entry_i),
        .addr_i ({l_nxt_q, 1'(g), 2'b00}),
        .match_o(match)
    );

    ib_pmp_perm #(
        .Cfg(Cfg)
    ) u_perm (
        .entry_i(pmp_entry_i),
        .match_i(match),
        .priv_i (l_user_q ? ib_isa_pkg::PRIV_U : ib_isa_pkg::PRIV_M),
        .acc_i  (PMP_ACC_X),
        .allow_o(hi_allow[g])
    );
  end

  assign hi_deny = (hi_allow == 2'b00);

  // L and P: datapath
  always_ff @(posedge clk_i) begin
    if (new_to_l) begin
      l_addr_q <= req_i.addr[31:3];
      l_user_q <= req_i.user;
      l_kind_q <= new_kind;
    end else if (adv && !flush_i && p_valid_q) begin
      l_addr_q <= p_addr_q;
      l_user_q <= p_user_q;
      l_kind_q <= p_kind_q;
    end else if (hi_next && !flush_i) begin
      l_addr_q <= l_nxt_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_fire && !new_to_l) begin
      p_addr_q <= req_i.addr[31:3];
      p_user_q <= req_i.user;
      p_kind_q <= new_kind;
    end
  end

  assign idle_o = !l_valid_q && !p_valid_q;

  for (genvar e = 0; e < Ent; e++) begin : g_hold
    // Not in a flush cycle: L is dropped, so an uncached buffer makes no further transfer.
    assign lfb_hold[e]   = l_valid_q && l_wait_q && (l_ent_q == EntW'(e)) && !flush_i;
    assign alloc_lock[e] = alloc_wr_q && (alloc_idx_q == EntW'(e));
  end

  // ---------------------------------------------------------------------------------------------
  // RAM port: one action per cycle, fixed priority
  // ---------------------------------------------------------------------------------------------
  // The read of a restart target (the request of a flush cycle) goes before the allocation's tag
  // read and write, so a mispredict costs no replay; the allocation write then uses the victim
  // registered from its tag read. Not before an invalidation (its read would be replayed anyway).
  assign rst_rd = flush_i && new_fire && (new_kind == IC_REQ_CACHED) && !inv_pend_q;
  assign op_walk = walk;
  assign op_allocw = !op_walk && alloc_wr_q && !rst_rd;
  assign op_inv = !op_walk && !alloc_wr_q && (inv_pend_q || linv_wr_req);
  assign op_allocr = !op_walk && !alloc_wr_q && !op_inv && alloc_req && !maint_pulse && !rst_rd;
  assign op_replay = !op_walk && !alloc_wr_q && !op_inv && !op_allocr && needs_read;
  assign op_new    = !op_walk && !op_allocw && !op_inv && !op_allocr && !needs_read &&
                     new_fire && (new_kind == IC_REQ_CACHED) && (flush_i || !p_valid_q);
  assign op_linv   = !op_walk && !alloc_wr_q && !op_inv && !op_allocr && !needs_read &&
                     !op_new && linv_probe_req;
  assign op_pf     = !op_walk && !alloc_wr_q && !op_inv && !op_allocr && !needs_read &&
                     !op_new && !linv_probe_req && pf_probe_req;

  assign arr_rd = op_allocr || op_replay || op_new || op_linv || op_pf;
  assign arr_nxt = (op_new && new_dbl && new_nxt) ||
                   (op_replay && l_dbl_q && (l_addr_q[1:0] == 2'd3));

  always_comb begin
    arr_index   = l_index;
    arr_tag_we  = '0;
    arr_data_we = '0;
    if (op_walk) begin
      arr_index  = walk_index;
      arr_tag_we = '1;
    end else if (op_allocw) begin
      arr_index   = alloc_line[IndexW-1:0];
      arr_tag_we  = alloc_ok ? alloc_oh : '0;
      arr_data_we = alloc_ok ? alloc_oh : '0;
    end else if (op_inv) begin
      arr_index  = inv_pend_q ? inv_index_q : linv_index;
      arr_tag_we = inv_pend_q ? inv_ways_q : linv_ways;
    end else if (op_allocr) begin
      arr_index = alloc_line[IndexW-1:0];
    end else if (op_new) begin
      arr_index = req_i.addr[LineOffW+:IndexW];
    end else if (op_linv) begin
      arr_index = linv_index;
    end else if (op_pf) begin
      arr_index = pf_line[IndexW-1:0];
    end
  end

  ib_icache_arrays #(
      .Cfg(Cfg)
  ) u_arrays (
      .clk_i       (clk_i),
      .rd_i        (arr_rd),
      .data_rd_i   (op_replay || op_new),
      .nxt_i       (arr_nxt),
      .tag_we_i    (arr_tag_we),
      .data_we_i   (arr_data_we),
      .index_i     (arr_index),
      .wr_tag_i    (op_allocw ? alloc_line[IcLineAddrW-1:IndexW] : '0),
      .wr_valid_i  (op_allocw),
      .wr_line_i   (alloc_data),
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
      OWN_ALLOC: cmp_tag = alloc_line[IcLineAddrW-1:IndexW];
      OWN_LINV:  cmp_tag = linv_tag;
      OWN_PF:    cmp_tag = pf_line[IcLineAddrW-1:IndexW];
      default:   cmp_tag = l_tag;
    endcase
  end

  ib_icache_lookup #(
      .Cfg(Cfg)
  ) u_lookup (
      .tag_rdata_i (tag_rdata),
      .data_rdata_i(data_rdata),
      .cmp_tag_i   (cmp_tag),
      .blk_i       (l_addr_q[1:0]),
      .tag_perr_o  (lk_tag_perr),
      .valid_o     (lk_valid),
      .match_o     (lk_match),
      .hit_o       (lk_hit),
      .hit_way_o   (lk_hit_way),
      .blk_data_o  (lk_data),
      .data_perr_o (lk_data_perr)
  );

  // Second tag copy: the upper block of a double grant (the next block of the line, or block 0
  // of the next line) and the parity of the copy at L's set.
  assign nxt_tag = l_nxt_q[IcBlkAddrW-1:IndexW+2];

  /* verilator lint_off PINCONNECTEMPTY */
  ib_icache_lookup #(
      .Cfg(Cfg)
  ) u_lookup2 (
      .tag_rdata_i (tag2_rdata),
      .data_rdata_i(data_rdata),
      .cmp_tag_i   (nxt_tag),
      .blk_i       (l_nxt_q[1:0]),
      .tag_perr_o  (lk2_tag_perr),
      .valid_o     (),
      .match_o     (),
      .hit_o       (lk2_hit),
      .hit_way_o   (),
      .blk_data_o  (lk2_data),
      .data_perr_o (lk2_data_perr)
  );
  /* verilator lint_on PINCONNECTEMPTY */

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
      alloc_idx_q <= alloc_idx;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_rd_q) begin
      victim_q    <= victim;
      victim_oh_q <= victim_oh;
    end
  end

  assign alloc_way    = alloc_rd_q ? victim : victim_q;
  assign alloc_oh     = alloc_rd_q ? victim_oh : victim_oh_q;

  assign alloc_rd_idx = alloc_wr_q ? alloc_idx_q : alloc_idx;
  // A maintenance pulse in the write cycle cancels the write (the line is fetched again).
  assign alloc_ok     = op_allocw && lfb_alloc_ok && !maint_pulse;

  // Victim: the way already holding the line, else the lowest way that is not valid (or has a
  // tag parity error), else the pseudo-LRU way.
  always_comb begin
    logic found;
    victim = plru_victim;
    found  = 1'b0;
    if (lk_hit) begin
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
      .vic_index_i(alloc_line[IndexW-1:0]),
      .victim_o   (plru_victim),
      .upd_valid_i(alloc_ok || ram_hit),
      .upd_index_i(alloc_ok ? alloc_line[IndexW-1:0] : l_index),
      .upd_way_i  (alloc_ok ? alloc_way : lk_hit_way),
      .clr_valid_i(op_walk),
      .clr_index_i(walk_index)
  );

  // ---------------------------------------------------------------------------------------------
  // Parity errors: invalidate the erring ways, report, replay
  // ---------------------------------------------------------------------------------------------
  assign perr_ways = l_tag_perr | ((lk_hit && lk_data_perr) ? lk_match : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_pend_q <= 1'b0;
    end else if (perr_now) begin
      inv_pend_q <= 1'b1;
    end else if (op_inv || walk) begin
      inv_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (perr_now) begin
      inv_index_q <= l_index;
      inv_ways_q  <= perr_ways;
    end
  end

  // Error events (registered), one port per way: fetch block address, the way, its tag / data
  // flags. Ports of ways the configuration does not have stay idle.
  if (Ways > IbErrIcDets) begin : g_det_err
    $error("ib_icache: one error event port per way (IbErrIcDets)");
  end

  logic          [IbErrIcDets-1:0] err_valid_q;
  logic          [IbErrIcDets-1:0] err_valid_d;
  ib_err_event_t [IbErrIcDets-1:0] err_q;
  ib_err_event_t [IbErrIcDets-1:0] err_d;

  always_comb begin
    err_valid_d = '0;
    err_d       = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      err_valid_d[w]         = perr_now && perr_ways[w];
      err_d[w].src           = ESRC_ICACHE;
      err_d[w].kind          = EKIND_PARITY;
      err_d[w].cls           = ECLS_CORRECTED;
      err_d[w].requester     = EREQ_CORE_A;
      err_d[w].addr          = {l_addr_q, 3'b000};
      err_d[w].syndrome[2:0] = 3'(w);
      err_d[w].syndrome[3]   = l_tag_perr[w];  // either tag copy
      err_d[w].syndrome[4]   = lk_hit && lk_data_perr && lk_match[w];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= err_valid_d;
    end
  end

  for (genvar w = 0; w < IbErrIcDets; w++) begin : g_err
    always_ff @(posedge clk_i) begin
      if (err_valid_d[w]) begin
        err_q[w] <= err_d[w];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ---------------------------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------------------------
  ib_icache_maint #(
      .Cfg(Cfg)
  ) u_maint (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inval_all_i     (ctl_i.ic_inval_all),
      .inval_line_i    (ctl_i.ic_inval_line),
      .inval_addr_i    (ctl_i.ic_inval_addr),
      .walk_o          (walk),
      .walk_index_o    (walk_index),
      .linv_probe_req_o(linv_probe_req),
      .linv_probe_gnt_i(op_linv),
      .linv_check_o    (linv_check),
      .linv_tag_o      (linv_tag),
      .linv_index_o    (linv_index),
      .linv_match_i    (lk_match),
      .linv_wr_req_o   (linv_wr_req),
      .linv_ways_o     (linv_ways),
      .linv_wr_gnt_i   (op_inv && !inv_pend_q),
      .busy_o          (busy_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Prefetch: the next line of a line served by a fill buffer or missed
  // ---------------------------------------------------------------------------------------------
  ib_icache_prefetch #(
      .Cfg(Cfg)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .trig_i     (l_valid_q && (create_demand || (l_cached && use_lfb))),
      .l_line_i   (l_line),
      .l_user_i   (l_user_q),
      .ic_en_i    (ctl_i.ic_en),
      .drop_i     (flush_i || maint_pulse || walk),
      .maint_i    (maint_pulse || walk),
      .probe_req_o(pf_probe_req),
      .probe_gnt_i(op_pf),
      .check_o    (pf_check),
      .hit_i      (lk_hit),
      .lfb_match_i(lfb_pf_match),
      .free_two_i (lfb_free_two),
      .l_create_i (l_create),
      .pmp_entry_i(pmp_entry_i),
      .line_o     (pf_line),
      .user_o     (pf_user),
      .create_o   (pf_create)
  );

  // ---------------------------------------------------------------------------------------------
  // Fill buffers
  // ---------------------------------------------------------------------------------------------
  assign lfb_create = l_create || pf_create;
  assign lfb_create_kind = create_demand ? IC_FILL_DEMAND :
                           create_unc ? IC_FILL_UNCACHED : IC_FILL_PREFETCH;
  assign lfb_create_addr = l_create ? l_addr_q : {pf_line, 2'b00};
  assign lfb_create_user = l_create ? l_user_q : pf_user;

  ib_icache_lfb #(
      .Cfg(Cfg)
  ) u_lfb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .create_valid_i   (lfb_create),
      .create_kind_i    (lfb_create_kind),
      .create_addr_i    (lfb_create_addr),
      .create_dev_i     (l_kind_q == IC_REQ_UNC_DEV),
      .create_user_i    (lfb_create_user),
      .create_idx_o     (lfb_create_idx),
      .free_any_o       (lfb_free_any),
      .free_two_o       (lfb_free_two),
      .dev_busy_o       (lfb_dev_busy),
      .l_line_i         (l_line),
      .l_match_o        (lfb_match),
      .l_match_idx_o    (lfb_match_idx),
      .pf_line_i        (pf_line),
      .pf_match_o       (lfb_pf_match),
      .rd_idx_i         (lfb_rd_idx),
      .rd_blk_i         (l_addr_q[1:0]),
      .rd_ready_o       (lfb_ready),
      .rd_data_o        (lfb_data),
      .rd_err_o         (lfb_err),
      .hold_i           (lfb_hold),
      .ic_en_i          (ctl_i.ic_en),
      .alloc_req_o      (alloc_req),
      .alloc_idx_o      (alloc_idx),
      .alloc_lock_i     (alloc_lock),
      .alloc_rd_idx_i   (alloc_rd_idx),
      .alloc_rd_line_o  (alloc_line),
      .alloc_rd_data_o  (alloc_data),
      .alloc_rd_ok_o    (lfb_alloc_ok),
      .alloc_free_i     (op_allocw),
      .stale_all_i      (ctl_i.ic_inval_all),
      .stale_line_i     (ctl_i.ic_inval_line),
      .stale_line_addr_i(ctl_i.ic_inval_addr[31:LineOffW]),
      .fill_valid_o     (fill_valid_o),
      .fill_req_o       (fill_req_o),
      .fill_ready_i     (fill_ready_i),
      .beat_valid_i     (beat_valid_i),
      .beat_i           (beat_i),
      .expire_i         (expire_i),
      .quarantine_i     (quarantine_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_miss_o      <= 1'b0;
      perf_fill_wait_o <= 1'b0;
    end else begin
      perf_miss_o      <= create_demand;
      perf_fill_wait_o <= l_valid_q && !respond && (l_wait_q || l_nofree_q || nofree);
    end
  end

  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.dc_en, ctl_i.dc_op_valid, ctl_i.dc_op, ctl_i.ic_inval_addr[4:0],
                        req_i.addr[2:0]};

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Fetch holds at most two requests and asks for a third only in a flush cycle.
  a_two_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   new_fire |-> flush_i || !(l_valid_q && p_valid_q))
  else $error("ib_icache: a third request while two are held");
  a_p_behind_l :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_valid_q |-> l_valid_q)
  else $error("ib_icache: pending request without a request in L");
  a_no_gnt_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o |-> !busy_o)
  else $error("ib_icache: grant during maintenance");
  a_rd_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_rd_q |-> owner_q == OWN_L)
  else $error("ib_icache: L's RAM data read by another action");
  a_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_eval |-> $onehot0(lk_match))
  else $error("ib_icache: line in two ways");
  a_alloc_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_rd_q |-> owner_q == OWN_ALLOC)
  else $error("ib_icache: allocation victim taken from another read");
  a_linv_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) linv_check |-> owner_q == OWN_LINV)
  else $error("ib_icache: line invalidate check without its probe");
  a_pf_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_check |-> owner_q == OWN_PF)
  else $error("ib_icache: prefetch check without its probe");
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {op_walk, op_allocw, op_inv, op_allocr, op_replay, op_new, op_linv, op_pf}
  ))
  else $error("ib_icache: two RAM actions in one cycle");
  a_wait_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l_valid_q && l_wait_q |->
                   u_lfb.st_q[l_ent_q] != IC_LFB_FREE)
  else $error("ib_icache: request waits on a free fill buffer");
  a_rsp_err_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |->
                   (rsp_o.corr == '0) && (rsp_o.uncorr == '0))
  else $error("ib_icache: corrected or uncorrectable flags on a response");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, flush_i, rsp_valid_o, gnt_o, fill_valid_o}
  ))
  else $error("ib_icache: control unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_icache
