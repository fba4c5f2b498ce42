// ib_store_buffer_formal: proof harness of ib_store_buffer for SymbiYosys, ftl (4 entries) or
// channel (2), free pushes, commits, flushes, grants and lookups within the load-store unit's
// rules (a push only when not full and not in a flush cycle, a commit only with a speculative
// entry). The reference is a queue with a count of entries and a count of committed ones: a
// commit marks the oldest speculative entry, a flush then drops the speculative ones, a grant
// of the drain takes the oldest, a push appends. Each entry keeps its byte enables and the low
// bits of address and data (the buffer's control never reads the payload). Properties (one
// expression each; the same as concurrent SVA follow for Verilator):
//   occupancy: full_o, empty_o and drain_valid_o from the two counts;
//   ordering: the drain port shows the oldest entry of the queue;
//   forwarding: lookup_cov_o is the OR of the byte enables of the entries at the lookup address,
//   the entry granted in the last cycle among them (it stays visible until it has left, the
//   load-store chapter's store buffer), and byte 0 of lookup_data_o comes from the youngest of
//   them that writes it.
module ib_store_buffer_formal
  import ib_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter bit Channel = 1'b0  // configuration: channel (1) or ftl (0)
) (
    input logic                 clk_i,          // clock
    input logic                 rst_ni,         // reset (the first cycle is in reset)
    input logic                 push_i,         // free inputs
    input logic [WordAddrW-1:0] push_addr_i,
    input logic [          7:0] push_be_i,
    input logic [         63:0] push_data_i,
    input logic                 commit_i,
    input logic                 flush_i,
    input logic [WordAddrW-1:0] lookup_addr_i,
    input logic                 drain_gnt_i
);

  localparam ib_cfg_t Cfg = Channel ? IbCfgChannel : IbCfgFtl;
  localparam int unsigned N = Cfg.SbEntries;
  localparam int unsigned CntW = $clog2(N + 1);
  localparam int unsigned TagW = 4;  // low address and data bits kept by the reference

  logic [          7:0] cov;
  logic [         63:0] fwd_data;
  logic                 drain_valid;
  logic [WordAddrW-1:0] drain_addr;
  logic [          7:0] drain_be;
  logic [         63:0] drain_data;
  logic                 full;
  logic                 empty;
  logic                 started = 1'b0;  // set after the first clock edge

  ib_store_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i),
      .push_addr_i  (push_addr_i),
      .push_be_i    (push_be_i),
      .push_data_i  (push_data_i),
      .commit_i     (commit_i),
      .flush_i      (flush_i),
      .lookup_addr_i(lookup_addr_i),
      .lookup_cov_o (cov),
      .lookup_data_o(fwd_data),
      .drain_valid_o(drain_valid),
      .drain_addr_o (drain_addr),
      .drain_be_o   (drain_be),
      .drain_data_o (drain_data),
      .drain_gnt_i  (drain_gnt_i),
      .full_o       (full),
      .empty_o      (empty)
  );

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // Reference queue: entry 0 is the oldest; cnt_q entries, the oldest com_q of them committed.
  logic [CntW-1:0]           cnt_q;
  logic [CntW-1:0]           com_q;
  logic [   N-1:0][TagW-1:0] q_addr;
  logic [   N-1:0][     7:0] q_be;
  logic [   N-1:0][TagW-1:0] q_data;
  logic [CntW-1:0]           com_c;
  logic [CntW-1:0]           cnt_f;
  logic                      take;
  logic [CntW-1:0]           cnt_t;

  assign com_c = com_q + CntW'(commit_i);
  assign cnt_f = flush_i ? com_c : cnt_q;
  assign take  = (com_q != '0) && drain_gnt_i;
  assign cnt_t = cnt_f - CntW'(take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
      com_q <= '0;
    end else begin
      cnt_q <= cnt_t + CntW'(push_i);
      com_q <= com_c - CntW'(take);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (take && i + 1 < N) begin
        q_addr[i] <= q_addr[i+1];
        q_be[i]   <= q_be[i+1];
        q_data[i] <= q_data[i+1];
      end
    end
    if (push_i) begin
      q_addr[cnt_t] <= push_addr_i[TagW-1:0];
      q_be[cnt_t]   <= push_be_i;
      q_data[cnt_t] <= push_data_i[TagW-1:0];
    end
  end

  // The entry granted in the last cycle: older than every entry of the queue, still seen by the
  // lookup in the cycle it leaves.
  logic            lv_q;
  logic [TagW-1:0] lv_addr_q;
  logic [     7:0] lv_be_q;
  logic [TagW-1:0] lv_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lv_q <= 1'b0;
    end else begin
      lv_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      lv_addr_q <= q_addr[0];
      lv_be_q   <= q_be[0];
      lv_data_q <= q_data[0];
    end
  end

  // Forwarding reference: the leaving entry and the entries at the lookup address (low bits
  // compared; addresses agree above them, by the environment rule below), the youngest writer
  // of byte 0.
  logic [     7:0] ref_cov;
  logic [TagW-1:0] ref_byte0;

  always_comb begin
    ref_cov   = '0;
    ref_byte0 = '0;
    if (lv_q && lv_addr_q == lookup_addr_i[TagW-1:0]) begin
      ref_cov = lv_be_q;
      if (lv_be_q[0]) ref_byte0 = lv_data_q;
    end
    for (int unsigned i = 0; i < N; i++) begin
      if (CntW'(i) < cnt_q && q_addr[i] == lookup_addr_i[TagW-1:0]) begin
        ref_cov = ref_cov | q_be[i];
        if (q_be[i][0]) ref_byte0 = q_data[i];
      end
    end
  end

  // The load-store unit's rules, and one upper address for every access (the upper address bits
  // take part only in the equality compare, like the low ones).
  logic legal;
  assign legal = (!push_i || (cnt_q != CntW'(N) && !flush_i)) && (!commit_i || com_q != cnt_q)
      && (push_addr_i[WordAddrW-1:TagW] == '0) && (lookup_addr_i[WordAddrW-1:TagW] == '0);

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);
  a_legal :
  assume property (@(posedge clk_i) !rst_ni || legal);

  p_full :
  assert property (@(posedge clk_i) !rst_ni || full == (cnt_q == CntW'(N)));
  p_empty :
  assert property (@(posedge clk_i) !rst_ni || empty == (cnt_q == '0));
  p_drain_valid :
  assert property (@(posedge clk_i) !rst_ni || drain_valid == (com_q != '0));
  p_drain_oldest :
  assert property (@(posedge clk_i) !rst_ni || !drain_valid
                   || (drain_addr[TagW-1:0] == q_addr[0] && drain_be == q_be[0]
                       && drain_data[TagW-1:0] == q_data[0]));
  p_lookup_cov :
  assert property (@(posedge clk_i) !rst_ni || cov == ref_cov);
  p_lookup_youngest :
  assert property (@(posedge clk_i) !rst_ni || !cov[0] || fwd_data[TagW-1:0] == ref_byte0);

`ifndef FORMAL
  /* verilator lint_off SYNCASYNCNET */
  s_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full |-> cnt_q == CntW'(N));
  s_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q == CntW'(N) |-> full);
  s_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> cnt_q == '0);
  s_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q == '0 |-> empty);
  s_drain_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) com_q != '0 |-> drain_valid);
  s_drain_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid |-> com_q != '0);
  s_drain_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid |->
                   drain_addr[TagW-1:0] == q_addr[0] && drain_be == q_be[0]
                   && drain_data[TagW-1:0] == q_data[0]);
  s_lookup_cov :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cov == ref_cov);
  s_lookup_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cov[0] |->
                   fwd_data[TagW-1:0] == ref_byte0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_store_buffer_formal
