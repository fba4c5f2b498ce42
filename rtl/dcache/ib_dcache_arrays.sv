// ib_dcache_arrays: tag and data arrays of the D-cache, and its line state (valid, unique, dirty:
//   MESI) and pseudo-LRU state.
// Function: per way one tag RAM (Sets x (TagW + 1), bit TagW the tag's even parity) and two data
//   RAMs (Sets * 4 x 39, one per 32-bit half of a 64-bit row, SECDED code words), all
//   ib_ram_sp. A read (tag_rd_i, data_rd_i) reads every way at rd_index_i and rd_row_i, or at
//   core_addr_i for the core read (core_rd_i, selected last); a write goes to the RAMs selected
//   by tag_we_i / data_we_i. Valid, unique, dirty and pseudo-LRU state are flops, reset to
//   zero, read with every tag read into registers (the updates of the read cycle applied after
//   them), updated by two ports (A: the lookup stage, B: the maintenance engine; B wins on the
//   same line). A line is Invalid (valid clear),
//   Shared (valid), Exclusive (valid, unique) or Modified (valid, unique, dirty).
// Latency: RAM and state read data the cycle after the read; flop updates visible in the next
//   cycle.
// Handshakes: none. The caller never reads and writes one RAM in the same cycle (asserted).
module ib_dcache_arrays
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned Ways   = Cfg.DcacheWays,
    localparam int unsigned WayW   = (Cfg.DcacheWays > 2) ? 2 : 1,
    localparam int unsigned Sets   = dc_sets(Cfg),
    localparam int unsigned IndexW = dc_index_w(Cfg),
    localparam int unsigned TagW   = dc_tag_w(Cfg),
    localparam int unsigned TagEW  = TagW + 1,
    localparam int unsigned DataAW = IndexW + DcRowW                // data RAM address: set and row
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // RAM read (every way): enables; the core read (core_rd_i: at core_addr_i, set and row, late,
    // selected last) or another requester (rd_index_i, rd_row_i)
    input  logic                                        tag_rd_i,
    input  logic                                        data_rd_i,
    input  logic                                        core_rd_i,
    input  logic [DataAW-1:0]                           core_addr_i,
    input  logic [IndexW-1:0]                           rd_index_i,
    input  logic [DcRowW-1:0]                           rd_row_i,
    output logic [  Ways-1:0][  TagEW-1:0]              tag_o,          // cycle after the read
    output logic [  Ways-1:0][        1:0][DcCodeW-1:0] data_o,
    // RAM writes
    input  logic [  Ways-1:0]                           tag_we_i,
    input  logic [IndexW-1:0]                           tag_windex_i,
    input  logic [ TagEW-1:0]                           tag_wdata_i,
    input  logic [  Ways-1:0][        1:0]              data_we_i,      // per way and half
    input  logic [IndexW-1:0]                           data_windex_i,
    input  logic [DcRowW-1:0]                           data_wrow_i,
    input  logic [       1:0][DcCodeW-1:0]              data_wdata_i,
    // State of the set of the last tag read (cycle after the read, as the RAMs)
    output logic [  Ways-1:0]                           valid_o,
    output logic [  Ways-1:0]                           unique_o,
    output logic [  Ways-1:0]                           dirty_o,
    output logic [       1:0]                           plru_victim_o,
    output logic                                        any_dirty_o,
    // Per set: a way is dirty, a way is valid (the flops; for the walk's search of its sets)
    output logic [  Sets-1:0]                           set_dirty_o,
    output logic [  Sets-1:0]                           set_valid_o,
    // State update port A (lookup stage) and B (engine)
    input  logic                                        a_en_i,
    input  logic [IndexW-1:0]                           a_index_i,
    input  logic [       1:0]                           a_way_i,
    input  logic                                        a_valid_we_i,
    input  logic                                        a_valid_i,
    input  logic                                        a_unique_we_i,
    input  logic                                        a_unique_i,
    input  logic                                        a_dirty_we_i,
    input  logic                                        a_dirty_i,
    input  logic                                        a_touch_i,      // pseudo-LRU: way used
    input  logic                                        b_en_i,
    input  logic [IndexW-1:0]                           b_index_i,
    input  logic [       1:0]                           b_way_i,
    input  logic                                        b_valid_we_i,
    input  logic                                        b_valid_i,
    input  logic                                        b_unique_we_i,
    input  logic                                        b_unique_i,
    input  logic                                        b_dirty_we_i,
    input  logic                                        b_dirty_i,
    input  logic                                        b_touch_i
);

  if (Ways != 2 && Ways != 4) begin : g_chk_ways
    $error("ib_dcache_arrays: DcacheWays must be 2 or 4");
  end
  if ((Sets & (Sets - 1)) != 0 || Sets < 2) begin : g_chk_sets
    $error("ib_dcache_arrays: the number of sets must be a power of two");
  end

  localparam int unsigned DataDepth = Sets * DcRows;

  // Read address: the core read's set and row arrive late (the LSU's narrow add) and are
  // selected last, by core_rd_i, behind the write address multiplexers (the core read never
  // falls in a write cycle: the caller's grant excludes the engine and L1 writes, asserted).
  // The selected addresses are kept: synthesis then joins the late select in one multiplexer
  // in front of the address decode, rather than into it.
  (* keep *)
  logic [IndexW-1:0] rd_index;

  assign rd_index = core_rd_i ? core_addr_i[DcRowW+:IndexW] : rd_index_i;

  // ---------------------------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------------------------
  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic              tag_req;
    (* keep *)
    logic [IndexW-1:0] tag_addr_early;  // write or other read address (kept: from early terms)
    (* keep *)
    logic [IndexW-1:0] tag_addr;

    assign tag_req        = tag_rd_i || tag_we_i[w];
    assign tag_addr_early = tag_we_i[w] ? tag_windex_i : rd_index_i;
    assign tag_addr       = core_rd_i ? core_addr_i[DcRowW+:IndexW] : tag_addr_early;

    ib_ram_sp #(
        .Depth(Sets),
        .Width(TagEW)
    ) u_tag (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (tag_we_i[w]),
        .addr_i (tag_addr),
        .wdata_i(tag_wdata_i),
        .rdata_o(tag_o[w])
    );

    for (genvar h = 0; h < 2; h++) begin : g_half
      logic              data_req;
      (* keep *)
      logic [DataAW-1:0] data_addr_early;
      (* keep *)
      logic [DataAW-1:0] data_addr;

      assign data_req = data_rd_i || data_we_i[w][h];
      assign data_addr_early = data_we_i[w][h] ? {data_windex_i, data_wrow_i}
                                               : {rd_index_i, rd_row_i};
      assign data_addr = core_rd_i ? core_addr_i : data_addr_early;

      ib_ram_sp #(
          .Depth(DataDepth),
          .Width(DcCodeW)
      ) u_data (
          .clk_i  (clk_i),
          .req_i  (data_req),
          .we_i   (data_we_i[w][h]),
          .addr_i (data_addr),
          .wdata_i(data_wdata_i[h]),
          .rdata_o(data_o[w][h])
      );
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Valid, unique, dirty and pseudo-LRU flops
  // ---------------------------------------------------------------------------------------------
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Sets-1:0][Ways-1:0] unique_q;
  logic [Sets-1:0][Ways-1:0] dirty_q;
  logic [Sets-1:0][     2:0] plru_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      unique_q <= '0;
      dirty_q  <= '0;
      plru_q   <= '0;
    end else begin
      if (a_en_i) begin
        if (a_valid_we_i) valid_q[a_index_i][a_way_i[WayW-1:0]] <= a_valid_i;
        if (a_unique_we_i) unique_q[a_index_i][a_way_i[WayW-1:0]] <= a_unique_i;
        if (a_dirty_we_i) dirty_q[a_index_i][a_way_i[WayW-1:0]] <= a_dirty_i;
        if (a_touch_i) plru_q[a_index_i] <= dc_plru_touch(Ways, plru_q[a_index_i], a_way_i);
      end
      // Port B after port A: the engine's update wins on the same line.
      if (b_en_i) begin
        if (b_valid_we_i) valid_q[b_index_i][b_way_i[WayW-1:0]] <= b_valid_i;
        if (b_unique_we_i) unique_q[b_index_i][b_way_i[WayW-1:0]] <= b_unique_i;
        if (b_dirty_we_i) dirty_q[b_index_i][b_way_i[WayW-1:0]] <= b_dirty_i;
        if (b_touch_i) plru_q[b_index_i] <= dc_plru_touch(Ways, plru_q[b_index_i], b_way_i);
      end
    end
  end

  assign any_dirty_o = |dirty_q;

  for (genvar s = 0; s < Sets; s++) begin : g_set_sum
    assign set_dirty_o[s] = |dirty_q[s];
    assign set_valid_o[s] = |valid_q[s];
  end

  // ---------------------------------------------------------------------------------------------
  // State read: registered with the tag read at its set (the core read's, else rd_index_i; the
  // lookup's L0), so that the lookup's L1 starts from registers, not from a set multiplexer
  // behind its address register.
  // The updates made at the end of the read cycle are applied to the registered copy in L1 (an
  // index compare of registered values, beside the RAM access), so valid_o, dirty_o and the
  // victim equal the flops' state during L1.
  // ---------------------------------------------------------------------------------------------
  // One update of port A or B, as registered for the patch.
  typedef struct packed {
    logic [IndexW-1:0] index;
    logic [1:0]        way;
    logic              valid_we;
    logic              valid;
    logic              unique_we;
    logic              uniq;
    logic              dirty_we;
    logic              dirty;
    logic              touch;
  } st_upd_t;

  localparam int unsigned PortA = 0;
  localparam int unsigned PortB = 1;

  logic    [  Ways-1:0] valid_rd_q;
  logic    [  Ways-1:0] unique_rd_q;
  logic    [  Ways-1:0] dirty_rd_q;
  logic    [       2:0] plru_rd_q;
  logic    [IndexW-1:0] rd_index_q;
  logic    [       1:0] upd_en;
  st_upd_t [       1:0] upd;
  logic    [       1:0] upd_en_q;
  st_upd_t [       1:0] upd_q;

  assign upd_en[PortA] = a_en_i;
  assign upd_en[PortB] = b_en_i;
  assign upd[PortA] = {
    a_index_i,
    a_way_i,
    a_valid_we_i,
    a_valid_i,
    a_unique_we_i,
    a_unique_i,
    a_dirty_we_i,
    a_dirty_i,
    a_touch_i
  };
  assign upd[PortB] = {
    b_index_i,
    b_way_i,
    b_valid_we_i,
    b_valid_i,
    b_unique_we_i,
    b_unique_i,
    b_dirty_we_i,
    b_dirty_i,
    b_touch_i
  };

  always_ff @(posedge clk_i) begin
    if (tag_rd_i) begin
      valid_rd_q  <= valid_q[rd_index];
      unique_rd_q <= unique_q[rd_index];
      dirty_rd_q  <= dirty_q[rd_index];
      plru_rd_q   <= plru_q[rd_index];
      rd_index_q  <= rd_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_en_q <= '0;
    end else begin
      upd_en_q <= upd_en;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < 2; p++) begin
      if (upd_en[p]) upd_q[p] <= upd[p];
    end
  end

  // Same order as the flops: port A, then port B (B wins on the same way; the pseudo-LRU state
  // written by B is computed from the state before A's update).
  logic [2:0] plru_rd;

  always_comb begin
    valid_o  = valid_rd_q;
    unique_o = unique_rd_q;
    dirty_o  = dirty_rd_q;
    plru_rd  = plru_rd_q;
    for (int unsigned p = 0; p < 2; p++) begin
      if (upd_en_q[p] && (upd_q[p].index == rd_index_q)) begin
        if (upd_q[p].valid_we) valid_o[upd_q[p].way[WayW-1:0]] = upd_q[p].valid;
        if (upd_q[p].unique_we) unique_o[upd_q[p].way[WayW-1:0]] = upd_q[p].uniq;
        if (upd_q[p].dirty_we) dirty_o[upd_q[p].way[WayW-1:0]] = upd_q[p].dirty;
        if (upd_q[p].touch) plru_rd = dc_plru_touch(Ways, plru_rd_q, upd_q[p].way);
      end
    end
  end

  assign plru_victim_o = dc_plru_victim(Ways, plru_rd);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_core_rd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_rd_i |-> tag_rd_i && data_rd_i && (tag_we_i == '0) && (data_we_i == '0));
  a_tag_rw_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tag_rd_i && (tag_we_i != '0)));
  a_data_rw_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(data_rd_i && (data_we_i != '0)));
  // A dirty line is unique (Modified): no Shared line holds data the L2 lacks.
  a_dirty_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dirty_q & ~unique_q & valid_q) == '0);
  a_way_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!a_en_i || 32'(a_way_i) < Ways) && (!b_en_i || 32'(b_way_i) < Ways));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_arrays
