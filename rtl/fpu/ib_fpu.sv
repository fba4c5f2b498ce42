// ib_fpu: single-precision floating-point unit (RV32F arithmetic, conversions, moves, compares).
// Function: dispatches each request to the FMA pipe (latency 5), the divide/square-root unit
//   (16) or the misc unit (2); reserves the completion cycle of every operation so that at most
//   one completes per cycle; numbers the operations for commit and flush; holds completed
//   results in the completion queue until their operation is committed.
// Handshakes: req_valid_i/req_ready_o (req_ready_o a few gates from req_i.op and registers:
//   write slot, divider, room flag); rsp_valid_o/rsp_ready_i (rsp_valid_o combinational from
//   commit_i and flush_i, rsp_o from registers); commit_i and flush_i are taken every cycle.
// Latency: request cycle t to response cycle t + 5 / 16 / 2 when committed by then and the
//   queue is empty; see the FP unit chapter. The unit exists only with Cfg.HasFpu.
module ib_fpu
  import ib_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg   = IbCfgDefault,
    parameter type     req_t = ib_fpu_req_t,
    parameter type     rsp_t = ib_fpu_rsp_t
) (
    // Clock and reset
    input  logic       clk_i,
    input  logic       rst_ni,
    // Request (EX)
    input  logic       req_valid_i,  // a request is presented
    output logic       req_ready_o,  // the request's operation can be taken in this cycle
    input  req_t       req_i,        // the request: operation, rounding mode, operands, rd, tag
    // Response
    output logic       rsp_valid_o,  // a committed operation's result
    input  logic       rsp_ready_i,  // the consumer takes the response
    output rsp_t       rsp_o,        // the response: result, flags, destination kind, rd, tag
    // Commit and flush (WB)
    input  logic       commit_i,     // the oldest uncommitted operation commits
    input  logic       flush_i,      // kill every uncommitted operation
    // Status
    output logic       idle_o,       // no operation outstanding
    // Completion of this cycle of the misc datapath (its completion register, before the
    // completion queue and committed or not), the only one with integer destinations: the
    // core takes integer results from here, as its WB stage needs them in the commit cycle (see
    // the FP unit chapter, core integration)
    output logic       cpl_valid_o,
    output rsp_t       cpl_o,
    // Next response (from registered state, commit_i and flush_i): a response with an FP
    // destination comes in the next cycle for FP register nxt_rd_o (a committed operation
    // completes then and the completion queue is empty; rsp_ready_i is assumed high)
    output logic       nxt_valid_o,
    output logic [4:0] nxt_rd_o
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu: the configuration has no FPU (HasFpu off): do not instantiate the unit");
  end
  if ($bits(req_t) != $bits(ib_fpu_req_t)) begin : g_req_err
    $error("ib_fpu: req_t must have the layout of ib_fpu_req_t");
  end

  ib_fpu_req_t req;
  assign req = ib_fpu_req_t'(req_i);

  // ---------------------------------------------------------------------------------------------
  // Sequence numbers: issue (next to give) and commit (oldest uncommitted) pointers
  // ---------------------------------------------------------------------------------------------
  logic         [FpuSeqW-1:0] issue_ptr_q;
  logic         [FpuSeqW-1:0] commit_ptr_q;
  logic         [FpuSeqW-1:0] commit_ptr_d;
  logic         [  FpuSeqW:0] ucount;  // uncommitted operations (before this cycle's commit)
  ib_fpu_kill_t               kill;

  assign ucount       = {1'b0, issue_ptr_q - commit_ptr_q};
  assign commit_ptr_d = commit_ptr_q + FpuSeqW'(commit_i);
  always_comb begin
    kill.flush  = flush_i;
    kill.commit = commit_i;
    kill.ptr    = commit_ptr_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Acceptance: datapath, completion slot, divider and outstanding limit
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ResW = FpuLatDiv;

  ib_fpu_dp_e dp;
  logic [ResW:1] res_q;  // res_q[k]: an operation completes k cycles from now
  logic [ResW:1] res_d;
  logic [ResW:2] res_new;
  logic slot_free;
  logic div_ready;
  logic [4:0] fma_busy;
  logic [1:0] misc_busy;
  logic [2:0] div_busy;
  logic [3:0] fma_busy_next;  // the datapaths' valid bits of the next cycle, without a new request
  logic misc_busy_next;
  logic [2:0] div_busy_next;
  logic [$clog2(FpuMaxOut+1)-1:0] cq_count;
  logic [$clog2(FpuMaxOut+1)-1:0] cq_count_next;
  logic [4:0] outstanding;
  logic [4:0] outstanding_next;  // next cycle's count without this cycle's request
  logic room_q;  // fewer than FpuMaxOut operations outstanding (registered)
  logic room_d;
  logic take;
  logic enter;  // taken and not discarded by a flush

  assign dp = fpu_datapath(req.op);

  always_comb begin
    res_new   = '0;
    slot_free = 1'b0;
    unique case (dp)
      FPU_DP_FMA: begin
        slot_free          = !res_q[FpuLatFma];
        res_new[FpuLatFma] = 1'b1;
      end
      FPU_DP_DIV: begin
        slot_free          = !res_q[FpuLatDiv] && div_ready;
        res_new[FpuLatDiv] = 1'b1;
      end
      FPU_DP_MISC: begin
        slot_free           = !res_q[FpuLatMisc];
        res_new[FpuLatMisc] = 1'b1;
      end
      default: slot_free = 1'b0;
    endcase
  end

  // Operations in the datapaths and results in the queue (dead ones included until dropped).
  always_comb begin
    outstanding = 5'(cq_count);
    for (int unsigned i = 0; i < 5; i++) outstanding = outstanding + 5'(fma_busy[i]);
    for (int unsigned i = 0; i < 2; i++) outstanding = outstanding + 5'(misc_busy[i]);
    for (int unsigned i = 0; i < 3; i++) outstanding = outstanding + 5'(div_busy[i]);
  end

  // Room for one more operation, registered: the next cycle's count is formed from the next
  // state of the datapaths' valid bits and of the queue's count (commit and flush of this
  // cycle applied) plus this cycle's accepted request, so room_q is exactly "fewer than
  // FpuMaxOut outstanding" at the start of the cycle, and the refusal depends on no completion,
  // commit or flush of its own cycle. The late acceptance (it follows the EX advance) selects
  // between two compares made beforehand, at the last gate before the flop.
  always_comb begin
    outstanding_next = 5'(cq_count_next) + 5'(misc_busy_next);
    for (int unsigned i = 0; i < 4; i++) outstanding_next = outstanding_next + 5'(fma_busy_next[i]);
    for (int unsigned i = 0; i < 3; i++) outstanding_next = outstanding_next + 5'(div_busy_next[i]);
  end
  assign room_d = enter ? (outstanding_next < 5'(FpuMaxOut - 1))
                        : (outstanding_next < 5'(FpuMaxOut));
  assign req_ready_o = slot_free && room_q;
  assign take = req_valid_i && req_ready_o;
  assign enter = take && !flush_i;

  // The reservation of a discarded request stays, like the reservations of killed operations.
  assign res_d = {1'b0, res_q[ResW:2]} | (take ? {1'b0, res_new} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q        <= '0;
      room_q       <= 1'b1;
      issue_ptr_q  <= '0;
      commit_ptr_q <= '0;
    end else begin
      res_q        <= res_d;
      room_q       <= room_d;
      commit_ptr_q <= commit_ptr_d;
      if (flush_i) begin
        issue_ptr_q <= commit_ptr_d;
      end else if (enter) begin
        issue_ptr_q <= issue_ptr_q + FpuSeqW'(1);
      end
    end
  end

  ib_fpu_id_t id;
  always_comb begin
    id     = '0;
    id.seq = issue_ptr_q;
    id.rd  = req.rd;
    id.tag = req.tag;
  end

  // ---------------------------------------------------------------------------------------------
  // Datapaths
  // ---------------------------------------------------------------------------------------------
  logic                    fma_done_valid;
  ib_fpu_done_t            fma_done;
  logic                    div_done_valid;
  ib_fpu_done_t            div_done;
  logic                    misc_done_valid;
  ib_fpu_done_t            misc_done;
  logic         [2:0]      dp_next_valid;  // per datapath: FMA, div/sqrt, misc
  logic         [2:0][4:0] dp_next_rd;

  ib_fpu_fma #(
      .Cfg(Cfg)
  ) u_fma (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .in_valid_i  (enter && (dp == FPU_DP_FMA)),
      .op_i        (req.op),
      .rm_i        (req.rm),
      .a_i         (req.a),
      .b_i         (req.b),
      .c_i         (req.c),
      .id_i        (id),
      .done_valid_o(fma_done_valid),
      .done_o      (fma_done),
      .busy_o      (fma_busy),
      .busy_next_o (fma_busy_next),
      .next_valid_o(dp_next_valid[0]),
      .next_rd_o   (dp_next_rd[0])
  );

  ib_fpu_divsqrt #(
      .Cfg(Cfg)
  ) u_divsqrt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .in_valid_i  (enter && (dp == FPU_DP_DIV)),
      .op_i        (req.op),
      .rm_i        (req.rm),
      .a_i         (req.a),
      .b_i         (req.b),
      .id_i        (id),
      .ready_o     (div_ready),
      .done_valid_o(div_done_valid),
      .done_o      (div_done),
      .busy_o      (div_busy),
      .busy_next_o (div_busy_next),
      .next_valid_o(dp_next_valid[1]),
      .next_rd_o   (dp_next_rd[1])
  );

  ib_fpu_misc #(
      .Cfg(Cfg)
  ) u_misc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .in_valid_i  (enter && (dp == FPU_DP_MISC)),
      .op_i        (req.op),
      .rm_i        (req.rm),
      .a_i         (req.a),
      .b_i         (req.b),
      .id_i        (id),
      .done_valid_o(misc_done_valid),
      .done_o      (misc_done),
      .busy_o      (misc_busy),
      .busy_next_o (misc_busy_next),
      .next_valid_o(dp_next_valid[2]),
      .next_rd_o   (dp_next_rd[2])
  );

  // ---------------------------------------------------------------------------------------------
  // Completion: one datapath at a time (reserved), into the completion queue
  // ---------------------------------------------------------------------------------------------
  logic push_valid;
  ib_fpu_done_t push;
  logic [2:0] dp_cmt;  // per datapath: its completion is committed after this cycle's commit
  logic push_cmt;

  assign dp_cmt[0] = fpu_cmt_next(kill, fma_done.cmt, fma_done.seq);
  assign dp_cmt[1] = fpu_cmt_next(kill, div_done.cmt, div_done.seq);
  assign dp_cmt[2] = fpu_cmt_next(kill, misc_done.cmt, misc_done.seq);
  assign push_cmt  = |({misc_done_valid, div_done_valid, fma_done_valid} & dp_cmt);

  always_comb begin
    push_valid = fma_done_valid || div_done_valid || misc_done_valid;
    if (fma_done_valid) begin
      push = fma_done;
    end else if (div_done_valid) begin
      push = div_done;
    end else begin
      push = misc_done;
    end
  end

  ib_fpu_cq #(
      .Cfg  (Cfg),
      .Depth(FpuMaxOut),
      .rsp_t(rsp_t)
  ) u_cq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kill_i      (kill),
      .push_valid_i(push_valid),
      .push_i      (push),
      .push_cmt_i  (push_cmt),
      .rsp_valid_o (rsp_valid_o),
      .rsp_ready_i (rsp_ready_i),
      .rsp_o       (rsp_o),
      .count_o     (cq_count),
      .count_next_o(cq_count_next)
  );

  // The completion output is the misc datapath's completion register: every operation with an
  // integer destination is a misc operation, and the core reads only those from this output,
  // so no other datapath's completion (the FMA pipe's or the divider's) selects its value.
  assign idle_o      = (cq_count == '0) && !(|fma_busy) && !(|misc_busy) && !(|div_busy);
  assign cpl_valid_o = misc_done_valid;
  assign cpl_o       = rsp_t'(misc_done.rsp);

  // The next cycle's response is the fall-through of the next completion when the queue is
  // empty now and keeps nothing of this cycle's completion (a completing operation that is not
  // committed stays in it). At most one datapath completes per cycle (reservation).
  // Formed per datapath, beside the completion multiplexer rather than behind it.
  logic [2:0] cpl_stays;  // per datapath: its completion of this cycle stays in the queue
  logic       cq_stays_empty;
  assign cpl_stays = {misc_done_valid, div_done_valid, fma_done_valid} & ~dp_cmt;
  assign cq_stays_empty = (cq_count == '0) && !(|cpl_stays);
  assign nxt_valid_o = cq_stays_empty && (|dp_next_valid);
  assign nxt_rd_o       = dp_next_valid[0] ? dp_next_rd[0]
                        : dp_next_valid[1] ? dp_next_rd[1] : dp_next_rd[2];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_op_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> (dp != FPU_DP_NONE) && (!fpu_rounds(
      req.op
  ) || (req.rm <= FPU_RMM)))
  else $error("ib_fpu: request with operation %0d, rounding mode %0d", req.op, req.rm);
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(req.op))
  else $error("ib_fpu: unknown request operation");
  a_one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {fma_done_valid, div_done_valid, misc_done_valid}
  ))
  else $error("ib_fpu: two datapaths complete in one cycle");
  a_commit_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> (ucount != '0))
  else $error("ib_fpu: commit without an uncommitted operation");
  a_one_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dp_next_valid))
  else $error("ib_fpu: two datapaths complete in the next cycle");
  a_next_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      nxt_valid_o && rsp_ready_i |=> rsp_valid_o && !rsp_o.dst_int && (rsp_o.rd == $past(
      nxt_rd_o
  )))
  else $error("ib_fpu: the announced next response did not come");
  a_room_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_q == (outstanding < 5'(FpuMaxOut)))
  else $error("ib_fpu: room flag with %0d operations outstanding", outstanding);
  a_idle_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o == (outstanding == '0))
  else $error("ib_fpu: idle flag and count disagree");
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= 5'(FpuMaxOut))
  else $error("ib_fpu: %0d operations outstanding", outstanding);
  a_ucount_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ucount <= (FpuSeqW + 1)'(FpuMaxOut))
  else $error("ib_fpu: %0d uncommitted operations", ucount);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu
