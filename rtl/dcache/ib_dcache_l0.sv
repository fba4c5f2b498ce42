// ib_dcache_l0: stage L0 of the D-cache lookup pipeline and the L1 registers.
// Function: arbitrates one lookup per cycle (engine > snoop > replays > read port > walk step >
//   sequenced port > drain; the read port selected last), decides the replays of the pending
//   read and of the waiting store, reads the arrays (tags, and data where the lookup needs them;
//   for the read port on its speculative valid) and registers the lookup for stage L1
//   (ib_dcache_lookup). The FENCE.I clean is granted here without a lookup.
// Latency: a granted request is in L1 the cycle after its grant.
// Handshakes: read, drain and sequenced ports valid/gnt, snoop req/gnt (grants from registered
//   state and the higher-priority requests); the engine's walk step is issued with walk_go_o.
module ib_dcache_l0
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         tcm_req_t = ib_pkg::ib_tcm_req_t,
    localparam int unsigned Mshrs     = Cfg.DcacheMshrs,
    localparam int unsigned NB        = dc_wb_slots(Cfg),      // write-back lines, snoop line
    localparam int unsigned IndexW    = dc_index_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dc_en_i,
    input ib_pma_t pma_i,  // memory attribute regions: non-cacheable AXI memory
    // Read port (loads, LR): the request with its full valid (an EX read only in the cycle EX
    // advances) and its speculative valid (the request without the EX advance, implied by
    // rd_valid_i); its set and row go to the arrays directly (ib_dcache)
    input logic rd_valid_i,
    input logic rd_spec_i,
    input tcm_req_t rd_req_i,
    output logic rd_gnt_o,
    input logic rd_live_i,  // the next read answered belongs to the live uop in ME
    input logic rd_oldest_i,  // and that uop is the oldest
    // Drain port (committed stores)
    input logic st_valid_i,
    input tcm_req_t st_req_i,
    output logic st_gnt_o,
    // Sequenced port
    input logic dcs_valid_i,
    input dcs_req_t dcs_req_i,
    output logic dcs_gnt_o,
    output logic dcs_take_o,  // granted, needs a lookup
    output logic dcs_all_take_o,  // FENCE.I clean granted (no lookup)
    // Snoop lookup
    input logic snp_req_i,
    input logic [DcLineW-1:0] snp_line_i,
    output logic snp_gnt_o,
    // Engine
    input logic eng_busy_i,  // the engine owns L0
    input logic eng_copy_i,  // L0 copy read this cycle
    input logic [IndexW-1:0] eng_copy_index_i,
    input logic [DcRowW-1:0] eng_copy_row_i,
    input logic [1:0] eng_copy_way_i,
    input logic walk_active_i,
    input logic walk_step_i,  // engine wants a walk step
    input logic [IndexW-1:0] walk_set_i,
    input logic [1:0] walk_way_i,
    input logic any_dirty_i,
    output logic walk_go_o,  // step issued in L0
    output logic walk_start_o,  // FENCE.I clean
    // What a waiting request may wait for: MSHRs, write-back buffer lines, the uncached path
    input logic [Mshrs-1:0] ms_active_i,
    input logic [Mshrs-1:0][DcLineW-1:0] ms_line_i,
    input logic [NB-1:0] wb_busy_i,  // per buffer line (write-back lines, snoop line)
    input logic [NB-1:0][DcLineW-1:0] wb_line_i,
    input logic wb_full_i,  // no write-back line can be loaded
    input logic uc_idle_i,
    // Pending read (ib_dcache_ldq) and its replay
    input logic ld_pend_i,
    input logic ld_wait_i,  // it waits for a replay
    input logic [31:0] ld_addr_i,
    input logic ld_user_i,
    input logic ld_lock_i,  // it is an LR
    input logic ld2_i,  // a read waits behind it
    output logic ld_replay_o,
    // Held requests (ib_dcache_held): sequenced operation, waiting store and its replay
    input logic sq_pend_i,
    input logic sq_hold_i,
    input logic sq_done_i,
    input logic [DcLineW-1:0] sq_line_i,
    output logic sq_ok_o,  // nothing the held sequenced operation waits for is left
    input logic sr_pend_i,
    input logic [31:0] sr_addr_i,
    input logic [7:0] sr_be_i,
    input logic [63:0] sr_data_i,
    input logic sr_user_i,
    // L0 array reads: enables, the core read takes the read port (its set and row are selected
    // last in the arrays), the set and row of the other requester
    output logic l0_tag_rd_o,
    output logic l0_data_rd_o,
    output logic l0_core_rd_o,
    output logic [IndexW-1:0] l0_index_o,
    output logic [DcRowW-1:0] l0_row_o,
    // L1 registers
    output logic l1_valid_o,
    output dc_lk_kind_e l1_kind_o,
    output logic l1_replay_o,  // the read in L1 is the pending read's replay
    output logic l1_st_rep_o,  // the store in L1 is the waiting store's replay
    output logic [31:0] l1_addr_o,
    output logic [7:0] l1_be_o,
    output logic [63:0] l1_wdata_o,
    output logic l1_user_o,
    output logic l1_lock_o,  // the read is an LR
    output dcs_req_t l1_seq_o,
    output logic [1:0] l1_way_o,  // copy and walk: the way
    output logic l1_writes_o  // L1 may write a data RAM
);

  // ---------------------------------------------------------------------------------------------
  // L1 registers
  // ---------------------------------------------------------------------------------------------
  logic               l1_valid_q;
  dc_lk_kind_e        l1_kind_q;
  logic               l1_replay_q;
  logic               l1_st_rep_q;
  logic        [31:0] l1_addr_q;
  logic        [ 7:0] l1_be_q;
  logic        [63:0] l1_wdata_q;
  logic               l1_user_q;
  logic               l1_lock_q;
  dcs_req_t           l1_seq_q;
  logic        [ 1:0] l1_way_q;

  // ---------------------------------------------------------------------------------------------
  // Common conditions and replays
  // ---------------------------------------------------------------------------------------------
  logic               l1_writes;
  logic               l1_seq;
  logic               st_full;

  assign l1_writes = l1_valid_q && (l1_kind_q == LK_STORE || l1_kind_q == LK_SEQ);
  assign l1_seq    = l1_valid_q && (l1_kind_q == LK_SEQ);
  // A full-word store needs no data read (nothing to merge).
  assign st_full   = (st_req_i.be == 8'h0f) || (st_req_i.be == 8'hf0);

  // A waiting request is looked up again once nothing it may wait for is left: no MSHR and no
  // write-back line holds its line, an MSHR is free, a write-back line can be loaded (for a
  // dirty victim) and the uncached path is idle (conservative: a request that needs no victim
  // line still waits for one).
  function automatic logic replay_ok(
      logic [DcLineW-1:0] line, logic [Mshrs-1:0] act, logic [Mshrs-1:0][DcLineW-1:0] lines,
      logic [NB-1:0] wbb, logic [NB-1:0][DcLineW-1:0] wbb_lines, logic wbb_full, logic uc_idle);
    logic ok;
    ok = !wbb_full && uc_idle && (act != '1);
    for (int unsigned i = 0; i < Mshrs; i++) begin
      if (act[i] && lines[i] == line) ok = 1'b0;
    end
    for (int unsigned i = 0; i < NB; i++) begin
      if (wbb[i] && wbb_lines[i] == line) ok = 1'b0;
    end
    return ok;
  endfunction

  logic ld_replay;
  logic sr_replay;
  logic rep_any;

  logic ld_ok;
  logic sq_ok;
  logic sr_ok;

  assign ld_ok = replay_ok(
      ld_addr_i[31:DcOffW], ms_active_i, ms_line_i, wb_busy_i, wb_line_i, wb_full_i, uc_idle_i
  );
  assign sq_ok = replay_ok(
      sq_line_i, ms_active_i, ms_line_i, wb_busy_i, wb_line_i, wb_full_i, uc_idle_i
  );
  assign sr_ok = replay_ok(
      sr_addr_i[31:DcOffW], ms_active_i, ms_line_i, wb_busy_i, wb_line_i, wb_full_i, uc_idle_i
  );

  // A snoop takes L0 before every request of the core (never while L1 writes a data RAM or the
  // engine owns L0: the line's state is then settled when the snoop reaches L1).
  logic snp_take;
  logic l0_busy;

  assign snp_take = snp_req_i && !eng_busy_i && !l1_writes;
  assign snp_gnt_o = snp_take;
  assign l0_busy = eng_busy_i || snp_take;

  // A read of AXI memory with the cache disabled is replayed once its uop is the oldest (it then
  // goes to the bus uncached), or once no live uop waits for it (it is then answered at once).
  assign ld_replay = !l0_busy && !l1_writes && ld_pend_i && ld_wait_i && ld_ok
                  && ((dc_en_i && !ib_pma_hit(
      pma_i, ld_addr_i
  )) || rd_oldest_i || !rd_live_i);
  assign sr_replay = !l0_busy && !l1_writes && !ld_replay && sr_pend_i
                  && !(l1_valid_q && l1_kind_q == LK_STORE) && sr_ok;
  assign rep_any = ld_replay || sr_replay;

  // ---------------------------------------------------------------------------------------------
  // L0: grants and the lookup of this cycle
  // ---------------------------------------------------------------------------------------------
  // The core read enters last. Every other requester is arbitrated among the others from early
  // terms (registered state and the other ports: the *_oth terms), as if the read did not take
  // L0; the read's grant (early) and its valid then pick between the read and that winner in one
  // multiplexer in front of the arrays and the L1 registers, and the read clears the grants of
  // the requesters below it (walk step, sequenced port, drain).
  //
  // The arrays are read for the core read on its speculative valid (rd_spec_i: the request
  // without the divider's and the FPU's terms of the EX advance; it still waits for the LSU's
  // own ME stall): the RAM address, the read enables and the requesters below the read depend
  // on rd_spec_i and the early grant only, never on rd_valid_i. The L1 registers take the read
  // only with its full valid (rd_valid_i, which implies rd_spec_i): a speculative read that is
  // not taken leaves L1 empty, so no lookup sees its data, and the next lookup reads the arrays
  // again. A speculative read that is not taken comes only from an EX read held by a stall that
  // does not come from the LSU (the divider, the FPU): it holds the walk step, the sequenced port
  // and the drain for that stall only, and the engine (fills, copies, AMO and scrub writes), the
  // snoop and the replays are above the read. The arrays read the core read's set (speculative
  // or taken). Kept, as rd_gnt_l0 below, so that synthesis does not merge the late valid into
  // the terms of the grant or push it into the array address decode.
  (* keep *)
  logic               rd_arr;
  logic               rd_take;
  logic               dcs_l0;  // the sequenced request needs a lookup
  logic               dcs_gnt_oth;
  logic               dcs_take_oth;
  logic               dcs_take;
  logic               dcs_all_take;
  logic               walk_go_oth;
  logic               st_gnt_oth;
  logic               st_take_oth;
  logic               l0_free_oth;
  logic               oth_valid;
  dc_lk_kind_e        oth_kind;
  logic        [31:0] oth_addr;
  logic        [ 7:0] oth_be;
  logic        [63:0] oth_wdata;
  logic               oth_user;
  logic               oth_lock;
  logic        [ 1:0] oth_way;
  logic               l0_valid;
  dc_lk_kind_e        l0_kind;
  logic        [31:0] l0_addr;
  logic               l0_user;
  logic               l0_lock;
  logic        [ 1:0] l0_way;

  // The read port: no data write in L1, no read waiting behind another (at most the pending read
  // and one read behind it). A read granted while another is pending is looked up in the next
  // cycle: as a normal lookup if the pending read was answered in this cycle (a load that
  // follows a miss into ME is granted with the miss's answer), else it waits behind it. An
  // engine copy read always comes with the engine's busy (ib_dcache_eng); it is excluded here as
  // well so that the read's select stays one gate on early terms.
  logic               l1_read_waits;
  (* keep *)
  logic               rd_gnt_l0;

  assign l1_read_waits = l1_valid_q && (l1_kind_q == LK_READ) && !l1_replay_q && ld_pend_i;
  assign rd_gnt_o = !l0_busy && !l1_writes && !rep_any && !l1_read_waits && !ld2_i && !sr_pend_i;
  assign rd_gnt_l0 = rd_gnt_o && !eng_copy_i;
  assign rd_arr = rd_spec_i && rd_gnt_l0;
  assign rd_take = rd_valid_i && rd_gnt_l0;
  assign l0_free_oth = !l0_busy && !rep_any;

  assign walk_go_oth = l0_free_oth && !l1_writes && walk_step_i
                    && !(l1_valid_q && l1_kind_q == LK_WALK);
  assign walk_go_o = walk_go_oth && !rd_arr;

  // Sequenced operations one at a time, behind every store the cache still holds, and not while
  // the hold after an answer "again" lasts (the operation is asked again once what it waits
  // for has ended). The FENCE.I clean needs no lookup: it starts a walk (or is done) once no
  // store is held anywhere.
  assign dcs_l0 = (dcs_req_i.op != DCS_CLEAN_ALL);
  always_comb begin
    dcs_gnt_oth = 1'b0;
    if (!sq_pend_i && !sr_pend_i && !sq_done_i && !sq_hold_i) begin
      if (dcs_l0) begin
        dcs_gnt_oth = l0_free_oth && !walk_go_oth && !l1_writes;
      end else begin
        dcs_gnt_oth = !walk_active_i && (ms_active_i == '0) && !l1_writes;
      end
    end
  end
  assign dcs_gnt_o = dcs_gnt_oth && !(rd_arr && dcs_l0);
  assign dcs_take_oth = dcs_valid_i && dcs_gnt_oth && dcs_l0;
  assign dcs_take = dcs_take_oth && !rd_arr;
  assign dcs_all_take = dcs_valid_i && dcs_gnt_o && !dcs_l0;
  assign walk_start_o = dcs_all_take && any_dirty_i;

  // The drain: behind every other request; a partial store only when L1 writes no data RAM.
  assign st_gnt_oth = l0_free_oth && !walk_go_oth && !(dcs_valid_i && dcs_l0) && !sr_pend_i
                   && !l1_seq && (!l1_writes || st_full);
  assign st_gnt_o = st_gnt_oth && !rd_arr;
  assign st_take_oth = st_valid_i && st_gnt_oth;

  // The lookup of the other requesters, in priority order, as if the read did not take L0. The
  // read's grant excludes the engine, the snoop and the replays, so when the read takes the
  // arrays the winner here is one of the requesters below it or none. The request fields that
  // reach the arrays come from these requesters only; a lookup that carries no user field takes
  // the read's (rd_req_i.user) as its default.
  always_comb begin
    oth_valid = 1'b1;
    oth_kind  = LK_NONE;
    oth_addr  = {st_req_i.addr[31:3], (st_req_i.be[7:4] != '0), 2'b00};
    oth_be    = st_req_i.be;
    oth_wdata = st_req_i.wdata;
    oth_user  = rd_req_i.user;
    oth_lock  = 1'b0;
    oth_way   = eng_copy_way_i;
    if (eng_copy_i) begin
      oth_kind = LK_COPY;
      oth_addr = {{(32 - DcOffW - IndexW) {1'b0}}, eng_copy_index_i, eng_copy_row_i, 3'b000};
    end else if (eng_busy_i) begin
      oth_valid = 1'b0;
    end else if (snp_take) begin
      oth_kind = LK_SNOOP;
      oth_addr = {snp_line_i, 5'b00000};
    end else if (ld_replay) begin
      oth_kind = LK_READ;
      oth_addr = ld_addr_i;
      oth_user = ld_user_i;
      oth_lock = ld_lock_i;
    end else if (sr_replay) begin
      oth_kind  = LK_STORE;
      oth_addr  = sr_addr_i;
      oth_be    = sr_be_i;
      oth_wdata = sr_data_i;
      oth_user  = sr_user_i;
    end else if (walk_go_oth) begin
      oth_kind = LK_WALK;
      oth_addr = {{(32 - DcOffW - IndexW) {1'b0}}, walk_set_i, 5'b00000};
      oth_way  = walk_way_i;
    end else if (dcs_take_oth) begin
      oth_kind = LK_SEQ;
      oth_addr = dcs_req_i.addr;
      oth_user = dcs_req_i.user;
    end else if (st_take_oth) begin
      // Bit 2 of a store's address (the default) selects the 32-bit half its byte enables fall
      // in.
      oth_kind = LK_STORE;
      oth_user = st_req_i.user;
    end else begin
      oth_valid = 1'b0;
    end
  end

  // Array reads: tags for every lookup; data for reads, sequenced operations, copies and partial
  // stores (never while L1 writes a data RAM: those requests wait for it). The core read's
  // select and read enables enter last, in one gate each; its set and row are selected in the
  // arrays, behind their write address multiplexers.
  logic oth_tag_rd;
  logic oth_data_rd;

  assign oth_tag_rd = oth_valid && (oth_kind != LK_COPY);
  assign oth_data_rd = oth_valid && ((oth_kind == LK_READ) || (oth_kind == LK_SEQ)
                    || (oth_kind == LK_COPY)
                    || ((oth_kind == LK_STORE) && (oth_be != 8'h0f) && (oth_be != 8'hf0)));
  assign l0_tag_rd_o = rd_arr || oth_tag_rd;
  assign l0_data_rd_o = rd_arr || oth_data_rd;
  assign l0_core_rd_o = rd_arr;
  assign l0_index_o = oth_addr[DcOffW+:IndexW];
  assign l0_row_o = oth_addr[DcRowLsb+:DcRowW];

  // L1 takes the read with its full valid; the other requester when the read does not take the
  // arrays.
  assign l0_valid = rd_take || (oth_valid && !rd_arr);
  assign l0_kind = rd_take ? LK_READ : oth_kind;
  assign l0_addr = rd_take ? rd_req_i.addr : oth_addr;
  assign l0_user = rd_take ? rd_req_i.user : oth_user;
  assign l0_lock = rd_take ? rd_req_i.lock : oth_lock;
  assign l0_way = rd_take ? eng_copy_way_i : oth_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q  <= 1'b0;
      l1_kind_q   <= LK_NONE;
      l1_replay_q <= 1'b0;
      l1_st_rep_q <= 1'b0;
    end else begin
      l1_valid_q  <= l0_valid;
      l1_kind_q   <= l0_valid ? l0_kind : LK_NONE;
      l1_replay_q <= ld_replay;
      l1_st_rep_q <= sr_replay;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l0_valid) begin
      l1_addr_q  <= l0_addr;
      l1_be_q    <= oth_be;
      l1_wdata_q <= oth_wdata;
      l1_user_q  <= l0_user;
      l1_lock_q  <= l0_lock;
      l1_seq_q   <= dcs_req_i;
      l1_way_q   <= l0_way;
    end
  end

  assign l1_valid_o     = l1_valid_q;
  assign l1_kind_o      = l1_kind_q;
  assign l1_replay_o    = l1_replay_q;
  assign l1_st_rep_o    = l1_st_rep_q;
  assign l1_addr_o      = l1_addr_q;
  assign l1_be_o        = l1_be_q;
  assign l1_wdata_o     = l1_wdata_q;
  assign l1_user_o      = l1_user_q;
  assign l1_lock_o      = l1_lock_q;
  assign l1_seq_o       = l1_seq_q;
  assign l1_way_o       = l1_way_q;
  assign l1_writes_o    = l1_writes;
  assign ld_replay_o    = ld_replay;
  assign sq_ok_o        = sq_ok;
  assign dcs_take_o     = dcs_take;
  assign dcs_all_take_o = dcs_all_take;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The full valid implies the speculative one.
  a_rd_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> rd_spec_i);
  // An engine copy read comes with the engine's busy (the read's grant excludes both).
  a_copy_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) eng_copy_i |-> eng_busy_i);
  // One lookup per cycle (the arrays have one port): at most one requester takes L0. The takes,
  // in the priority order: the engine (it owns L0), the snoop, the replays of the pending read
  // and of the waiting store, the read port (its array read, speculative or taken), the walk
  // step, the sequenced port (a lookup) and the drain. The FENCE.I clean takes no lookup.
  logic [7:0] sva_takes;

  assign sva_takes = {
    eng_busy_i,
    snp_gnt_o,
    ld_replay,
    sr_replay,
    l0_core_rd_o,
    walk_go_o,
    dcs_take,
    st_valid_i && st_gnt_o
  };

  a_l0_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(sva_takes));
  // Each take puts its own lookup into L1: the grants above and the lookup's selection (the
  // priority chain of the other requesters, the read selected last) agree on the winner.
  a_l1_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_copy_i |=> l1_valid_q && (l1_kind_q == LK_COPY));
  a_l1_eng :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eng_busy_i && !eng_copy_i |=> !l1_valid_q);
  a_l1_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_gnt_o |=> l1_valid_q && (l1_kind_q == LK_SNOOP));
  a_l1_ld_rep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ld_replay |=> l1_valid_q && (l1_kind_q == LK_READ) && l1_replay_q);
  a_l1_sr_rep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sr_replay |=> l1_valid_q && (l1_kind_q == LK_STORE) && l1_st_rep_q);
  a_l1_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i && rd_gnt_o |=> l1_valid_q && (l1_kind_q == LK_READ) && !l1_replay_q
                               && (l1_addr_q == $past(
      rd_req_i.addr
  )));
  a_l1_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_go_o |=> l1_valid_q && (l1_kind_q == LK_WALK));
  a_l1_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dcs_take |=> l1_valid_q && (l1_kind_q == LK_SEQ));
  a_l1_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_valid_i && st_gnt_o |=> l1_valid_q && (l1_kind_q == LK_STORE) && !l1_st_rep_q);
  // The grants of the ports come from registered state and the requesters above them, without
  // their own valid (valid/gnt: a request is taken when both are high), so a grant without a
  // request is legal. What comes only with a request is the lookup: a read, store or sequenced
  // operation of a port in L1 was requested and granted in the cycle before, the read with its
  // full valid; a speculative read that is not taken leaves L1 empty.
  a_l1_read_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_valid_q && (l1_kind_q == LK_READ) && !l1_replay_q |-> $past(
      rd_valid_i && rd_gnt_o
  ));
  a_l1_store_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_valid_q && (l1_kind_q == LK_STORE) && !l1_st_rep_q |-> $past(
      st_valid_i && st_gnt_o
  ));
  a_l1_seq_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_valid_q && (l1_kind_q == LK_SEQ) |-> $past(
      dcs_valid_i && dcs_gnt_o && dcs_l0
  ));
  a_spec_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l0_core_rd_o && !rd_valid_i |=> !l1_valid_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

  // Request fields used elsewhere or not at all: lock and write flags of the ports.
  logic unused_req;
  assign unused_req = ^{rd_req_i.we, rd_req_i.be, rd_req_i.wdata, st_req_i.we,
                        st_req_i.lock, st_req_i.addr[2:0]};

endmodule : ib_dcache_l0
