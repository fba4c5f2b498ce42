// ib_store_buffer: store buffer of the load-store unit (Cfg.SbEntries entries of flops).
// Function: holds stores from ME until they drain, in program order. Entry 0 is the oldest; a
//   drain shifts the entries down, a push writes behind the youngest. Entries are speculative
//   when pushed, committed by commit_i (oldest speculative first) and freed by flush_i if not
//   committed. The oldest committed entry is presented on the drain port. A forwarding lookup
//   gives, per byte of a 64-bit word, the data of the youngest entry that writes it.
// Timing: the drain grant comes late in the cycle (the TCM bank arbitration), so it only sets
//   one flop (leave_q); the shift of a granted entry happens at the end of the next cycle, in
//   which the port already presents the entry behind it and the counts leave it out. The granted
//   entry stays visible to the lookup until it has left (its data is also in the TCM then).
// Latency: a pushed entry is visible to the lookup and counted in the next cycle; a committed
//   entry can drain from the next cycle; drain_valid_o and the request come from flops through
//   one multiplexer selected by leave_q; leave_o (registered) is the cycle the granted entry
//   leaves, with its address and byte enables.
// Handshakes: drain valid/gnt (the entry is gone from the port from the next cycle); push only
//   when not full.
module ib_store_buffer
  import ib_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter  ib_cfg_t     Cfg = IbCfgDefault,
    localparam int unsigned N   = Cfg.SbEntries
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // New speculative entry (a store leaving ME)
    input  logic                 push_i,
    input  logic [WordAddrW-1:0] push_addr_i,
    input  logic [          7:0] push_be_i,
    input  logic [         63:0] push_data_i,
    // Commit (the store in WB commits) and flush of speculative entries
    input  logic                 commit_i,
    input  logic                 flush_i,
    // Forwarding lookup of one 64-bit word
    input  logic [WordAddrW-1:0] lookup_addr_i,
    output logic [          7:0] lookup_cov_o,   // byte written by some valid entry
    output logic [         63:0] lookup_data_o,  // youngest such entry's byte
    // Drain port (valid/gnt)
    output logic                 drain_valid_o,
    output logic [WordAddrW-1:0] drain_addr_o,
    output logic [          7:0] drain_be_o,
    output logic [         63:0] drain_data_o,
    input  logic                 drain_gnt_i,
    // The entry granted in the last cycle leaves the buffer in this cycle (registered)
    output logic                 leave_o,
    output logic [WordAddrW-1:0] leave_addr_o,
    output logic [          7:0] leave_be_o,
    // Status
    output logic                 full_o,
    output logic                 empty_o
);

  if (N < 1 || N > 8) begin : g_chk_entries
    $error("ib_store_buffer: SbEntries must be 1 to 8");
  end

  // Control state (reset) and entry payload (enabled, no reset).
  logic [N-1:0]                valid_q;
  logic [N-1:0]                com_q;
  logic [N-1:0][WordAddrW-1:0] addr_q;
  logic [N-1:0][          7:0] be_q;
  logic [N-1:0][         63:0] data_q;

  logic                        leave_q;  // entry 0 was granted in the last cycle: it leaves now
  logic                        gnt_take;  // the presented entry is granted in this cycle
  logic [N-1:0]                valid_v;  // entries after the leaving one has gone (view)
  logic [N-1:0]                com_v;
  logic [N-1:0]                spec;
  logic [N-1:0]                first_spec;
  logic [N-1:0]                com_c;
  logic [N-1:0]                valid_f;
  logic [N-1:0]                push_at;
  logic [N-1:0]                valid_d;
  logic [N-1:0]                com_d;
  logic [N-1:0]                match;

  // The view: every count, the commit, the flush and the drain port look at the entries as they
  // are once the leaving entry has gone; the payload registers shift at the end of the cycle.
  assign valid_v  = leave_q ? (valid_q >> 1) : valid_q;
  assign com_v    = leave_q ? (com_q >> 1) : com_q;
  assign gnt_take = drain_valid_o && drain_gnt_i;

  // Commit marks the oldest speculative entry; a flush then frees the speculative entries.
  always_comb begin
    spec       = valid_v & ~com_v;
    first_spec = spec & ~(spec - N'(1));
    com_c      = commit_i ? (com_v | first_spec) : com_v;
    valid_f    = flush_i ? (valid_v & com_c) : valid_v;
  end

  // A push writes the first free entry of the view.
  always_comb begin
    push_at = '0;
    if (push_i) push_at = ~valid_f & (valid_f + N'(1));
    valid_d = valid_f | push_at;
    com_d   = com_c;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      com_q   <= '0;
      leave_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      com_q   <= com_d;
      leave_q <= gnt_take;
    end
  end

  // Entry payload: written by a push, else shifted from the next younger entry by a drain.
  for (genvar i = 0; i < N; i++) begin : g_entry
    if (i + 1 < N) begin : g_shift
      always_ff @(posedge clk_i) begin
        if (push_at[i]) begin
          addr_q[i] <= push_addr_i;
          be_q[i]   <= push_be_i;
          data_q[i] <= push_data_i;
        end else if (leave_q) begin
          addr_q[i] <= addr_q[i+1];
          be_q[i]   <= be_q[i+1];
          data_q[i] <= data_q[i+1];
        end
      end
    end else begin : g_last
      always_ff @(posedge clk_i) begin
        if (push_at[i]) begin
          addr_q[i] <= push_addr_i;
          be_q[i]   <= push_be_i;
          data_q[i] <= push_data_i;
        end
      end
    end
  end

  // Forwarding: parallel compare of every entry, then per byte the youngest hit (highest index).
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      match[i] = valid_q[i] && (addr_q[i] == lookup_addr_i);
    end
  end

  always_comb begin
    lookup_cov_o  = '0;
    lookup_data_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      for (int unsigned b = 0; b < 8; b++) begin
        if (match[i] && be_q[i][b]) begin
          lookup_cov_o[b]       = 1'b1;
          lookup_data_o[8*b+:8] = data_q[i][8*b+:8];
        end
      end
    end
  end

  // The drain port presents the oldest entry of the view: entry 1 while entry 0 leaves.
  assign drain_valid_o = valid_v[0] && com_v[0];
  if (N > 1) begin : g_drain_sel
    assign drain_addr_o = leave_q ? addr_q[1] : addr_q[0];
    assign drain_be_o   = leave_q ? be_q[1] : be_q[0];
    assign drain_data_o = leave_q ? data_q[1] : data_q[0];
  end else begin : g_drain_one
    assign drain_addr_o = addr_q[0];
    assign drain_be_o   = be_q[0];
    assign drain_data_o = data_q[0];
  end
  assign leave_o      = leave_q;
  assign leave_addr_o = addr_q[0];
  assign leave_be_o   = be_q[0];
  assign full_o       = valid_v[N-1];
  assign empty_o      = !valid_v[0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Sequence numbers of the entries (simulation only), to check that entries drain in the order
  // they were pushed.
  int unsigned seq_q                                                [N];
  int unsigned push_seq_q;
  int unsigned next_drain_min_q;
  int unsigned drain_seq;  // sequence number of the presented entry

  if (N > 1) begin : g_sva_seq_sel
    assign drain_seq = leave_q ? seq_q[1] : seq_q[0];
  end else begin : g_sva_seq_one
    assign drain_seq = seq_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q       <= 0;
      next_drain_min_q <= 0;
    end else begin
      if (push_i) push_seq_q <= push_seq_q + 1;
      if (gnt_take) next_drain_min_q <= drain_seq + 1;
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_seq
    if (i + 1 < N) begin : g_shift
      always_ff @(posedge clk_i) begin
        if (push_at[i]) seq_q[i] <= push_seq_q;
        else if (leave_q) seq_q[i] <= seq_q[i+1];
      end
    end else begin : g_last
      always_ff @(posedge clk_i) begin
        if (push_at[i]) seq_q[i] <= push_seq_q;
      end
    end
  end

  // The buffer never overflows: a push only when an entry is free.
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  // A push never coincides with a flush (the pushing store is younger than the flush).
  a_no_push_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !flush_i);
  // Valid and committed entries are contiguous from entry 0; committed implies valid.
  a_valid_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & (valid_q + N'(1))) == '0);
  a_com_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (com_q & (com_q + N'(1))) == '0);
  a_com_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (com_q & ~valid_q) == '0);
  // Only committed entries drain; the leaving entry was committed.
  a_drain_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid_o |-> com_v[0] && valid_v[0]);
  a_leave_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leave_q |-> com_q[0] && valid_q[0]);
  // A commit needs a speculative entry.
  a_commit_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> |spec);
  // Entries drain in push order.
  a_drain_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_take |-> drain_seq >= next_drain_min_q);
  // The drain request is stable while it waits for the grant (no other entry overtakes it).
  a_drain_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_valid_o && !drain_gnt_i |=> drain_valid_o && $stable(
      {drain_addr_o, drain_be_o, drain_data_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_store_buffer
