// ib_ex_stage: EX stage of both slots.
// Function: EX register (two ib_issue_t slots), forwarding multiplexers with operand capture
//   while EX holds, operand selection, two ALUs, branch resolution in both slots, multiplier
//   stage 1 (ib_mul), divider (ib_div) control, the LSU's EX inputs, the registered EX
//   redirect and branch-predictor update, and the ME register (the slots that left EX, with
//   the load/store trigger marks) and the multiplier's registered result for WB.
// Latency: one cycle per pair; EX holds while ME stalls or a divide has no result. The redirect
//   and the bp update are registered: asserted in the cycle after the branch leaves EX.
// Combinational from inputs: ex_adv_o, ex_ready_o (from me_stall_i), the LSU's EX operands
//   (forwarding from me_fwd_i, wb_fwd_i). me_valid_o and mul_result_o are registers, me_o is
//   the ME register with the registered load/store trigger mark applied to its memory slot.
// Handshakes: IS -> EX takes a pair when is_valid_i and ex_ready_o (= ex_adv_o). The pair in EX
//   is dropped in a flush cycle and in the cycle of its own stage's EX redirect; slot 1 behind a
//   mispredicting slot 0 is not passed to ME.
module ib_ex_stage
  import ib_pkg::*;
  import ib_core_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fetch_pkg::RdExN;
  import ib_fetch_pkg::ib_rdst_ex_t;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Issue (IS -> EX)
    input  logic          [ 1:0]       is_valid_i,
    input  ib_issue_t     [ 1:0]       is_i,
    output logic                       ex_ready_o,
    // Commit redirect asserted: drop the pair
    input  logic                       flush_i,
    // Forwarding sources: result of ME slot 0/1, register-file write value of WB slot 0/1
    input  logic          [ 1:0][31:0] me_fwd_i,
    input  logic          [ 1:0][31:0] wb_fwd_i,
    // ME stage
    input  logic                       me_stall_i,
    output logic                       ex_adv_o,
    // Load/store trigger of the memory uop in EX (marks it as it enters ME)
    input  ib_trig_vec_t               trig_fire_i,
    input  logic                       trig_halt_i,
    input  logic          [31:0]       trig_addr_i,
    // ME register: the slots that left EX (valid bits cleared by a flush, not masked by it)
    output logic          [ 1:0]       me_valid_o,
    output ib_pipe_t      [ 1:0]       me_o,
    // Destinations for the scoreboard
    output ib_dst_t       [ 1:0]       ex_dst_o,
    // LSU EX inputs (memory uop of the slot with FU_LSU)
    output logic                       lsu_valid_o,
    output ib_uop_t                    lsu_uop_o,
    output logic          [31:0]       lsu_rs1_o,
    output logic          [31:0]       lsu_rs2_o,
    // Multiplier result of the ME slot with FU_MUL, registered for WB (loaded as ME advances)
    output logic          [31:0]       mul_result_o,
    // Registered EX redirect and branch-predictor update
    output logic                       ex_redirect_valid_o,
    output ib_redirect_t               ex_redirect_o,
    // Copies of the registered redirect valid, one per destination (ib_fetch_pkg::Rdst*), not
    // masked by flush_i: the destinations give the commit redirect priority themselves
    output ib_rdst_ex_t                ex_redirect_dst_o,
    output logic                       bp_update_valid_o,
    output ib_bp_update_t              bp_update_o,
    // Performance events
    output logic                       perf_div_busy_o,
    output logic                       perf_mispredict_o,    // registered, with the redirect
    // FP-unit request of the slot with FU_FPU (at most one per pair): valid when EX advances
    // (the request is taken exactly when the uop leaves EX); EX holds while the unit refuses
    output logic                       fpu_req_o,
    output ib_uop_t                    fpu_uop_o,
    output logic          [31:0]       fpu_rs1_o,            // forwarded integer rs1
    input  logic                       fpu_ready_i
);

  typedef enum logic [1:0] {
    DIV_IDLE = 2'd0,  // no divide started for the pair in EX
    DIV_RUN  = 2'd1,  // the divider iterates
    DIV_DONE = 2'd2   // result_o holds the result, EX waits for ME
  } div_state_e;

  // ---------------------------------------------------------------------------------------------
  // EX register and kills
  // ---------------------------------------------------------------------------------------------
  localparam logic [FwdSrcs-1:0] FwdRf = 5'b00001;

  logic          [1:0]              ex_valid_q;
  ib_issue_t     [1:0]              ex_q;  // the selects of ex_q are not used: see rs1/rs2_sel_q
  logic          [1:0][FwdSrcs-1:0] rs1_sel_q;  // one-hot forwarding selects
  logic          [1:0][FwdSrcs-1:0] rs2_sel_q;
  logic                             ex_redir_q;
  logic                             mispredict_q;  // the redirect is a real misprediction
  ib_redirect_t                     ex_redir_pc_q;
  logic                             upd_valid_q;
  ib_bp_update_t                    upd_q;
  div_state_e                       div_state_q;
  div_state_e                       div_state_d;

  logic                             ex_kill;
  logic          [1:0]              ex_v;
  logic                             ex_adv;

  // The pair in EX is younger than a redirect asserted now (it entered at the end of the
  // redirecting cycle): drop it. Both causes are registered.
  assign ex_kill = flush_i || ex_redir_q;
  assign ex_v    = ex_valid_q & {2{!ex_kill}};

  // ---------------------------------------------------------------------------------------------
  // Forwarding and operand selection
  // ---------------------------------------------------------------------------------------------
  logic [1:0][31:0] rs1;
  logic [1:0][31:0] rs2;
  logic [1:0][31:0] opa;
  logic [1:0][31:0] opb;
  logic [1:0][31:0] alu_res;
  logic [1:0]       bru_taken;
  logic [1:0][31:0] bru_target;
  logic [1:0][31:0] bru_seq;
  logic [1:0][31:0] bru_next;
  logic [1:0]       bru_mispredict;
  logic [1:0]       is_ct;
  logic [1:0]       cand;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    ib_fwd_mux u_fwd_rs1 (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .sel_oh_i (rs1_sel_q[s]),
        .rf_i     (ex_q[s].rs1_val),
        .me0_i    (me_fwd_i[0]),
        .me1_i    (me_fwd_i[1]),
        .wb0_i    (wb_fwd_i[0]),
        .wb1_i    (wb_fwd_i[1]),
        .operand_o(rs1[s])
    );

    ib_fwd_mux u_fwd_rs2 (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .sel_oh_i (rs2_sel_q[s]),
        .rf_i     (ex_q[s].rs2_val),
        .me0_i    (me_fwd_i[0]),
        .me1_i    (me_fwd_i[1]),
        .wb0_i    (wb_fwd_i[0]),
        .wb1_i    (wb_fwd_i[1]),
        .operand_o(rs2[s])
    );

    always_comb begin
      unique case (ex_q[s].uop.opa_sel)
        OPA_PC:   opa[s] = ex_q[s].uop.pc;
        OPA_ZERO: opa[s] = '0;
        default:  opa[s] = rs1[s];
      endcase
      opb[s] = (ex_q[s].uop.opb_sel == OPB_IMM) ? ex_q[s].uop.imm : rs2[s];
    end

    ib_alu u_alu (
        .op_i    (ex_q[s].uop.alu_op),
        .a_i     (opa[s]),
        .b_i     (opb[s]),
        .result_o(alu_res[s])
    );

    assign is_ct[s] = ex_q[s].uop.fu == FU_BR;
    // Slot that resolves control flow: a control transfer, or predicted taken (BTB alias).
    assign cand[s]  = is_ct[s] || ex_q[s].uop.bp.pred_taken;

    ib_branch_unit u_bru (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .is_ct_i      (is_ct[s]),
        .br_op_i      (ex_q[s].uop.br_op),
        .pc_i         (ex_q[s].uop.pc),
        .is_rvc_i     (ex_q[s].uop.is_rvc),
        .imm_i        (ex_q[s].uop.imm),
        .pred_taken_i (ex_q[s].uop.bp.pred_taken),
        .pred_target_i(ex_q[s].uop.bp.pred_target),
        .rs1_i        (rs1[s]),
        .rs2_i        (rs2[s]),
        .taken_o      (bru_taken[s]),
        .target_o     (bru_target[s]),
        .seq_pc_o     (bru_seq[s]),
        .next_pc_o    (bru_next[s]),
        .mispredict_o (bru_mispredict[s])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Multiplier and divider (at most one multiply or divide per pair)
  // ---------------------------------------------------------------------------------------------
  logic        mul_slot;
  logic        div_slot;
  logic        lsu_slot;
  logic        mul_v;
  logic        div_v;
  logic        div_start;
  logic        div_kill;
  logic        div_busy;
  logic        div_done;
  logic [31:0] div_result;
  logic        div_wait;
  logic [31:0] mul_me_result;  // stage-2 result (combinational in ME)

  assign mul_slot  = ex_q[0].uop.fu != FU_MUL;
  assign div_slot  = ex_q[0].uop.fu != FU_DIV;
  assign lsu_slot  = ex_q[0].uop.fu != FU_LSU;
  assign mul_v     = ex_v[mul_slot] && (ex_q[mul_slot].uop.fu == FU_MUL);
  assign div_v     = ex_v[div_slot] && (ex_q[div_slot].uop.fu == FU_DIV);

  // Start in the first EX cycle of a divide; drop a started one when its pair is dropped.
  assign div_start = div_v && (div_state_q == DIV_IDLE);
  assign div_kill  = ex_kill && (div_state_q != DIV_IDLE);
  assign div_wait  = div_v && !(div_done || (div_state_q == DIV_DONE));

  ib_mul #(
      .Cfg(Cfg)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ex_valid_i (mul_v),
      .ex_op_i    (ex_q[mul_slot].uop.md_op),
      .ex_a_i     (rs1[mul_slot]),
      .ex_b_i     (rs2[mul_slot]),
      .ex_adv_i   (ex_adv),
      .me_result_o(mul_me_result)
  );

  ib_div #(
      .Cfg(Cfg)
  ) u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (div_start),
      .op_i    (ex_q[div_slot].uop.md_op),
      .a_i     (rs1[div_slot]),
      .b_i     (rs2[div_slot]),
      .kill_i  (div_kill),
      .busy_o  (div_busy),
      .done_o  (div_done),
      .result_o(div_result)
  );

  // Divider state: a finished divide waits in DIV_DONE while ME stalls; a kill drops it.
  always_comb begin
    div_state_d = div_state_q;
    unique case (div_state_q)
      DIV_IDLE: if (div_start) div_state_d = DIV_RUN;
      DIV_RUN:  if (div_done) div_state_d = ex_adv ? DIV_IDLE : DIV_DONE;
      DIV_DONE: if (ex_adv) div_state_d = DIV_IDLE;
      default:  div_state_d = DIV_IDLE;
    endcase
    if (div_kill) begin
      div_state_d = DIV_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_state_q <= DIV_IDLE;
    end else begin
      div_state_q <= div_state_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Advance, results into ME
  // ---------------------------------------------------------------------------------------------
  logic                 dbl;
  logic                 mis;
  logic                 rsel;
  logic                 res_valid;
  logic                 kill_young;
  logic     [1:0][31:0] result;
  ib_pipe_t [1:0]       me_d;  // the slots as they leave EX
  logic     [1:0]       me_valid_d;

  // The FP unit's refusal is combinational from the uop's operation and the unit's registered
  // state (ib_fpu: req_ready_o); without HasFpu no uop has FU_FPU.
  logic                 fpu_slot;
  logic                 fpu_v;
  assign fpu_slot   = ex_q[0].uop.fu != FU_FPU;
  assign fpu_v      = ex_v[fpu_slot] && (ex_q[fpu_slot].uop.fu == FU_FPU);
  assign fpu_req_o  = fpu_v && !me_stall_i && !div_wait;
  assign fpu_uop_o  = ex_q[fpu_slot].uop;
  assign fpu_rs1_o  = rs1[fpu_slot];

  assign ex_adv     = !me_stall_i && !div_wait && !(fpu_v && !fpu_ready_i);
  assign ex_adv_o   = ex_adv;
  assign ex_ready_o = ex_adv;

  // Resolving slot: slot 0 when it is a candidate, else slot 1 (registered terms only). Two
  // candidates in a pair (a control transfer and a BTB alias beside it, or two aliases) are
  // resolved by slot 0 with a redirect to slot 0's next pc in any case: slot 1 is dropped and
  // refetched, and then resolves as slot 0 of a later pair.
  assign rsel       = !(ex_v[0] && cand[0]);
  assign dbl        = ex_v[0] && ex_v[1] && cand[0] && cand[1];
  assign res_valid  = ex_v[rsel] && cand[rsel] && ex_adv;
  assign mis        = bru_mispredict[rsel] || dbl;
  // Slot 1 behind a mispredicting (or double-candidate) slot 0 is on the wrong path.
  assign kill_young = ex_v[0] && cand[0] && (bru_mispredict[0] || dbl);

  for (genvar s = 0; s < 2; s++) begin : g_result
    always_comb begin
      unique case (ex_q[s].uop.fu)
        FU_BR:   result[s] = bru_seq[s];
        FU_DIV:  result[s] = div_result;
        FU_CSR:  result[s] = ex_q[s].uop.csr_imm ? ex_q[s].uop.imm : rs1[s];
        default: result[s] = alu_res[s];
      endcase
    end

    assign me_d[s].uop = ex_q[s].uop;
    assign me_d[s].result = result[s];
    assign me_d[s].next_pc = bru_next[s];

    assign ex_dst_o[s].valid = ex_v[s] && ex_q[s].uop.rd_en;
    assign ex_dst_o[s].rd = ex_q[s].uop.rd;
    assign ex_dst_o[s].late  = (ex_q[s].uop.fu == FU_LSU) || (ex_q[s].uop.fu == FU_MUL)
                            || (ex_q[s].uop.fu == FU_CSR) || (ex_q[s].uop.fu == FU_FPU);
  end

  assign me_valid_d[0]   = ex_v[0] && ex_adv;
  assign me_valid_d[1]   = ex_v[1] && ex_adv && !kill_young;

  // LSU: ex_valid_i does not include kill_young (it would put the branch compare in front of
  // the TCM request); the LSU drops the uop in ME through me_valid_i.
  assign lsu_valid_o     = ex_v[lsu_slot] && (ex_q[lsu_slot].uop.fu == FU_LSU);
  assign lsu_uop_o       = ex_q[lsu_slot].uop;
  assign lsu_rs1_o       = rs1[lsu_slot];
  assign lsu_rs2_o       = rs2[lsu_slot];

  assign perf_div_busy_o = div_wait;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q <= '0;
    end else if (ex_kill) begin
      ex_valid_q <= '0;
    end else if (ex_adv) begin
      ex_valid_q <= is_valid_i;
    end
  end

  // Payload: loaded from IS on advance; while EX holds, the forwarded operands are captured
  // and used from then on (a producer may leave ME or WB while EX waits).
  logic [1:0]              ex_load;
  logic [1:0][FwdSrcs-1:0] rs1_sel_d;
  logic [1:0][FwdSrcs-1:0] rs2_sel_d;

  for (genvar s = 0; s < 2; s++) begin : g_ex_reg
    assign ex_load[s] = ex_adv && is_valid_i[s] && !ex_kill;

    always_ff @(posedge clk_i) begin
      if (ex_load[s]) begin
        ex_q[s] <= is_i[s];
      end else if (!ex_adv) begin
        ex_q[s].rs1_val <= rs1[s];
        ex_q[s].rs2_val <= rs2[s];
      end
    end

    // Selects: the one-hot form of IS's choice on load, the captured value (FWD_RF) while EX
    // holds. Reset, so that they are one-hot in every cycle (also for an empty slot).
    always_comb begin
      rs1_sel_d[s] = rs1_sel_q[s];
      rs2_sel_d[s] = rs2_sel_q[s];
      if (ex_load[s]) begin
        rs1_sel_d[s] = ib_fwd_onehot(is_i[s].rs1_fwd);
        rs2_sel_d[s] = ib_fwd_onehot(is_i[s].rs2_fwd);
      end else if (!ex_adv) begin
        rs1_sel_d[s] = FwdRf;
        rs2_sel_d[s] = FwdRf;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rs1_sel_q[s] <= FwdRf;
        rs2_sel_q[s] <= FwdRf;
      end else begin
        rs1_sel_q[s] <= rs1_sel_d[s];
        rs2_sel_q[s] <= rs2_sel_d[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_redir_q   <= 1'b0;
      mispredict_q <= 1'b0;
      upd_valid_q  <= 1'b0;
    end else begin
      ex_redir_q   <= res_valid && mis;
      mispredict_q <= res_valid && bru_mispredict[rsel];
      upd_valid_q  <= res_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid) begin
      ex_redir_pc_q.pc <= bru_next[rsel];
      upd_q.pc         <= ex_q[rsel].uop.pc;
      upd_q.is_rvc     <= ex_q[rsel].uop.is_rvc;
      upd_q.cf_type    <= is_ct[rsel] ? ex_q[rsel].uop.cf_type : CF_BRANCH;
      upd_q.taken      <= bru_taken[rsel];
      upd_q.target     <= bru_target[rsel];
      upd_q.mispredict <= mis;
      upd_q.bp         <= ex_q[rsel].uop.bp;
    end
  end

  // One copy of the redirect flop per destination: each drives one unit only. The keep
  // attribute stops synthesis from merging the copies back into one flop.
  logic [RdExN-1:0] redir_dst_q;

  for (genvar d = 0; d < RdExN; d++) begin : g_redir_dst
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        redir_dst_q[d] <= 1'b0;
      end else begin
        redir_dst_q[d] <= res_valid && mis;
      end
    end
  end

  assign ex_redirect_dst_o = redir_dst_q;

  // ---------------------------------------------------------------------------------------------
  // ME register and the multiplier's WB register (the EX side of the EX to ME boundary)
  // ---------------------------------------------------------------------------------------------
  // ME holds while me_stall_i; a flush clears the valid bits at the end of its cycle. The
  // payload is enabled by ex_adv alone: the same-cycle kill of slot 1 behind a mispredicting
  // slot 0 (a late branch compare) only reaches the valid bit. A load/store trigger marks the
  // memory uop as it enters ME: its result (late in the cycle, behind the forwarded base
  // register and the trigger compare) is registered as it comes, beside the ME register, and
  // the mark is applied to the memory slot at the register's output (me_o).
  logic         [ 1:0] me_valid_q;
  ib_pipe_t     [ 1:0] me_q;
  ib_pipe_t     [ 1:0] me_marked;
  ib_trig_vec_t        me_trig_fire_q;
  logic                me_trig_halt_q;
  logic         [31:0] me_trig_addr_q;
  logic                me_lslot;
  logic                me_adv;
  logic                me_mul;
  logic         [31:0] wb_mul_q;

  assign me_adv   = !me_stall_i;
  assign me_lslot = me_q[0].uop.fu != FU_LSU;

  always_comb begin
    me_marked = me_q;
    me_marked[me_lslot].uop =
        ib_trig_mark(me_q[me_lslot].uop, me_trig_fire_q, me_trig_halt_q, me_trig_addr_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_valid_q <= '0;
    end else if (flush_i) begin
      me_valid_q <= '0;
    end else if (me_adv) begin
      me_valid_q <= me_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_adv) begin
      me_q           <= me_d;
      me_trig_fire_q <= trig_fire_i;
      me_trig_halt_q <= trig_halt_i;
      me_trig_addr_q <= trig_addr_i;
    end
  end

  // The multiply result of the ME slot with FU_MUL, for WB (WB never stalls).
  assign me_mul = !flush_i && ((me_valid_q[0] && (me_q[0].uop.fu == FU_MUL))
                               || (me_valid_q[1] && (me_q[1].uop.fu == FU_MUL)));

  always_ff @(posedge clk_i) begin
    if (me_adv && me_mul) begin
      wb_mul_q <= mul_me_result;
    end
  end

  assign me_valid_o          = me_valid_q;
  assign me_o                = me_marked;
  assign mul_result_o        = wb_mul_q;

  // A redirect or update of a branch that a trap overtook is dropped (fetch takes the commit
  // redirect in this cycle anyway).
  assign ex_redirect_valid_o = ex_redir_q && !flush_i;
  assign ex_redirect_o       = ex_redir_pc_q;
  assign bp_update_valid_o   = upd_valid_q && !flush_i;
  assign bp_update_o         = upd_q;
  // Counted as a misprediction: the resolving slot's direction or target was wrong (not the
  // redirect of a double-candidate pair whose slot 0 was predicted right).
  assign perf_mispredict_o   = mispredict_q && !flush_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  function automatic logic is_md(ib_fu_e fu);
    return (fu == FU_MUL) || (fu == FU_DIV);
  endfunction

  // At most one FP-unit uop per pair, never behind a control transfer or predicted-taken slot 0
  // (a slot 1 dropped by the mispredict of slot 0 must not have reached the unit).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &ex_valid_q |-> !((ex_q[0].uop.fu == FU_FPU) && (ex_q[1].uop.fu == FU_FPU)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &ex_valid_q && (ex_q[1].uop.fu == FU_FPU) |-> !cand[0]);
  // Thermometer valid bits at the IS output and in the EX register.
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_valid_i[1] |-> is_valid_i[0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_valid_q[1] |-> ex_valid_q[0]);
  // Pairing: at most one control transfer, memory operation and multiply/divide per pair;
  // slot 1 never holds a serializing, CSR or system uop.
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ex_valid_q |-> !(is_ct[0] && is_ct[1]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &ex_valid_q |-> !((ex_q[0].uop.fu == FU_LSU) && (ex_q[1].uop.fu == FU_LSU)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ex_valid_q |-> !(is_md(
      ex_q[0].uop.fu
  ) && is_md(
      ex_q[1].uop.fu
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_q[1] |-> !ex_q[1].uop.serialize && (ex_q[1].uop.fu != FU_CSR)
                        && (ex_q[1].uop.fu != FU_SYS));
  // The redirect lasts one cycle, never follows a flush, and the pair behind it is dropped.
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_redir_q |=> !ex_redir_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !ex_redir_q);
  // The per-destination copies of the redirect valid equal it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) redir_dst_q == {RdExN{ex_redir_q}});
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_redir_q |-> !(|me_valid_d));
  // EX only advances when ME does.
  assert property (@(posedge clk_i) disable iff (!rst_ni) ex_adv |-> me_adv);
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_valid_q[1] |-> me_valid_q[0]);
  // A counted misprediction always comes with its redirect.
  assert property (@(posedge clk_i) disable iff (!rst_ni) mispredict_q |-> ex_redir_q);
  // Divider handshake as used here.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      div_done |-> (div_state_q == DIV_RUN) && !div_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (div_state_q == DIV_RUN) && !div_done |-> div_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (div_state_q != DIV_IDLE) |-> ex_valid_q[div_slot] && (ex_q[div_slot].uop.fu == FU_DIV));
  // Known control signals.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {ex_valid_q, ex_redir_q, mispredict_q, upd_valid_q, ex_adv, rs1_sel_q, rs2_sel_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_ex_stage
