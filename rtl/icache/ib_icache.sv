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
// RAM side (ib_icache_ram): one RAM action per cycle, fixed priority; tag compare; allocation;
// parity errors on a lookup invalidate the erring ways and replay the request, with an error
// event (corrected) in the next cycle.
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
    input  ib_pma_t                    pma_i,             // memory attribute regions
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
  logic ram2_eval;
  logic hi_fast;  // the upper block hits in this cycle's read
  logic hi_deny;  // PMP: no granule of l_nxt_q executable
  logic l_done;  // L's block is answered
  logic hi_next;  // L's lower block is answered alone, L takes the upper block
  // Lookup of the upper block (second tag copy)
  logic lk2_hit;
  logic [63:0] lk2_data;
  logic lk2_perr;  // tag (second copy) or data parity error
  logic lfb_dev_busy;  // a device read is outstanding
  logic [Ways-1:0] l_tag_perr;  // tag parity errors of L's set (both copies)
  logic arr_nxt;  // this cycle's read takes the next set for the second copy and lower half
  // New request
  logic new_fire;
  ic_req_kind_e new_kind;
  ib_region_e new_region;
  // L decode
  logic [IcLineAddrW-1:0] l_line;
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
  logic op_replay;
  logic op_new;
  logic linv_probe_gnt;
  logic linv_wr_gnt;
  logic pf_probe_gnt;
  logic inv_pend;  // an invalidation after a parity error is pending
  // Lookup results
  logic [Ways-1:0] lk_match;
  logic lk_hit;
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
  logic [EntW-1:0] alloc_rd_idx;
  logic [IcLineAddrW-1:0] alloc_line;
  logic [IcLineW-1:0] alloc_data;
  logic lfb_alloc_ok;
  logic alloc_free;
  logic [Ent-1:0] alloc_lock;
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
  logic pf_create_raw;  // the prefetch unit's candidate, before the attribute regions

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
  // A request granted as cacheable whose block lies in a memory attribute region is fetched
  // uncached: the region is matched here, on the registered block address (registers only,
  // beside the tag compare), not at the grant, so gnt_o and the fetch address path do not
  // depend on it.
  logic l_pma;

  assign l_pma = (l_kind_q == IC_REQ_CACHED) && ib_pma_hit(pma_i, {l_addr_q, 3'b000});
  assign l_cached = (l_kind_q == IC_REQ_CACHED) && !l_pma;
  assign l_unc = (l_kind_q == IC_REQ_UNC_MEM) || (l_kind_q == IC_REQ_UNC_DEV) || l_pma;

  // A fill buffer that holds the line answers before the RAMs (a line is never in both).
  assign use_lfb = l_wait_q || (l_cached && lfb_match);
  assign lfb_rd_idx = l_wait_q ? l_ent_q : lfb_match_idx;

  // While an invalidation is pending the RAM outputs predate it: the request is replayed.
  // Both tag copies of L's set are checked (the second one only when it was read at that set).
  assign ram_eval = l_valid_q && l_cached && !use_lfb && l_rd_q && !inv_pend;
  assign perr_now = ram_eval && ((l_tag_perr != '0) || (lk_hit && lk_data_perr));
  assign ram_hit = ram_eval && lk_hit && !perr_now;
  assign ram_miss = ram_eval && !lk_hit && (l_tag_perr == '0);

  // A PMP-denied request is answered with err in L without a bus read.
  assign l_done    = l_valid_q && ((l_kind_q == IC_REQ_ERR) || l_deny_q || (use_lfb && lfb_ready) ||
                                   ram_hit);
  // Upper block of a double grant from the read of the grant cycle: the hit way's next block, or
  // the next line's block 0 (second tag copy and lower data half read at the next set).
  assign ram2_eval = l_valid_q && l_dbl_q && l_rd_q && !inv_pend;
  assign hi_fast = ram2_eval && lk2_hit && !lk2_perr && !l_pma;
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
                         (!l_nofree_q || lfb_free_any) && !inv_pend;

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
  assign rsp_hi_valid_o = l_done && l_dbl_q && hi_fast;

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
    assign lfb_hold[e] = l_valid_q && l_wait_q && (l_ent_q == EntW'(e)) && !flush_i;
  end

  // ---------------------------------------------------------------------------------------------
  // RAM side: port arbitration, arrays, tag compare, allocation, parity recovery and events
  // ---------------------------------------------------------------------------------------------
  ib_icache_ram #(
      .Cfg(Cfg)
  ) u_ram (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .needs_read_i    (needs_read),
      .l_rd_i          (l_rd_q),
      .l_dbl_i         (l_dbl_q),
      .l_nrd_i         (l_nrd_q),
      .l_addr_i        (l_addr_q),
      .nxt_tag_i       (l_nxt_q[IcBlkAddrW-1:IndexW+2]),
      .nxt_blk_i       (l_nxt_q[1:0]),
      .perr_now_i      (perr_now),
      .hit_i           (ram_hit),
      .new_read_i      (new_fire && (new_kind == IC_REQ_CACHED)),
      .new_dbl_i       (new_dbl),
      .new_nxt_i       (new_nxt),
      .new_index_i     (req_i.addr[LineOffW+:IndexW]),
      .flush_i         (flush_i),
      .p_valid_i       (p_valid_q),
      .maint_pulse_i   (maint_pulse),
      .op_replay_o     (op_replay),
      .op_new_o        (op_new),
      .nxt_o           (arr_nxt),
      .inv_pend_o      (inv_pend),
      .tag_perr_o      (l_tag_perr),
      .match_o         (lk_match),
      .hit_o           (lk_hit),
      .data_o          (lk_data),
      .data_perr_o     (lk_data_perr),
      .hi_hit_o        (lk2_hit),
      .hi_data_o       (lk2_data),
      .hi_perr_o       (lk2_perr),
      .walk_i          (walk),
      .walk_index_i    (walk_index),
      .linv_probe_req_i(linv_probe_req),
      .linv_probe_gnt_o(linv_probe_gnt),
      .linv_check_i    (linv_check),
      .linv_tag_i      (linv_tag),
      .linv_index_i    (linv_index),
      .linv_wr_req_i   (linv_wr_req),
      .linv_ways_i     (linv_ways),
      .linv_wr_gnt_o   (linv_wr_gnt),
      .pf_probe_req_i  (pf_probe_req),
      .pf_probe_gnt_o  (pf_probe_gnt),
      .pf_check_i      (pf_check),
      .pf_line_i       (pf_line),
      .alloc_req_i     (alloc_req),
      .alloc_idx_i     (alloc_idx),
      .alloc_rd_idx_o  (alloc_rd_idx),
      .alloc_line_i    (alloc_line),
      .alloc_data_i    (alloc_data),
      .alloc_ok_i      (lfb_alloc_ok),
      .alloc_free_o    (alloc_free),
      .alloc_lock_o    (alloc_lock),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .inject_arm_i    (inject_arm_i),
      .inject_done_o   (inject_done_o)
  );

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
      .linv_probe_gnt_i(linv_probe_gnt),
      .linv_check_o    (linv_check),
      .linv_tag_o      (linv_tag),
      .linv_index_o    (linv_index),
      .linv_match_i    (lk_match),
      .linv_wr_req_o   (linv_wr_req),
      .linv_ways_o     (linv_ways),
      .linv_wr_gnt_i   (linv_wr_gnt),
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
      .probe_gnt_i(pf_probe_gnt),
      .check_o    (pf_check),
      .hit_i      (lk_hit),
      .lfb_match_i(lfb_pf_match),
      .free_two_i (lfb_free_two),
      .l_create_i (l_create),
      .pmp_entry_i(pmp_entry_i),
      .line_o     (pf_line),
      .user_o     (pf_user),
      .create_o   (pf_create_raw)
  );

  // No prefetch into a memory attribute region (its candidate line is registered there).
  assign pf_create = pf_create_raw && !ib_pma_hit(pma_i, {pf_line, 5'b00000});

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
      .alloc_free_i     (alloc_free),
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
  a_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_eval |-> $onehot0(lk_match))
  else $error("ib_icache: line in two ways");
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
