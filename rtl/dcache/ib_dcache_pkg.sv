// ib_dcache_pkg: geometry, request kinds and encodings of the D-cache and the AXI data master.
// The line is 32 bytes: four 64-bit rows of two 32-bit SECDED words. Sets, index and tag widths
// follow from the configuration (functions below). The sequenced port (AMO, SC, cache-block
// operations, FENCE.I clean) carries dcs_req_t / dcs_rsp_t between the LSU and the cache.
// Constants, types and pure functions only: no logic, no latency, no handshakes.
package ib_dcache_pkg;

  import ib_pkg::*;

  // Line geometry (fixed: the configuration's CacheLineBytes must be 32).
  localparam int unsigned DcLineBytes = 32;
  localparam int unsigned DcOffW = 5;  // byte offset in the line
  localparam int unsigned DcRows = 4;  // 64-bit rows per line
  localparam int unsigned DcRowW = 2;
  localparam int unsigned DcRowLsb = 3;  // lowest address bit of the row in the line
  localparam int unsigned DcCodeW = 39;  // SECDED (39,32) code word
  localparam int unsigned DcLineW = 32 - DcOffW;  // line address width
  // Syndrome field of a tag parity event: bits 2:0 the way, this bit set (tag)
  localparam int unsigned DcSyndTagBit = 3;

  function automatic int unsigned dc_sets(ib_cfg_t cfg);
    return cfg.DcacheBytes / (cfg.DcacheWays * DcLineBytes);
  endfunction

  function automatic int unsigned dc_index_w(ib_cfg_t cfg);
    return $clog2(dc_sets(cfg));
  endfunction

  // Row address in a way (set index and 64-bit row: the data RAMs' address), the read port's
  // early address field.
  function automatic int unsigned dc_row_addr_w(ib_cfg_t cfg);
    return dc_index_w(cfg) + DcRowW;
  endfunction
  // The row address of the default configuration: the default of the modules' type parameter
  // (each checks its width against its own configuration).
  typedef logic [dc_row_addr_w(IbCfgDefault)-1:0] dc_row_addr_t;

  function automatic int unsigned dc_tag_w(ib_cfg_t cfg);
    return 32 - DcOffW - dc_index_w(cfg);
  endfunction

  // Lines of the write-back buffer: two with two MSHRs (a store-miss stream with dirty victims
  // evicts a line every refill, faster than one line's copy, AW, W and B), one with one MSHR (an
  // eight-beat refill outlasts a write-back, so a second line never shortens a miss).
  function automatic int unsigned dc_wb_lines(ib_cfg_t cfg);
    return (cfg.DcacheMshrs > 1) ? 2 : 1;
  endfunction

  // Buffer lines: the write-back lines, then the evict line (a clean line leaving the cache is
  // announced by an Evict from there), last the snoop line (a dirty line a snoop takes is
  // copied there for the snoop's answer; it is never written back).
  function automatic int unsigned dc_wb_slots(ib_cfg_t cfg);
    return dc_wb_lines(cfg) + 2;
  endfunction

  // AXI IDs of the data master (one transaction outstanding per ID); MSHR i reads with ID i,
  // write-back buffer line 0 writes with DcWbId, line 1 with DcWb1Id.
  localparam logic [3:0] DcUcReadId = 4'd3;
  localparam logic [3:0] DcWbId = 4'd4;
  localparam logic [3:0] DcUcWriteId = 4'd5;
  localparam logic [3:0] DcWb1Id = 4'd6;
  localparam logic [3:0] DcMaxId = DcWb1Id;  // highest ID issued to the data master
  localparam logic [3:0] DcEvictId = 4'd7;  // the Evict of the evict line (no bus transaction)

  // AxCACHE encodings (AXI4 memory types)
  localparam logic [3:0] AxCacheWriteBack = 4'b1111;  // write-back read and write allocate
  localparam logic [3:0] AxCacheNormalNc = 4'b0011;  // normal non-cacheable bufferable
  localparam logic [3:0] AxCacheDevice = 4'b0000;  // device non-bufferable

  // Operations of the sequenced port.
  typedef enum logic [2:0] {
    DCS_AMO       = 3'd0,
    DCS_SC        = 3'd1,
    DCS_CBO_CLEAN = 3'd2,
    DCS_CBO_FLUSH = 3'd3,
    DCS_CBO_INVAL = 3'd4,
    DCS_CLEAN_ALL = 3'd5
  } dcs_op_e;

  typedef struct packed {
    dcs_op_e     op;
    logic [31:0] addr;    // byte address (word-aligned for AMO and SC)
    ib_amo_op_e  amo_op;
    logic [31:0] wdata;   // AMO operand (rs2), SC data
    logic        user;    // access in U-mode
  } dcs_req_t;

  typedef struct packed {
    logic [31:0] rdata;    // AMO: old word
    logic        err;      // access fault (uncorrectable data, bus error or timeout of the refill)
    logic        sc_fail;  // SC: the line was no longer in the cache, nothing written
    logic        again;    // not performed: the cache started what it needs; request it again
  } dcs_rsp_t;

  // What a lookup (stage L0 to L1) does.
  typedef enum logic [3:0] {
    LK_NONE  = 4'd0,
    LK_READ  = 4'd1,  // load or LR from the read port, or its replay
    LK_STORE = 4'd2,  // drained store, or its replay
    LK_SEQ   = 4'd3,  // sequenced operation (AMO, SC, CBO), or its replay
    LK_COPY  = 4'd4,  // engine: read a row of a line into the write-back buffer
    LK_WALK  = 4'd5,  // engine: one way of one set in a whole-cache walk (tags only)
    LK_SNOOP = 4'd6   // snoop of the coherent interface (tags only)
  } dc_lk_kind_e;

  // A snoop's lookup decision (stage L1).
  typedef enum logic [1:0] {
    SNP_RES_RETRY = 2'd0,  // looked up again (a parity error on the set, a copy in progress)
    SNP_RES_MISS  = 2'd1,  // no copy: was-present clear
    SNP_RES_CLEAN = 2'd2,  // a clean line, now invalid: was-present, no data
    SNP_RES_DATA  = 2'd3   // the line's data from a buffer line
  } dc_snp_res_e;

  // Whole-cache walk operations.
  typedef enum logic [1:0] {
    WALK_CLEAN = 2'd0,
    WALK_INVAL = 2'd1,
    WALK_FLUSH = 2'd2
  } dc_walk_op_e;

  // Even parity of a tag.
  function automatic logic dc_parity(logic [31:0] tag);
    return ^tag;
  endfunction

  // Pseudo-LRU (tree) victim and update, for two or four ways. State bit 0 is the root (four
  // ways: 0 evicts from ways 0-1, 1 from ways 2-3); bits 1 and 2 choose within ways 0-1 and 2-3.
  // Two ways: bit 0 is the way to evict.
  function automatic logic [1:0] dc_plru_victim(int unsigned ways, logic [2:0] state);
    if (ways == 2) return {1'b0, state[0]};
    return state[0] ? {1'b1, state[2]} : {1'b0, state[1]};
  endfunction

  function automatic logic [2:0] dc_plru_touch(int unsigned ways, logic [2:0] state,
                                               logic [1:0] way);
    logic [2:0] s;
    s = state;
    if (ways == 2) begin
      s[0] = ~way[0];
    end else begin
      s[0] = ~way[1];
      if (way[1]) s[2] = ~way[0];
      else s[1] = ~way[0];
    end
    return s;
  endfunction

endpackage : ib_dcache_pkg
