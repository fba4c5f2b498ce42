// ib_l2_arb: P0 of an L2 bank (doc/l2.rst, pipeline): the pass of the cycle and new requests.
// Function: the set interlock (a pass waits while a pass of its set is in P1 to P3 or the row
//   write of its set is registered); the response credits of each core (two slots, taken by a
//   core's lookup here, returned by the decision stage or by the response queue); one pass by
//   priority: a fill, a ready entry (round-robin: a lookup with a credit, or snoop answers to
//   install), the scrub, the walker's row read, then a new request straight into its lookup.
//   New requests (the cores, the control walker; round-robin, moving on with every request)
//   take a free entry whenever one is free, no entry locks their line as a victim and the
//   lookup in P3 cannot take their line as its victim.
// Latency: combinational from the requests to the tag read; the credits are registered.
// Handshakes: rq valid/ready (ready in the cycle of the allocation); fill valid/ready; the
//   walker's row read valid/ready.
module ib_l2_arb
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    parameter  int unsigned Bank = 0,
    localparam int unsigned IdxW = l2_index_w(Cfg),
    localparam int unsigned TagW = l2_tag_w(Cfg),
    localparam int unsigned N    = L2TtabEntries,
    localparam int unsigned NC   = L2Cores,
    localparam int unsigned NS   = NC + 1            // requesters: cores, control
) (
    // Clock and reset
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   init_busy_i,     // tag array being cleared
    // Passes in P1 to P3 and the registered row write (set interlock)
    input  logic                   p1_v_i,
    input  logic     [       31:5] p1_line_i,
    input  logic                   p2_v_i,
    input  logic     [       31:5] p2_line_i,
    input  logic                   p3_v_i,
    input  logic     [       31:5] p3_line_i,
    input  logic                   roww_v_i,
    input  logic     [   IdxW-1:0] roww_set_i,
    // Transaction table
    input  l2_tt_t   [      N-1:0] ent_i,
    input  logic                   alloc_wait_i,    // the new request's line is busy
    input  logic                   vict_lock_i,     // ... or locked as a victim
    input  logic                   p3_hold_v_i,     // the lookup in P3 may take ...
    input  logic     [       31:5] p3_hold_line_i,  // ... this line as its victim
    // New requests: core 0, core 1, control
    input  logic     [     NS-1:0] rq_valid_i,
    input  l2_breq_t [     NS-1:0] rq_i,
    output logic     [     NS-1:0] rq_ready_o,
    output logic                   alloc_o,         // entry alloc_idx_o taken
    output logic     [L2TtabW-1:0] alloc_idx_o,
    output l2_breq_t               alloc_req_o,     // by this request
    output logic                   alloc_go_o,      // its lookup starts now
    // Fill, scrub, the walker's row read
    input  logic                   fill_valid_i,
    input  logic     [L2TtabW-1:0] fill_idx_i,
    output logic                   fill_ready_o,
    input  logic                   scrub_v_i,
    input  logic     [   IdxW-1:0] scrub_set_i,
    input  logic                   tagrd_valid_i,
    input  logic     [   IdxW-1:0] tagrd_set_i,
    output logic                   tagrd_ready_o,
    // The pass (tag read)
    output logic                   p0_v_o,
    output l2_pass_e               p0_kind_o,
    output logic     [L2TtabW-1:0] p0_idx_o,
    output logic     [       31:5] p0_line_o,
    output logic     [   IdxW-1:0] p0_set_o,
    output logic                   pick_o,          // entry pick_idx_o starts a pass
    output logic     [L2TtabW-1:0] pick_idx_o,
    // Response credits returned per core: by the decision stage, by the response queues
    input  logic     [     NC-1:0] credit_give_i,
    input  logic     [     NC-1:0] rq_free_i
);

  function automatic logic [IdxW-1:0] set_of(logic [31:5] line);
    return line[6+:IdxW];
  endfunction

  logic [  NC-1:0][1:0] credit_q;  // free response slots per core
  logic [  NC-1:0]      credit_take;

  // Set interlock: a set with a pass in P1 to P3, or with its row write registered for the next
  // cycle (the decision's row is written from a register, one cycle after P3).
  logic [IdxW-1:0]      s1;
  logic [IdxW-1:0]      s2;
  logic [IdxW-1:0]      s3;
  assign s1 = set_of(p1_line_i);
  assign s2 = set_of(p2_line_i);
  assign s3 = set_of(p3_line_i);

  function automatic logic set_busy(logic [IdxW-1:0] s);
    return (p1_v_i && (s == s1)) || (p2_v_i && (s == s2)) || (p3_v_i && (s == s3)) ||
           (roww_v_i && (s == roww_set_i));
  endfunction

  function automatic logic credit_ok(logic [L2SrcW-1:0] src, logic [NC-1:0][1:0] cr);
    if (src == L2SrcCtl) return 1'b1;
    return cr[src[0]] != 2'd0;
  endfunction

  // Fill
  logic fill_ok;
  assign fill_ok = fill_valid_i && !init_busy_i && !set_busy(set_of(ent_i[fill_idx_i].addr[31:5]));

  // Entries
  logic [N-1:0] ent_req;
  logic [N-1:0] ent_gnt;
  always_comb begin
    for (int unsigned j = 0; j < N; j++) begin
      ent_req[j] = (((ent_i[j].st == TT_READY) && (ent_i[j].retry == '0) &&
                     credit_ok(ent_i[j].src, credit_q)) || (ent_i[j].st == TT_SDONE)) &&
          !set_busy(set_of(ent_i[j].addr[31:5]));
    end
  end

  ib_arb_rr #(
      .N(N)
  ) u_ent_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ent_req),
      .gnt_o    (ent_gnt),
      .advance_i(pick_o)
  );

  logic scrub_ok;
  logic tagrd_ok;
  assign scrub_ok = scrub_v_i && !set_busy(scrub_set_i);
  assign tagrd_ok = tagrd_valid_i && !init_busy_i && !set_busy(tagrd_set_i);

  // New requests: round-robin over the requesters, moving on every cycle with a request (a
  // request held back by a victim lock does not hold the others); allocation whenever an entry
  // is free.
  logic [NS-1:0] rq_gnt;
  logic [ N-1:0] free;
  logic          any_free;
  logic          p3_vict_hold;  // P3 may lock the requested line as its victim
  logic          rq_any;
  logic          rq_take;

  always_comb begin
    for (int unsigned j = 0; j < N; j++) free[j] = (ent_i[j].st == TT_FREE);
    any_free    = (free != '0);
    alloc_idx_o = '0;
    for (int j = N - 1; j >= 0; j--) begin
      if (free[j]) alloc_idx_o = L2TtabW'(j);
    end
  end

  ib_arb_rr #(
      .N(NS)
  ) u_rq_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rq_valid_i),
      .gnt_o    (rq_gnt),
      .advance_i(rq_any)
  );

  always_comb begin
    alloc_req_o = rq_i[0];
    for (int unsigned s = 0; s < NS; s++) begin
      if (rq_gnt[s]) alloc_req_o = rq_i[s];
    end
  end

  assign p3_vict_hold = p3_hold_v_i && (p3_hold_line_i == alloc_req_o.addr[31:5]);
  assign rq_any       = (rq_valid_i != '0);
  assign rq_take      = rq_any && !init_busy_i && any_free && !vict_lock_i && !p3_vict_hold;
  assign alloc_o      = rq_take;
  assign rq_ready_o   = rq_take ? rq_gnt : '0;

  // One pass per cycle, by priority.
  always_comb begin
    p0_v_o       = 1'b0;
    p0_kind_o    = PK_LOOKUP;
    p0_idx_o     = '0;
    p0_line_o    = '0;
    pick_o       = 1'b0;
    pick_idx_o   = '0;
    fill_ready_o = 1'b0;
    alloc_go_o   = 1'b0;
    for (int unsigned j = 0; j < N; j++) begin
      if (ent_gnt[j]) pick_idx_o = L2TtabW'(j);
    end
    if (fill_ok) begin
      p0_v_o       = 1'b1;
      p0_kind_o    = PK_FILL;
      p0_idx_o     = fill_idx_i;
      p0_line_o    = ent_i[fill_idx_i].addr[31:5];
      fill_ready_o = 1'b1;
    end else if (ent_req != '0) begin
      p0_v_o = 1'b1;
      p0_idx_o = pick_idx_o;
      pick_o = 1'b1;
      p0_kind_o = (ent_i[pick_idx_o].st == TT_SDONE) ? PK_SNPINST : PK_LOOKUP;
      p0_line_o = (ent_i[pick_idx_o].st == TT_SDONE) && ent_i[pick_idx_o].vict_valid ?
                  ent_i[pick_idx_o].vict_line : ent_i[pick_idx_o].addr[31:5];
    end else if (scrub_ok) begin
      p0_v_o    = 1'b1;
      p0_kind_o = PK_SCRUB;
      p0_line_o = {{TagW{1'b0}}, scrub_set_i, 1'(Bank)};
    end else if (tagrd_ok) begin
      p0_v_o    = 1'b1;
      p0_kind_o = PK_TAGRD;
      p0_line_o = {{TagW{1'b0}}, tagrd_set_i, 1'(Bank)};
    end else if (rq_take && !alloc_wait_i && credit_ok(
            alloc_req_o.src, credit_q
        ) && !set_busy(
            set_of(alloc_req_o.addr[31:5])
        )) begin
      p0_v_o     = 1'b1;
      p0_kind_o  = PK_LOOKUP;
      p0_idx_o   = alloc_idx_o;
      p0_line_o  = alloc_req_o.addr[31:5];
      alloc_go_o = 1'b1;
    end
    p0_set_o = set_of(p0_line_o);
  end

  assign tagrd_ready_o = tagrd_ok && !fill_ok && (ent_req == '0) && !scrub_ok;

  // Credits: taken by a core's lookup at P0, returned when it ends without a response (P3) or
  // when its response's last beat leaves.
  always_comb begin
    credit_take = '0;
    if (p0_v_o && (p0_kind_o == PK_LOOKUP)) begin
      if (alloc_go_o && (alloc_req_o.src != L2SrcCtl)) credit_take[alloc_req_o.src[0]] = 1'b1;
      if (pick_o && (ent_i[pick_idx_o].src != L2SrcCtl))
        credit_take[ent_i[pick_idx_o].src[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= {NC{2'd2}};
    end else begin
      for (int unsigned k = 0; k < NC; k++) begin
        credit_q[k] <= credit_q[k] - 2'(credit_take[k]) + 2'(credit_give_i[k]) + 2'(rq_free_i[k]);
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credit_q[0] <= 2'd2 && credit_q[1] <= 2'd2)
  else $error("ib_l2_arb: response credits out of range");
  a_credit_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (credit_take[0] -> credit_q[0] != 2'd0) &&
                   (credit_take[1] -> credit_q[1] != 2'd0))
  else $error("ib_l2_arb: response slot taken without credit");
  a_set_interlock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p0_v_o |-> !set_busy(p0_set_o))
  else $error("ib_l2_arb: pass of a set already in the pipeline");
  a_one_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fill_ready_o, pick_o, alloc_go_o}
  ))
  else $error("ib_l2_arb: two passes started in one cycle");
  a_bank_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rq_valid_i & rq_ready_o) != '0 |-> alloc_req_o.addr[L2OffW] == 1'(Bank))
  else $error("ib_l2_arb: request of the other bank");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_arb
