// ib_dcache_lk_state: the state updates and the error event of the lookup's stage L1
//   (combinational): state update port A (valid, unique, dirty, pseudo-LRU of one way), the
//   evict pulse
//   of a line leaving the cache and the lookup's error event, from the action ib_dcache_lookup
//   decided.
// Function: one update per cycle, by priority: a tag parity error invalidates the way; an
//   allocation invalidates the victim and makes it the most recently used; a walk step
//   invalidates (inval, flush) or cleans its way; an invalidation of the hit way; a to-Shared
//   snoop makes the hit way Shared and clean; a CBO clean of a dirty line cleans it; a store or
//   SC write dirties the hit way (a unique one: a write of a disabled cache to a Shared line
//   keeps it clean); a read, AMO or upgrade allocation touches it. Every invalidation clears
//   unique too. The evict pulse names the line that leaves (only the set for a parity error).
// Latency: combinational (part of ib_dcache_lookup's stage L1).
// Handshakes: none.
module ib_dcache_lk_state
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned WayW   = (Cfg.DcacheWays > 2) ? 2 : 1,
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned TagW   = dc_tag_w(Cfg),
    localparam int unsigned TagEW  = TagW + 1
) (
    // The lookup in L1 and the arrays
    input  logic                                  read_i,
    input  logic                                  read_behind_i,   // a read behind a pending read
    input  logic                                  rd_live_i,
    input  logic                                  store_i,
    input  logic                                  seq_i,
    input  logic                                  walk_i,
    input  logic          [      31:2]            addr_i,          // word address of the access
    input  logic          [IndexW-1:0]            index_i,
    input  logic          [  TagW-1:0]            tag_cmp_i,       // tag of the looked-up address
    input  logic          [       1:0]            walk_way_i,
    input  logic          [  Ways-1:0][TagEW-1:0] tag_i,
    input  logic          [  Ways-1:0]            dirty_i,
    input  logic                                  hit_unique_i,
    input  dc_walk_op_e                           walk_op_i,
    // Tag compare and way select
    input  logic                                  hit_i,
    input  logic          [       1:0]            hit_way_i,
    input  logic          [       1:0]            par_way_i,       // first way with a parity error
    input  logic                                  hit_double_i,
    input  logic          [       6:0]            hit_synd_i,
    input  logic          [       1:0]            victim_i,
    input  logic                                  victim_valid_i,
    input  logic          [  TagW-1:0]            walk_tag_i,
    input  logic                                  walk_valid_i,
    input  logic                                  walk_dirty_i,
    // The action decided
    input  logic                                  ev_par_i,        // tag parity error: invalidate
    input  logic                                  ev_ecc_i,        // a checked data word's error
    input  ib_err_class_e                         ecc_cls_i,
    input  logic                                  alloc_i,
    input  logic                                  walk_adv_i,
    input  logic                                  wb_load_act_i,   // a CBO or walk step writes back
    input  logic                                  inval_hit_i,
    input  logic                                  share_hit_i,     // to-Shared snoop keeps it
    input  logic                                  upg_i,           // upgrade of the hit way
    input  logic                                  wr_hit_i,
    input  logic                                  amo_i,           // an AMO hit goes to the engine
    // State update port A, evict pulse, error event
    output logic                                  a_en_o,
    output logic          [IndexW-1:0]            a_index_o,
    output logic          [       1:0]            a_way_o,
    output logic                                  a_valid_we_o,
    output logic                                  a_valid_o,
    output logic                                  a_unique_we_o,
    output logic                                  a_unique_o,
    output logic                                  a_dirty_we_o,
    output logic                                  a_dirty_o,
    output logic                                  a_touch_o,
    output logic                                  evict_o,
    output logic          [      31:0]            evict_addr_o,
    output logic                                  ev_valid_o,
    output ib_err_event_t                         ev_o
);

  // State update port A and the evict_o pulse (at most one line per cycle).
  always_comb begin
    a_en_o        = 1'b0;
    a_index_o     = index_i;
    a_way_o       = hit_way_i;
    a_valid_we_o  = 1'b0;
    a_valid_o     = 1'b0;
    a_unique_we_o = 1'b0;
    a_unique_o    = 1'b0;
    a_dirty_we_o  = 1'b0;
    a_dirty_o     = 1'b0;
    a_touch_o     = 1'b0;
    evict_o       = 1'b0;
    evict_addr_o  = {tag_cmp_i, index_i, 5'b00000};
    if (ev_par_i) begin
      a_en_o       = 1'b1;
      a_way_o      = walk_i ? walk_way_i : par_way_i;
      a_valid_we_o = 1'b1;
      a_dirty_we_o = 1'b1;
      evict_o      = 1'b1;
      evict_addr_o = {(walk_i ? walk_tag_i : tag_i[par_way_i][TagW-1:0]), index_i, 5'b00000};
    end else if (alloc_i) begin
      // The victim_i way is invalidated and becomes the most recently used of its set (the
      // replacement order follows the order of the misses).
      a_en_o       = 1'b1;
      a_way_o      = victim_i;
      a_valid_we_o = 1'b1;
      a_dirty_we_o = 1'b1;
      a_touch_o    = 1'b1;
      evict_o      = victim_valid_i;
      evict_addr_o = {tag_i[victim_i][TagW-1:0], index_i, 5'b00000};
    end else if (walk_i) begin
      a_way_o      = walk_way_i;
      evict_addr_o = {walk_tag_i, index_i, 5'b00000};
      if (walk_adv_i && walk_valid_i && (walk_op_i != WALK_CLEAN)) begin
        a_en_o       = 1'b1;
        a_valid_we_o = 1'b1;
        a_dirty_we_o = 1'b1;
        evict_o      = 1'b1;
      end else if (wb_load_act_i) begin
        a_en_o       = 1'b1;
        a_dirty_we_o = 1'b1;
      end
    end else if (inval_hit_i) begin
      a_en_o       = 1'b1;
      a_valid_we_o = 1'b1;
      a_dirty_we_o = 1'b1;
      evict_o      = 1'b1;
    end else if (share_hit_i) begin
      a_en_o        = 1'b1;
      a_dirty_we_o  = 1'b1;
      a_unique_we_o = 1'b1;
    end else if (seq_i && wb_load_act_i) begin
      // CBO clean of a dirty line: clean from now on, the buffer holds its data.
      a_en_o       = 1'b1;
      a_dirty_we_o = 1'b1;
    end else if (wr_hit_i) begin
      a_en_o       = 1'b1;
      a_dirty_we_o = 1'b1;
      a_dirty_o    = hit_unique_i;
      a_touch_o    = 1'b1;
    end else if (((read_i && rd_live_i && !read_behind_i) || amo_i || upg_i) && hit_i) begin
      a_en_o    = 1'b1;
      a_touch_o = 1'b1;
    end
    // An invalidated way is not unique either.
    if (a_valid_we_o) a_unique_we_o = 1'b1;
  end


  // Error event (one detector: a tag parity error or a checked data word).
  always_comb begin
    ev_valid_o     = ev_par_i || ev_ecc_i;
    ev_o           = '0;
    ev_o.src       = ESRC_DCACHE;
    ev_o.requester = store_i ? EREQ_DRAIN : (walk_i ? EREQ_SCRUB : EREQ_CORE_A);
    if (ev_par_i) begin
      // The tag is unknown: the address holds the set in its index bits (other bits zero), the
      // syndrome the way (bits 2:0) and the tag flag (bit 3).
      ev_o.kind = EKIND_PARITY;
      ev_o.cls = (walk_i ? walk_dirty_i : dirty_i[par_way_i[WayW-1:0]]) ? ECLS_FATAL
                                                                        : ECLS_CORRECTED;
      ev_o.addr[DcOffW+:IndexW] = index_i;
      ev_o.syndrome[2:0] = {1'b0, (walk_i ? walk_way_i : par_way_i)};
      ev_o.syndrome[DcSyndTagBit] = 1'b1;
    end else begin
      ev_o.kind     = hit_double_i ? EKIND_ECC_DOUBLE : EKIND_ECC_SINGLE;
      ev_o.cls      = ecc_cls_i;
      ev_o.addr     = {addr_i, 2'b00};
      ev_o.syndrome = hit_synd_i;
    end
  end

endmodule : ib_dcache_lk_state
