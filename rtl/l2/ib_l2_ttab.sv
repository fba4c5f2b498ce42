// ib_l2_ttab: transaction table of one L2 bank (doc/l2.rst, transaction table).
// Function: L2TtabEntries entries, each a transaction in progress or queued, with its line
//   buffer (WriteBack data, snoop data or fill data). Per-line queue: a new entry for a line
//   that has an active entry waits for the youngest of them (the line's tail) and becomes ready
//   when that one is freed, so a line's transactions run one at a time in arrival order. The
//   bank's pipeline starts passes of ready entries and writes each entry's next state at its
//   decision stage; snoops leave per core from the entries (lowest first) and their answers are
//   written straight into the entries; an acknowledge frees the entry waiting for it.
// Latency: every update is visible the cycle after it; a waiter is ready the cycle after its
//   predecessor is freed; an entry whose snoops are all answered is done the next cycle.
module ib_l2_ttab
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg = IbCfgDefault,
    localparam int unsigned N   = L2TtabEntries,
    localparam int unsigned NC  = L2Cores
) (
    // Clock and reset
    input  logic                                 clk_i,         // clock
    input  logic                                 rst_ni,        // asynchronous reset, active low
    // Entries, read by the bank
    output l2_tt_t   [      N-1:0]               ent_o,
    output logic     [      N-1:0][ L2LineW-1:0] buf_o,
    // Allocation of a new request (entry alloc_idx_i, free)
    input  logic                                 alloc_i,
    input  logic     [L2TtabW-1:0]               alloc_idx_i,
    input  l2_breq_t                             alloc_req_i,
    input  logic                                 alloc_go_i,    // its lookup starts this cycle
    output logic                                 alloc_wait_o,  // the line is busy: it waits
    output logic                                 vict_lock_o,   // the line is being evicted
    // Pass starts (P0) and decisions (P3, P4)
    input  logic                                 pick_i,        // entry pick_idx_i starts a pass
    input  logic     [L2TtabW-1:0]               pick_idx_i,
    input  logic                                 fill_i,        // fill of entry fill_idx_i starts
    input  logic     [L2TtabW-1:0]               fill_idx_i,
    input  logic     [L2LineW-1:0]               fill_data_i,
    input  logic                                 upd_i,         // entry upd_idx_i's next state
    input  logic     [L2TtabW-1:0]               upd_idx_i,
    input  l2_tt_t                               upd_ent_i,
    // Snoops per core
    output logic     [     NC-1:0]               sq_valid_o,
    output l2_snpq_t [     NC-1:0]               sq_o,
    input  logic     [     NC-1:0]               sq_gnt_i,
    input  logic     [     NC-1:0]               ans_valid_i,
    input  l2_sans_t [     NC-1:0]               ans_i,
    // Acknowledges per core
    input  logic     [     NC-1:0]               ack_valid_i,
    input  logic     [     NC-1:0][L2ReqIdW-1:0] ack_id_i,
    output logic     [     NC-1:0]               ack_hit_o      // the acknowledge freed an entry
);

  l2_tt_t [N-1:0]              ent_q;
  logic   [N-1:0][L2LineW-1:0] buf_q;
  logic   [N-1:0]              tail_q;  // youngest entry of its line
  logic   [N-1:0][L2TtabW-1:0] wait_on_q;

  // ---------------------------------------------------------------------------------------------
  // Frees of this cycle: acknowledges, decisions to free
  // ---------------------------------------------------------------------------------------------
  logic   [N-1:0]              freeing;
  logic   [N-1:0][     NC-1:0] ack_match;

  always_comb begin
    for (int unsigned j = 0; j < N; j++) begin
      for (int unsigned k = 0; k < NC; k++) begin
        ack_match[j][k] = ack_valid_i[k] && (ent_q[j].st == TT_ACK) &&
                          (ent_q[j].src == L2SrcW'(k)) && (ent_q[j].id == ack_id_i[k]);
      end
      freeing[j] = (ack_match[j] != '0) ||
                   (upd_i && (upd_idx_i == L2TtabW'(j)) && (upd_ent_i.st == TT_FREE));
    end
    for (int unsigned k = 0; k < NC; k++) begin
      ack_hit_o[k] = 1'b0;
      for (int unsigned j = 0; j < N; j++) ack_hit_o[k] = ack_hit_o[k] || ack_match[j][k];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line match of a new request: the tail of its line (not freed in this cycle), a victim lock
  // ---------------------------------------------------------------------------------------------
  logic [      N-1:0] tail_match;
  logic [L2TtabW-1:0] tail_idx;

  always_comb begin
    tail_match  = '0;
    tail_idx    = '0;
    vict_lock_o = 1'b0;
    for (int unsigned j = 0; j < N; j++) begin
      tail_match[j] = (ent_q[j].st != TT_FREE) && tail_q[j] && !freeing[j] &&
                      (ent_q[j].addr[31:5] == alloc_req_i.addr[31:5]);
      if (tail_match[j]) tail_idx = L2TtabW'(j);
      if ((ent_q[j].st != TT_FREE) && ent_q[j].vict_valid &&
          (ent_q[j].vict_line == alloc_req_i.addr[31:5])) begin
        vict_lock_o = 1'b1;
      end
    end
    alloc_wait_o = (tail_match != '0);
  end

  // ---------------------------------------------------------------------------------------------
  // Snoops to send: the lowest entry with a snoop for core k
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0][N-1:0] sq_sel;

  always_comb begin
    sq_sel = '0;
    for (int unsigned k = 0; k < NC; k++) begin
      sq_valid_o[k] = 1'b0;
      sq_o[k]       = '0;
      for (int unsigned j = 0; j < N; j++) begin
        if ((ent_q[j].st == TT_SNOOP) && ent_q[j].snp_send[k] && !sq_valid_o[k]) begin
          sq_valid_o[k] = 1'b1;
          sq_sel[k][j]  = 1'b1;
          sq_o[k].op    = ent_q[j].snp_op;
          sq_o[k].line  = ent_q[j].vict_valid ? ent_q[j].vict_line : ent_q[j].addr[31:5];
          sq_o[k].idx   = L2TtabW'(j);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------------------------
  for (genvar j = 0; j < N; j++) begin : g_ent
    logic            alloc;
    logic            pick;
    logic            fill;
    logic            upd;
    logic            wake;
    logic   [NC-1:0] gnt;
    logic   [NC-1:0] ans;
    l2_tt_t          nxt;

    assign alloc = alloc_i && (alloc_idx_i == L2TtabW'(j));
    assign pick  = pick_i && (pick_idx_i == L2TtabW'(j));
    assign fill  = fill_i && (fill_idx_i == L2TtabW'(j));
    assign upd   = upd_i && (upd_idx_i == L2TtabW'(j));
    assign wake  = (ent_q[j].st == TT_WAIT) && freeing[wait_on_q[j]];

    for (genvar k = 0; k < NC; k++) begin : g_k
      assign gnt[k] = sq_gnt_i[k] && sq_sel[k][j];
      assign ans[k] = ans_valid_i[k] && (ans_i[k].idx == L2TtabW'(j));
    end

    always_comb begin
      nxt = ent_q[j];
      if (alloc) begin
        nxt      = '0;
        nxt.st   = alloc_wait_o ? TT_WAIT : (alloc_go_i ? TT_PIPE : TT_READY);
        nxt.src  = alloc_req_i.src;
        nxt.op   = alloc_req_i.op;
        nxt.mop  = alloc_req_i.mop;
        nxt.id   = alloc_req_i.id;
        nxt.addr = alloc_req_i.addr;
      end else if (upd) begin
        nxt = upd_ent_i;
      end else if (pick || fill) begin
        nxt.st = TT_PIPE;
      end else if (freeing[j]) begin
        nxt.st = TT_FREE;
      end else if (wake) begin
        nxt.st = TT_READY;
      end else begin
        if ((ent_q[j].st == TT_READY) && (ent_q[j].retry != '0)) nxt.retry = ent_q[j].retry - 3'd1;
        for (int unsigned k = 0; k < NC; k++) begin
          if (gnt[k]) begin
            nxt.snp_send[k] = 1'b0;
            nxt.snp_wait[k] = 1'b1;
          end
          if (ans[k]) begin
            nxt.snp_wait[k] = 1'b0;
            nxt.snp_pres[k] = ans_i[k].was_present;
            if (ans_i[k].data_valid) nxt.snp_data = 1'b1;
          end
        end
        if ((ent_q[j].st == TT_SNOOP) && (ent_q[j].snp_send == '0) &&
            (ent_q[j].snp_wait == '0)) begin
          nxt.st = TT_SDONE;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ent_q[j]     <= '0;
        tail_q[j]    <= 1'b0;
        wait_on_q[j] <= '0;
      end else begin
        ent_q[j] <= nxt;
        if (alloc) begin
          tail_q[j]    <= 1'b1;
          wait_on_q[j] <= tail_idx;
        end else if (alloc_i && alloc_wait_o && (tail_idx == L2TtabW'(j))) begin
          tail_q[j] <= 1'b0;  // a younger entry of the line takes the tail
        end
      end
    end

    // Line buffer: WriteBack data at allocation, the fill, or a snoop answer's line.
    always_ff @(posedge clk_i) begin
      if (alloc) buf_q[j] <= alloc_req_i.data;
      else if (fill) buf_q[j] <= fill_data_i;
      else if (ans[0] && ans_i[0].data_valid) buf_q[j] <= ans_i[0].data;
      else if (ans[1] && ans_i[1].data_valid) buf_q[j] <= ans_i[1].data;
    end

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    a_alloc_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> ent_q[j].st == TT_FREE)
    else $error("ib_l2_ttab: entry %0d allocated while in use", j);
    a_pick_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pick |-> ent_q[j].st inside {TT_READY, TT_SDONE})
    else $error("ib_l2_ttab: pass of entry %0d that is not ready", j);
    a_fill_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill |-> ent_q[j].st == TT_MISS)
    else $error("ib_l2_ttab: fill of entry %0d that has no miss", j);
    a_upd_pipe :
    assert property (@(posedge clk_i) disable iff (!rst_ni) upd |-> ent_q[j].st == TT_PIPE)
    else $error("ib_l2_ttab: decision for entry %0d that is not in the pipeline", j);
    a_ans_awaited :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (ans & ~ent_q[j].snp_wait) == '0 && (ans == '0 || ent_q[j].st == TT_SNOOP))
    else $error("ib_l2_ttab: snoop answer for entry %0d that awaits none", j);
    a_one_data_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(ans[0] && ans[1] && ans_i[0].data_valid && ans_i[1].data_valid))
    else $error("ib_l2_ttab: two snoop answers with data for entry %0d", j);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  assign ent_o = ent_q;
  assign buf_o = buf_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // One transaction per line: of the entries of a line, all but one wait in its queue.
  for (genvar i = 0; i < N; i++) begin : g_chk_i
    for (genvar j = i + 1; j < N; j++) begin : g_chk_j
      a_one_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(!(ent_q[i].st inside {TT_FREE, TT_WAIT}) &&
                         !(ent_q[j].st inside {TT_FREE, TT_WAIT}) &&
                         ent_q[i].addr[31:5] == ent_q[j].addr[31:5]))
      else $error("ib_l2_ttab: entries %0d and %0d both active on one line", i, j);
    end
  end
  for (genvar k = 0; k < NC; k++) begin : g_chk_k
    logic [N-1:0] col;
    for (genvar j = 0; j < N; j++) begin : g_col
      assign col[j] = ack_match[j][k];
    end
    a_ack_one_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(col))
    else $error("ib_l2_ttab: acknowledge of core %0d matches several entries", k);
  end
  a_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sq_gnt_i & ~sq_valid_o) == '0)
  else $error("ib_l2_ttab: snoop granted that was not requested");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_ttab
