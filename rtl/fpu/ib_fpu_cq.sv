// ib_fpu_cq: completion queue of the FP unit (Depth entries in completion order).
// Function: takes the result of the completing datapath (at most one per cycle) and presents
//   the oldest one as the unit's response once its operation is committed. With an empty queue
//   the pushed result passes through in its completion cycle and is not stored when taken at
//   once. A flush marks the entries of uncommitted operations dead in place; a dead head entry
//   is dropped without a response, one per cycle.
// Handshakes: push_valid_i has no ready: the unit takes a request only while fewer than Depth
//   operations are outstanding, so the queue never overflows (assertion). rsp_valid_o /
//   rsp_ready_i: valid/ready, rsp_o stable while valid and not taken.
// Latency: 0 (fall-through); rsp_valid_o is combinational from push_valid_i, the pushed
//   result's commit state of this cycle (push_cmt_i, formed by the unit per datapath) and kill_i
//   (the commit and flush of the cycle); rsp_o from push_i or the registers.
module ib_fpu_cq
  import ib_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    parameter  int unsigned Depth = FpuMaxOut,
    parameter  type         rsp_t = ib_fpu_rsp_t,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Commit state
    input ib_fpu_kill_t kill_i,  // commit and flush of this cycle
    // Push side (completing datapath)
    input logic push_valid_i,  // a datapath completes an operation
    input ib_fpu_done_t push_i,  // its result, commit state and sequence number
    input logic push_cmt_i,  // it is committed after this cycle's commit_i
    // Response
    output logic rsp_valid_o,  // the head result is live and committed
    input logic rsp_ready_i,  // the consumer takes the response
    output rsp_t rsp_o,  // the response: result, flags, destination kind, rd, tag
    // Status
    output logic [CntW-1:0] count_o,  // entries held (dead ones included)
    output logic [CntW-1:0] count_next_o  // ... in the next cycle
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_cq: the configuration has no FPU (HasFpu off)");
  end
  if (Depth < 2) begin : g_depth_err
    $error("ib_fpu_cq: Depth must be at least 2");
  end
  if ($bits(rsp_t) != $bits(ib_fpu_rsp_t)) begin : g_rsp_err
    $error("ib_fpu_cq: rsp_t must have the layout of ib_fpu_rsp_t");
  end

  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  ib_fpu_done_t [Depth-1:0] ent_q;
  logic         [Depth-1:0] live_q;
  logic         [ PtrW-1:0] rd_ptr_q;
  logic         [ PtrW-1:0] wr_ptr_q;
  logic         [ CntW-1:0] count_q;

  // ---------------------------------------------------------------------------------------------
  // Head: the stored head entry, or the pushed result when the queue is empty
  // ---------------------------------------------------------------------------------------------
  logic                     empty;
  logic                     push_live;  // pushed and not killed in this cycle
  ib_fpu_rsp_t              head;  // the head's response
  logic                     head_live;
  logic                     head_committed;

  assign empty = (count_q == '0);
  // The pushed result's commit state comes from the unit (formed per datapath beside the
  // completion multiplexer), so the fall-through response's valid does not wait for the
  // multiplexer and a sequence-number compare behind it.
  ib_fpu_done_t ent_head;
  logic         ent_cmt;  // the stored head entry is committed after this cycle's commit

  assign ent_head       = ent_q[rd_ptr_q];
  assign ent_cmt        = fpu_cmt_next(kill_i, ent_head.cmt, ent_head.seq);
  assign push_live      = push_valid_i && (push_cmt_i || !kill_i.flush);
  assign head           = empty ? push_i.rsp : ent_head.rsp;
  assign head_live      = empty ? push_live : (live_q[rd_ptr_q] && (ent_cmt || !kill_i.flush));

  // Committed before, or committing in this cycle.
  assign head_committed = empty ? push_cmt_i : ent_cmt;

  assign rsp_valid_o    = head_live && head_committed;
  assign rsp_o          = rsp_t'(head);

  // ---------------------------------------------------------------------------------------------
  // Pointers and storage
  // ---------------------------------------------------------------------------------------------
  logic pop;  // a stored head entry leaves (taken or dead)
  logic store;  // the pushed result is stored
  assign pop   = !empty && (!head_live || (rsp_valid_o && rsp_ready_i));
  assign store = push_live && !(empty && rsp_valid_o && rsp_ready_i);

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] p);
    return (p == LastPtr) ? '0 : p + PtrW'(1);
  endfunction

  // Live flags: killed in place, cleared when popped, set when stored (a store into the slot
  // popped in the same cycle, with a full queue, wins).
  logic [Depth-1:0] live_d;
  always_comb begin
    live_d = live_q;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (live_q[i] && fpu_killed(kill_i, ent_q[i].cmt, ent_q[i].seq)) begin
        live_d[i] = 1'b0;
      end
    end
    if (pop) begin
      live_d[rd_ptr_q] = 1'b0;
    end
    if (store) begin
      live_d[wr_ptr_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      live_q   <= '0;
    end else begin
      live_q <= live_d;
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (store) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      count_q <= count_q + CntW'(store) - CntW'(pop);
    end
  end

  // Entries, and the commit state of each (written every cycle, read only while live).
  ib_fpu_done_t push_upd;
  always_comb begin
    push_upd     = push_i;
    push_upd.cmt = push_cmt_i;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      ent_q[i].cmt <= fpu_cmt_next(kill_i, ent_q[i].cmt, ent_q[i].seq);
    end
    if (store) begin
      ent_q[wr_ptr_q] <= push_upd;
    end
  end

  assign count_o      = count_q;
  assign count_next_o = count_q + CntW'(store) - CntW'(pop);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store |-> (count_q < CntW'(Depth)) || pop)
  else $error("ib_fpu_cq: completion queue overflow");
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("ib_fpu_cq: response withdrawn or changed before it was taken");
  a_push_cmt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> push_cmt_i == fpu_cmt_next(
      kill_i, push_i.cmt, push_i.seq
  ))
  else $error("ib_fpu_cq: commit state of the pushed result");
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !$isunknown(rsp_o))
  else $error("ib_fpu_cq: unknown response");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_cq
