// ib_trace_in: input stage of the trace encoder.
// Function: registers the retirement port and the debug status, classifies each record, checks
//   the trace chains of the debug triggers (start, stop) on the retired records, applies the
//   enable, privilege and address-range filters, and turns each cycle into at most one entry of
//   the input FIFO: the close of the stream (filter gap, stop trigger, flush, disable, core
//   reset), a debug halt or resume, and the traced records. When the FIFO is full the entry is
//   dropped; the first cycle with room pushes an overflow entry instead of its own.
// Latency: a record is pushed one cycle after it appears on the retirement port; a halt one
//   cycle after that (so it follows the records of its cycle), a close after a slot-1 stop
//   trigger with the next cycle's entry.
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
  logic                 in_open_q;  // a traced record was pushed since the last close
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
  logic                 need;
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
  assign need        = close_now || traced[0] || traced[1] || halt_push || resume_push;

  always_comb begin
    logic o;
    o = in_open_q && !close_now && !halt_push;
    o = o || traced[0];
    if (close_mid) o = 1'b0;
    o         = o || traced[1];
    in_open_d = o;
  end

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
      end else if (need && !push_ready_i) begin
        in_open_q    <= 1'b0;
        pend_close_q <= 1'b0;
        ovf_q        <= 1'b1;
      end else begin
        in_open_q    <= in_open_d;
        pend_close_q <= traced[1] && stop[1];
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
      logic [31:0] seq;
      seq = ret_q[s].pc + ((ret_q[s].insn[1:0] == 2'b11) ? 32'd4 : 32'd2);
      push_data_o.rec[s].valid = !ovf_q && traced[s];
      push_data_o.rec[s].cls = (kind_q[s] == RET_INSN) ? ib_trace_classify(ret_q[s].insn) :
          TRC_TRAP;
      push_data_o.rec[s].taken = ret_q[s].next_pc != seq;
      push_data_o.rec[s].pc = ret_q[s].pc[31:1];
      push_data_o.rec[s].next_pc = ret_q[s].next_pc[31:1];
      push_data_o.rec[s].priv = ret_q[s].priv;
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
  a_push_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_o |-> push_ready_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {push_valid_o, ovf_q, in_open_q, started_q, kind_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_trace_in
