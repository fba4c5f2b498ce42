// ib_l2_ctrl: maintenance operations of the L2 (doc/l2.rst, control).
// Function: an operation by address is one request of the control requester to the line's
//   bank (serialized with the line's other transactions like a core's); a whole-L2 operation
//   walks bank 0 then bank 1, set by set: a row read (tag-read pass) names the set's valid
//   lines, and the by-address operation is requested for each of them, without waiting for
//   the previous ones. busy_o stays high until every requested operation has ended and every
//   write-back buffer entry has been freed (its B response, or its expiry, has come) that a
//   clean or flush step of the operation took, or that was in use when a step ended or when
//   the last step was requested (a dirty victim on its way to memory before its line's step):
//   the dirty data are in memory when busy_o falls.
// Latency: by address, request the cycle after the operation is taken; the walk takes at
//   least one row read plus one request per valid line of each set; busy_o falls the cycle
//   after the last of these write-back entries is freed.
// Handshakes: op_valid_i/op_ready_o (ready while idle); bank requests valid/ready; tag reads
//   valid/ready with their rows at tagrd_done_i.
module ib_l2_ctrl
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned Ways = Cfg.L2Ways,
    localparam int unsigned W    = L2WbbEntries,
    localparam int unsigned WbW  = $clog2(L2WbbEntries),
    localparam int unsigned IdxW = l2_index_w(Cfg),
    localparam int unsigned TagW = l2_tag_w(Cfg),
    localparam int unsigned Sets = l2_sets(Cfg),
    localparam int unsigned WayW = $clog2(Cfg.L2Ways)
) (
    // Clock and reset
    input  logic                                       clk_i,          // clock
    input  logic                                       rst_ni,         // asynchronous reset
    // Operation
    input  logic                                       op_valid_i,
    output logic                                       op_ready_o,
    input  l2_op_e                                     op_i,
    input  logic                                       op_all_i,
    input  logic     [       31:0]                     op_addr_i,
    output logic                                       busy_o,
    // Requests to the banks (control requester)
    output logic     [L2Banks-1:0]                     rq_valid_o,
    output l2_breq_t                                   rq_o,
    input  logic     [L2Banks-1:0]                     rq_ready_i,
    input  logic     [L2Banks-1:0]                     done_i,         // an operation ended
    // Write-back buffer entries taken by the operations (at their done), entries in use
    input  logic     [L2Banks-1:0]                     wb_take_i,      // ... with a write-back
    input  logic     [L2Banks-1:0][ WbW-1:0]           wb_slot_i,      // its entry
    input  logic     [      W-1:0]                     wbb_valid_i,    // entries in use
    // Row reads of the walk
    output logic     [L2Banks-1:0]                     tagrd_valid_o,
    output logic     [   IdxW-1:0]                     tagrd_set_o,
    input  logic     [L2Banks-1:0]                     tagrd_ready_i,
    input  logic     [L2Banks-1:0]                     tagrd_done_i,
    input  logic     [L2Banks-1:0][Ways-1:0]           tagrd_vmask_i,
    input  logic     [L2Banks-1:0][Ways-1:0][TagW-1:0] tagrd_tag_i
);

  typedef enum logic [2:0] {
    C_IDLE,
    C_ADDR,   // by-address request
    C_RD,     // walk: row read requested
    C_RDW,    // walk: row awaited
    C_ISSUE,  // walk: requests for the row's valid lines
    C_DRAIN   // wait for every requested operation to end
  } c_state_e;

  c_state_e                         st_q;
  l2_op_e                           op_q;
  logic     [       31:5]           addr_q;
  logic     [L2BankW-1:0]           bank_q;
  logic     [   IdxW-1:0]           set_q;
  logic     [   Ways-1:0]           mask_q;
  logic     [   Ways-1:0][TagW-1:0] tags_q;
  logic     [        4:0]           out_q;  // operations requested, not ended
  logic     [        2:0]           way;
  logic                             rq_hs;
  logic     [        1:0]           ndone;
  logic     [      W-1:0]           wb_wait_q;  // entries of the operation's write-backs
  logic     [      W-1:0]           wb_wait_d;
  logic     [      W-1:0]           wb_take;
  logic     [      W-1:0]           wb_snap;
  logic                             last_rq;  // the operation's last step is requested

  always_comb begin
    way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mask_q[w]) way = 3'(w);
    end
  end

  assign rq_hs = (rq_valid_o & rq_ready_i) != '0;
  assign last_rq = ((st_q == C_ADDR) && rq_hs) ||
                   ((st_q == C_ISSUE) && (mask_q == '0) && (set_q == IdxW'(Sets - 1)) &&
                    (bank_q == L2BankW'(L2Banks - 1)));

  // Operations act on whole lines: the offset in the line is not used.
  logic unused_off;
  assign unused_off = ^op_addr_i[4:0];
  assign ndone      = 2'(done_i[0]) + 2'(done_i[1]);

  // Write-backs awaited: an entry taken with a done, and every entry in use when a step ends
  // or when the last step is requested, until the buffer frees it (its valid falls the cycle
  // after its write finished; a taken entry becomes valid the cycle after it is taken, so the
  // take itself holds the bit for that cycle). Entries taken later by the cores' misses are not
  // waited for, so the operation ends under any traffic.
  always_comb begin
    wb_take = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (wb_take_i[b]) wb_take[wb_slot_i[b]] = 1'b1;
    end
    wb_snap   = ((done_i != '0) || last_rq) ? wbb_valid_i : '0;
    wb_wait_d = (wb_wait_q & wbb_valid_i) | wb_take | wb_snap;
  end

  always_comb begin
    rq_o       = '0;
    rq_o.src   = L2SrcCtl;
    rq_o.op    = ib_coh_pkg::COH_EVICT;
    rq_o.mop   = op_q;
    rq_o.addr  = (st_q == C_ADDR) ? {addr_q, 5'b0} : 32'({tags_q[way], set_q, bank_q, 5'b0});
    rq_valid_o = '0;
    if ((st_q == C_ADDR) || ((st_q == C_ISSUE) && (mask_q != '0))) begin
      rq_valid_o[rq_o.addr[L2OffW]] = 1'b1;
    end
    tagrd_valid_o         = '0;
    tagrd_valid_o[bank_q] = (st_q == C_RD);
    tagrd_set_o           = set_q;
  end

  assign op_ready_o = (st_q == C_IDLE);
  assign busy_o     = (st_q != C_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q      <= C_IDLE;
      op_q      <= L2OP_INVAL;
      bank_q    <= '0;
      set_q     <= '0;
      mask_q    <= '0;
      out_q     <= '0;
      wb_wait_q <= '0;
    end else begin
      out_q     <= out_q + 5'(rq_hs) - 5'(ndone);
      wb_wait_q <= wb_wait_d;
      unique case (st_q)
        C_IDLE: begin
          if (op_valid_i) begin
            op_q   <= op_i;
            bank_q <= '0;
            set_q  <= '0;
            st_q   <= op_all_i ? C_RD : C_ADDR;
          end
        end
        C_ADDR: begin
          if (rq_hs) st_q <= C_DRAIN;
        end
        C_RD: begin
          if (tagrd_ready_i[bank_q]) st_q <= C_RDW;
        end
        C_RDW: begin
          if (tagrd_done_i[bank_q]) begin
            mask_q <= tagrd_vmask_i[bank_q];
            st_q   <= C_ISSUE;
          end
        end
        C_ISSUE: begin
          if (mask_q == '0) begin
            if (set_q == IdxW'(Sets - 1)) begin
              set_q <= '0;
              if (bank_q == L2BankW'(L2Banks - 1)) st_q <= C_DRAIN;
              else begin
                bank_q <= bank_q + L2BankW'(1);
                st_q   <= C_RD;
              end
            end else begin
              set_q <= set_q + IdxW'(1);
              st_q  <= C_RD;
            end
          end else if (rq_hs) begin
            mask_q[way[WayW-1:0]] <= 1'b0;
          end
        end
        default: begin  // C_DRAIN
          if (((out_q + 5'(rq_hs) - 5'(ndone)) == '0) && (wb_wait_d == '0)) st_q <= C_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((st_q == C_IDLE) && op_valid_i) addr_q <= op_addr_i[31:5];
    if ((st_q == C_RDW) && tagrd_done_i[bank_q]) tags_q <= tagrd_tag_i[bank_q];
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_done_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 5'(ndone) <= out_q + 5'(rq_hs))
  else $error("ib_l2_ctrl: more operations ended than were requested");
  a_rq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rq_valid_o != '0) && !rq_hs |=> (rq_valid_o != '0) && $stable(
      rq_o
  ))
  else $error("ib_l2_ctrl: request changed before it was taken");
  a_wb_take_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_take_i & ~done_i) == '0)
  else $error("ib_l2_ctrl: write-back taken without the operation's done");
  a_wb_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wb_take & wbb_valid_i) == '0)
  else $error("ib_l2_ctrl: write-back entry taken while in use");
  a_rq_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rq_valid_o))
  else $error("ib_l2_ctrl: request to both banks");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_ctrl
