// ib_trace_in: input stage of the trace encoder.
// Function: registers the retirement port and the debug status, classifies each record, checks
//   the trace chains of the debug triggers (start, stop) on the retired records, applies the
//   enable, privilege and address-range filters, collects the branch bits of records that need
//   no packet into a map, and turns each cycle with a packet to write into one entry of the
//   input FIFO: the map so far, the close of the stream (filter gap, stop trigger, flush,
//   disable, core reset), a debug halt or resume, and the traced records up to the last one that
//   makes a packet; a map that fills is pushed alone. When the FIFO is full the entry is dropped;
//   the first cycle with room pushes an overflow entry instead of its own.
// Latency: a record is pushed one cycle after it appears on the retirement port; a halt one
//   cycle after that (so it follows the records of its cycle), a close after a slot-1 stop
//   trigger with the next cycle's entry; a branch bit waits in the map for the next entry.
// Handshakes: push_valid_o/push_ready_i (ready = FIFO not full; the stage never waits for it);
//   flush_i is a one-cycle pulse; trig_fire_o a registered one-cycle report.
module ib_trace_in
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_trace_pkg::*;
#(
    parameter ib_cfg_t Cfg     = IbCfgDefault,
    parameter type     entry_t = ib_trace_entry_t
) (
    input  logic                clk_i,         // free-running core clock
    input  logic                rst_ni,        // debug reset
    // Retirement port and core state
    input  ib_retire_t    [1:0] retire_i,
    input  logic                core_up_i,     // core domain out of reset
    input  ib_dbg_sts_t         dbg_sts_i,
    // Configuration and commands
    input  ib_trace_cfg_t       cfg_i,
    input  logic                flush_i,       // TRCTRL.FLUSH written
    input  logic                stopped_i,     // the buffer stopped (stop-when-full)
    // Debug triggers: configuration and the trace chains that fired (HIT)
    input  ib_trig_cfg_t        trig_cfg_i,
    output ib_trig_hit_t        trig_fire_o,
    // Input FIFO
    output logic                push_valid_o,
    output entry_t              push_data_o,
    input  logic                push_ready_i,
    // Status
    output logic                started_o,
    output logic                busy_o         // an event or overflow still to be pushed
);

  if (Cfg.TraceFifoEntries < 2) begin : g_chk_cfg
    $error("ib_trace_in: TraceFifoEntries must be at least 2");
  end

  // ---------------------------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------------------------
  ib_ret_kind_e [1:0] kind_q;
  ib_retire_t   [1:0] ret_q;  // datapath, meaningful when kind_q is not RET_NONE
  logic               halted_q;
  logic               halted_q2;
  logic               core_up_q;
  logic               core_up_q2;
  logic               en_q;

  for (genvar s = 0; s < 2; s++) begin : g_in
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kind_q[s] <= RET_NONE;
      end else begin
        kind_q[s] <= core_up_i ? retire_i[s].kind : RET_NONE;
      end
    end

    always_ff @(posedge clk_i) begin
      if (retire_i[s].kind != RET_NONE) begin
        ret_q[s] <= retire_i[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q   <= 1'b0;
      halted_q2  <= 1'b0;
      core_up_q  <= 1'b0;
      core_up_q2 <= 1'b0;
      en_q       <= 1'b0;
    end else begin
      halted_q   <= dbg_sts_i.halted;
      halted_q2  <= halted_q;
      core_up_q  <= core_up_i;
      core_up_q2 <= core_up_q;
      en_q       <= cfg_i.en;
    end
  end

  // Sequential successor of the registered record of slot s (its branch bit compares with it).
  function automatic logic [31:0] seq_pc(int unsigned s);
    return ret_q[s].pc + ((ret_q[s].insn[1:0] == 2'b11) ? 32'd4 : 32'd2);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Trace triggers on the registered records
  // ---------------------------------------------------------------------------------------------
  ib_trig_trace_e [TrigN-1:0]            grp_trace;
  logic           [      1:0]            start;  // a start chain fired on slot s
  logic           [      1:0]            stop;
  logic           [      1:0][TrigN-1:0] fire;

  assign grp_trace = ib_trig_group_trace(trig_cfg_i);

  for (genvar s = 0; s < 2; s++) begin : g_trig
    logic [TrigN-1:0] m_exec;
    logic [TrigN-1:0] m_data;
    logic [TrigN-1:0] f_exec;
    logic [TrigN-1:0] f_data;
    logic             insn;

    assign insn = (kind_q[s] == RET_INSN) && cfg_i.en;

    for (genvar t = 0; t < TrigN; t++) begin : g_cmp
      logic pc_hit;
      logic addr_hit;
      logic priv_ok;

      ib_dbg_trig_cmp u_cmp_pc (
          .base_i  (ret_q[s].pc),
          .offset_i('0),
          .sum_i   ({1'b0, ret_q[s].pc}),
          .taddr_i (trig_cfg_i[t].addr),
          .match_i (trig_cfg_i[t].match),
          .match_o (pc_hit)
      );

      ib_dbg_trig_cmp u_cmp_addr (
          .base_i  (ret_q[s].mem_addr),
          .offset_i('0),
          .sum_i   ({1'b0, ret_q[s].mem_addr}),
          .taddr_i (trig_cfg_i[t].addr),
          .match_i (trig_cfg_i[t].match),
          .match_o (addr_hit)
      );

      assign priv_ok = (ret_q[s].priv == PRIV_M) ? trig_cfg_i[t].m : trig_cfg_i[t].u;
      assign m_exec[t] = insn && priv_ok && trig_cfg_i[t].exec && pc_hit
                      && (grp_trace[t] != TRIG_TRACE_NONE);
      assign m_data[t] = insn && priv_ok && ret_q[s].mem_valid && addr_hit
                      && (grp_trace[t] != TRIG_TRACE_NONE)
                      && ((trig_cfg_i[t].load && !ret_q[s].mem_we)
                       || (trig_cfg_i[t].store && ret_q[s].mem_we));
    end

    assign f_exec  = ib_trig_fire(m_exec, trig_cfg_i);
    assign f_data  = ib_trig_fire(m_data, trig_cfg_i);
    assign fire[s] = f_exec | f_data;

    always_comb begin
      start[s] = 1'b0;
      stop[s]  = 1'b0;
      for (int unsigned t = 0; t < TrigN; t++) begin
        if (fire[s][t] && (grp_trace[t] == TRIG_TRACE_START)) start[s] = 1'b1;
        if (fire[s][t] && (grp_trace[t] == TRIG_TRACE_STOP)) stop[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_fire_o <= '0;
    end else begin
      trig_fire_o.valid <= |(fire[0] | fire[1]);
      trig_fire_o.hit   <= fire[0] | fire[1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Filters and the started state, slot 0 then slot 1
  // ---------------------------------------------------------------------------------------------
  logic [1:0] present;
  logic [1:0] pass;  // privilege and address filters
  logic [1:0] traced;
  logic [1:0] st_pre;  // STARTED seen by slot s (after its start trigger)
  logic       started_q;
  logic       started_base;
  logic       started_d;
  logic       active;

  assign active       = cfg_i.en && !stopped_i;
  assign started_base = (cfg_i.en && !en_q) ? !cfg_i.trig_start : started_q;

  for (genvar s = 0; s < 2; s++) begin : g_filt
    logic [1:0] in_range;
    logic       priv_ok;
    logic       incl_any;
    logic       incl_hit;
    logic       excl_hit;

    for (genvar r = 0; r < 2; r++) begin : g_rng
      assign in_range[r] = ({ret_q[s].pc[31:1], 1'b0} >= cfg_i.range_lo[r])
                        && ({ret_q[s].pc[31:1], 1'b0} < cfg_i.range_hi[r]);
    end

    assign priv_ok = (ret_q[s].priv == PRIV_M) ? cfg_i.priv_m : cfg_i.priv_u;
    assign incl_any = (cfg_i.range_mode[0] == TRR_INCLUDE) || (cfg_i.range_mode[1] == TRR_INCLUDE);
    assign incl_hit = ((cfg_i.range_mode[0] == TRR_INCLUDE) && in_range[0])
                   || ((cfg_i.range_mode[1] == TRR_INCLUDE) && in_range[1]);
    assign excl_hit = ((cfg_i.range_mode[0] == TRR_EXCLUDE) && in_range[0])
                   || ((cfg_i.range_mode[1] == TRR_EXCLUDE) && in_range[1]);
    assign present[s] = kind_q[s] != RET_NONE;
    assign pass[s] = priv_ok && (!incl_any || incl_hit) && !excl_hit;
  end

  assign st_pre[0] = started_base || start[0];
  assign st_pre[1] = (st_pre[0] && !stop[0]) || start[1];
  assign traced[0] = present[0] && active && st_pre[0] && pass[0];
  assign traced[1] = present[1] && active && st_pre[1] && pass[1];

  always_comb begin
    started_d = started_q;
    if (cfg_i.en) begin
      started_d = (st_pre[1] && !stop[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= started_d;
    end
  end

  assign started_o = started_q;

  // ---------------------------------------------------------------------------------------------
  // Events: close of the stream, halt and resume
  // ---------------------------------------------------------------------------------------------
  logic                 in_open_q;  // a traced record was accepted since the last close
  logic                 pend_close_q;  // close after a slot-1 stop trigger, with the next entry
  logic                 halt_pend_q;
  logic                 resume_pend_q;
  logic          [ 2:0] halt_cause_q;
  logic          [31:1] dpc_q;
  logic                 ovf_q;
  logic                 close_now;
  ib_trace_gap_e        close_reason;
  logic                 close_mid;  // between slot 0 and slot 1
  ib_trace_gap_e        mid_reason;
  logic                 halt_push;
  logic                 resume_push;
  logic                 in_open_d;

  assign close_now = in_open_q
                  && (pend_close_q || (en_q && !cfg_i.en) || (flush_i && cfg_i.en)
                   || (core_up_q2 && !core_up_q) || (present[0] && !traced[0]));

  always_comb begin
    if (pend_close_q) close_reason = TRGAP_TRIGGER;
    else if (en_q && !cfg_i.en) close_reason = TRGAP_DISABLE;
    else if (flush_i && cfg_i.en) close_reason = TRGAP_FLUSH;
    else if (core_up_q2 && !core_up_q) close_reason = TRGAP_RESET;
    else close_reason = TRGAP_FILTER;
  end

  assign close_mid   = traced[0] && (stop[0] || (present[1] && !traced[1]));
  assign mid_reason  = stop[0] ? TRGAP_TRIGGER : TRGAP_FILTER;
  assign halt_push   = halt_pend_q && active;
  assign resume_push = resume_pend_q && active;

  always_comb begin
    logic o;
    o = in_open_q && !close_now && !halt_push;
    o = o || traced[0];
    if (close_mid) o = 1'b0;
    o         = o || traced[1];
    in_open_d = o;
  end

  // ---------------------------------------------------------------------------------------------
  // Packet items of the cycle and the branch map. The stage mirrors the packetizer's view of the
  // stream (open, privilege of the last traced record) and finds the items that make a packet:
  // the events, and each traced record that needs a SYNC or PRIV before it or a packet of its
  // own (JUMP, RET, TRAP). A cycle with such an item pushes an entry; its records up to the last
  // item go in it, and the branch bits of the records after that item join the stage's map. A
  // cycle without one pushes nothing: its branch bits join the map, and a map of TrMapBits or
  // more bits is pushed alone. Each entry carries the map of the records before it (written
  // first) and LASTNEXT, so every entry makes at least one packet and the FIFO is filled only
  // by cycles that write packets.
  // ---------------------------------------------------------------------------------------------
  ib_trace_class_e [          1:0] cls;
  logic            [          1:0] open_pre;  // the stream is open before record s
  ib_priv_e        [          1:0] priv_pre;  // privilege of the traced record before record s
  logic            [          1:0] rec_pkt;  // record s makes a packet
  logic            [          1:0] later;  // a packet item follows record s in the cycle
  logic            [          1:0] bit_in;  // record s's branch bit joins the stage's map
  logic            [          1:0] taken;  // record s does not continue at its sequential pc
  logic                            items;  // the cycle has a packet item
  logic                            map_full;  // no item, and the map reaches TrMapBits bits
  logic                            carry;  // ... with one bit more (slot 1's): it stays
  logic                            need;  // an entry is due
  logic                            accept;  // the cycle's records and events are taken
  logic            [TrMapBits-1:0] map_q;  // branch bits of records not yet in an entry
  logic            [TrMapCntW-1:0] cnt_q;
  logic            [  TrMapBits:0] map_app;  // map_q with this cycle's bits appended
  logic            [TrMapCntW-1:0] cnt_app;
  logic            [TrMapBits-1:0] map_tail;  // this cycle's bits alone
  logic            [TrMapCntW-1:0] cnt_tail;
  logic            [         31:1] lastnext_q;  // next_pc of the last traced record accepted
  ib_priv_e                        priv_q;  // privilege of that record
  logic            [         31:1] last_next;  // ... including this cycle's records
  ib_priv_e                        last_priv;
  logic            [         31:1] full_next;  // next_pc of the record of a full map's last bit
  ib_priv_e                        full_priv;

  for (genvar s = 0; s < 2; s++) begin : g_cls
    assign cls[s] = (kind_q[s] == RET_INSN) ? ib_trace_classify(ret_q[s].insn) : TRC_TRAP;
  end

  assign open_pre[0] = in_open_q && !close_now && !halt_push;
  assign open_pre[1] = (open_pre[0] || traced[0]) && !close_mid;
  assign priv_pre[0] = priv_q;
  assign priv_pre[1] = traced[0] ? ret_q[0].priv : priv_q;

  for (genvar s = 0; s < 2; s++) begin : g_item
    assign rec_pkt[s] = traced[s] && (!open_pre[s] || (ret_q[s].priv != priv_pre[s])
                                   || (cls[s] == TRC_IJUMP) || (cls[s] == TRC_RET)
                                   || (cls[s] == TRC_TRAP));
  end

  assign later[0]  = close_mid || rec_pkt[1];
  assign later[1]  = 1'b0;
  assign bit_in[0] = traced[0] && (cls[0] == TRC_BRANCH) && !later[0];
  assign bit_in[1] = traced[1] && (cls[1] == TRC_BRANCH);
  assign items     = close_now || halt_push || resume_push || rec_pkt[0] || close_mid || rec_pkt[1];

  for (genvar s = 0; s < 2; s++) begin : g_taken
    assign taken[s] = ret_q[s].next_pc != seq_pc(s);
  end

  // The bits of this cycle (bit_in, slot 0 first), after the map or alone.
  always_comb begin
    logic [TrMapCntW-1:0] pos;
    pos      = cnt_q + TrMapCntW'(bit_in[0]);
    map_app  = {1'b0, map_q};
    map_tail = '0;
    if (bit_in[0]) begin
      map_app[cnt_q] = taken[0];
      map_tail[0]    = taken[0];
    end
    if (bit_in[1]) begin
      map_app[pos]                    = taken[1];
      map_tail[TrMapCntW'(bit_in[0])] = taken[1];
    end
    cnt_tail = TrMapCntW'(bit_in[0]) + TrMapCntW'(bit_in[1]);
    cnt_app  = cnt_q + cnt_tail;
  end

  assign map_full = !items && (cnt_app >= TrMapCntW'(TrMapBits));
  assign carry = cnt_app > TrMapCntW'(TrMapBits);
  assign need = items || map_full;
  assign accept = !ovf_q && (!need || push_ready_i);

  assign last_next = traced[1] ? ret_q[1].next_pc[31:1] :
                     (traced[0] ? ret_q[0].next_pc[31:1] : lastnext_q);
  assign last_priv = traced[1] ? ret_q[1].priv : (traced[0] ? ret_q[0].priv : priv_q);
  // A full map of 22 bits and a 23rd (both slots' bits after 21) ends at slot 0's record.
  assign full_next = carry ? ret_q[0].next_pc[31:1] : last_next;
  assign full_priv = carry ? ret_q[0].priv : last_priv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q     <= 1'b0;
      pend_close_q  <= 1'b0;
      halt_pend_q   <= 1'b0;
      resume_pend_q <= 1'b0;
      ovf_q         <= 1'b0;
    end else begin
      halt_pend_q   <= halted_q && !halted_q2;
      resume_pend_q <= !halted_q && halted_q2;
      if (ovf_q) begin
        // Everything of this cycle is dropped; the overflow entry closes the stream.
        in_open_q    <= 1'b0;
        pend_close_q <= 1'b0;
        ovf_q        <= !push_ready_i;
      end else if (!accept) begin
        in_open_q    <= 1'b0;
        pend_close_q <= 1'b0;
        ovf_q        <= 1'b1;
      end else begin
        in_open_q    <= in_open_d;
        pend_close_q <= traced[1] && stop[1];
      end
    end
  end

  // The map, LASTNEXT and the privilege stay as they were before a dropped cycle until the
  // overflow entry takes them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q      <= '0;
      cnt_q      <= '0;
      lastnext_q <= '0;
      priv_q     <= PRIV_M;
    end else if (ovf_q) begin
      if (push_ready_i) begin
        map_q <= '0;
        cnt_q <= '0;
      end
    end else if (accept) begin
      lastnext_q <= last_next;
      priv_q     <= last_priv;
      if (items) begin
        map_q <= map_tail;
        cnt_q <= cnt_tail;
      end else if (map_full) begin
        map_q <= TrMapBits'(map_app[TrMapBits]);
        cnt_q <= TrMapCntW'(carry);
      end else begin
        map_q <= map_app[TrMapBits-1:0];
        cnt_q <= cnt_app;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (halted_q && !halted_q2) begin
      halt_cause_q <= dbg_sts_i.cause;
      dpc_q        <= dbg_sts_i.dpc[31:1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    logic ts;  // slot of the trap record
    push_data_o              = '0;
    push_data_o.map          = (ovf_q || items) ? map_q : map_app[TrMapBits-1:0];
    push_data_o.map_cnt      = (ovf_q || items) ? cnt_q : TrMapCntW'(TrMapBits);
    push_data_o.lastnext     = (ovf_q || items) ? lastnext_q : full_next;
    push_data_o.ovf          = ovf_q;
    push_data_o.close        = !ovf_q && close_now;
    push_data_o.close_reason = close_reason;
    push_data_o.close_mid    = !ovf_q && close_mid;
    push_data_o.mid_reason   = mid_reason;
    push_data_o.halt         = !ovf_q && halt_push;
    push_data_o.halt_cause   = halt_cause_q;
    push_data_o.dpc          = dpc_q;
    push_data_o.resume       = !ovf_q && resume_push;
    for (int unsigned s = 0; s < 2; s++) begin
      // A record whose bit joined the map is passed (for its SYNC or PRIV) as one with no bit.
      push_data_o.rec[s].valid   = !ovf_q && traced[s] && (rec_pkt[s] || later[s]);
      push_data_o.rec[s].cls     = bit_in[s] ? TRC_OTHER : cls[s];
      push_data_o.rec[s].taken   = taken[s];
      push_data_o.rec[s].pc      = ret_q[s].pc[31:1];
      push_data_o.rec[s].next_pc = ret_q[s].next_pc[31:1];
      push_data_o.rec[s].priv    = ret_q[s].priv;
    end
    // A map pushed alone carries the point after the record of its last bit, where a periodic
    // SYNC may stand (the packetizer writes it there when one is due).
    if (!ovf_q && !items) begin
      push_data_o.rec[0].valid   = 1'b1;
      push_data_o.rec[0].cls     = TRC_OTHER;
      push_data_o.rec[0].pc      = full_next;
      push_data_o.rec[0].next_pc = full_next;
      push_data_o.rec[0].priv    = full_priv;
      push_data_o.rec[1].valid   = 1'b0;
    end
    ts                = (kind_q[1] == RET_EXC);
    push_data_o.nmi   = ret_q[ts].nmi;
    push_data_o.intr  = ret_q[ts].cause[31];
    push_data_o.cause = ret_q[ts].cause[TrCauseW-1:0];
    push_data_o.tval  = ret_q[ts].tval;
  end

  assign push_valid_o = (ovf_q || need) && push_ready_i;

  // The buffer mode and the sync period are for the packetizer and the buffer; the debug
  // status's resume pulse and privilege are not needed (the halted level is).
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.stop_when_full, cfg_i.sync_period, dbg_sts_i.resumed,
                           dbg_sts_i.prv, dbg_sts_i.dpc[0]};
  assign busy_o = ovf_q || pend_close_q || halt_pend_q || resume_pend_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Slot 1 holds a record only behind a retired slot-0 instruction.
  a_slot1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (kind_q[1] != RET_NONE) |-> (kind_q[0] == RET_INSN));
  // At most one trap record per cycle.
  a_one_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !((kind_q[0] != RET_INSN) && (kind_q[0] != RET_NONE) && (kind_q[1] != RET_NONE)));
  // The stage's map never holds a full BMAP between cycles.
  a_map_cnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q < TrMapCntW'(TrMapBits));
  // Bits wait only in an open stream (or for the overflow entry that writes them).
  a_map_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cnt_q != '0) |-> in_open_q || ovf_q);
  a_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_o |-> push_ready_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {push_valid_o, ovf_q, in_open_q, started_q, kind_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_trace_in
