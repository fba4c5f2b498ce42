// ib_l2_wbb: write-back buffer of the L2 (doc/l2.rst), shared by both banks.
// Function: a bank's decision stage takes an entry for a dirty victim or a maintenance
//   write-back (the line address); the line arrives from the bank's data check one or two
//   cycles later; the entry then requests an AW (INCR burst of one line, AXI ID L2AxiIdWbb +
//   entry) and is freed when the AXI master reports its write finished (B or timeout, all W
//   beats sent). A line that arrives with an uncorrectable error is dropped (the bank reports
//   it). While an entry holds a line, an MSHR read of that line waits (ib_l2_mshr).
// Allocation: as ib_l2_mshr (alternating turn for the last entry); alloc_slot_o names the entry.
module ib_l2_wbb
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg = IbCfgDefault,
    localparam int unsigned W   = L2WbbEntries,
    localparam int unsigned SW  = $clog2(L2WbbEntries)
) (
    // Clock and reset
    input  logic                            clk_i,         // clock
    input  logic                            rst_ni,        // asynchronous reset, active low
    // Allocation by the banks' decision stages
    output logic [L2Banks-1:0]              avail_o,       // an entry may be taken
    input  logic [L2Banks-1:0]              alloc_i,       // take one
    input  logic [L2Banks-1:0][       31:5] alloc_line_i,  // its line
    output logic [L2Banks-1:0][     SW-1:0] alloc_slot_o,  // the entry taken
    // Line data from the banks' data check
    input  logic [L2Banks-1:0]              dvalid_i,      // data of entry dslot_i
    input  logic [L2Banks-1:0][     SW-1:0] dslot_i,
    input  logic [L2Banks-1:0][L2LineW-1:0] dline_i,
    input  logic [L2Banks-1:0]              dbad_i,        // uncorrectable: drop the line
    // Entries toward the MSHRs and the AXI master
    output logic [      W-1:0]              valid_o,       // entry holds a line
    output logic [      W-1:0][       31:5] line_o,
    output logic [      W-1:0][L2LineW-1:0] data_o,
    output logic [      W-1:0]              aw_req_o,      // AW wanted
    input  logic [      W-1:0]              aw_gnt_i,      // AW taken
    input  logic [      W-1:0]              done_i         // write finished: free the entry
);

  if (Cfg.CacheLineBytes != L2LineBytes) begin : g_chk_line
    $error("ib_l2_wbb: CacheLineBytes must be 32");
  end

  localparam int unsigned CntW = $clog2(W + 1);

  logic [      W-1:0]              valid_q;
  logic [      W-1:0]              full_q;  // data arrived
  logic [      W-1:0]              issued_q;
  logic [      W-1:0][       31:5] line_q;
  logic [      W-1:0][L2LineW-1:0] data_q;

  logic [      W-1:0]              pick0;
  logic [      W-1:0]              pick1;
  logic [   CntW-1:0]              nfree;
  logic [L2Banks-1:0][      W-1:0] take;
  logic                            turn_q;

  always_comb begin
    nfree = '0;
    pick0 = '0;
    pick1 = '0;
    for (int unsigned w = 0; w < W; w++) begin
      if (!valid_q[w]) begin
        nfree = nfree + CntW'(1);
        if (pick0 == '0) pick0[w] = 1'b1;
        else if (pick1 == '0) pick1[w] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      avail_o[b] = (nfree >= CntW'(2)) || ((nfree == CntW'(1)) && (turn_q == L2BankW'(b)));
    end
    take[0] = alloc_i[0] ? pick0 : '0;
    take[1] = alloc_i[1] ? (alloc_i[0] ? pick1 : pick0) : '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      alloc_slot_o[b] = '0;
      for (int unsigned w = 0; w < W; w++) begin
        if (take[b][w]) alloc_slot_o[b] = SW'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) turn_q <= 1'b0;
    else turn_q <= ~turn_q;
  end

  for (genvar w = 0; w < W; w++) begin : g_ent
    logic               dwr;  // line data arrive
    logic               dbad;
    logic [L2LineW-1:0] dline;

    always_comb begin
      dwr   = 1'b0;
      dbad  = 1'b0;
      dline = dline_i[0];
      for (int unsigned b = 0; b < L2Banks; b++) begin
        if (dvalid_i[b] && (dslot_i[b] == SW'(w))) begin
          dwr   = 1'b1;
          dbad  = dbad_i[b];
          dline = dline_i[b];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[w]  <= 1'b0;
        full_q[w]   <= 1'b0;
        issued_q[w] <= 1'b0;
      end else if (take[0][w] || take[1][w]) begin
        valid_q[w]  <= 1'b1;
        full_q[w]   <= 1'b0;
        issued_q[w] <= 1'b0;
      end else if (dwr && dbad) begin
        valid_q[w] <= 1'b0;
      end else if (done_i[w]) begin
        valid_q[w] <= 1'b0;
      end else begin
        if (dwr) full_q[w] <= 1'b1;
        if (aw_gnt_i[w]) issued_q[w] <= 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (take[0][w]) line_q[w] <= alloc_line_i[0];
      else if (take[1][w]) line_q[w] <= alloc_line_i[1];
      if (dwr) data_q[w] <= dline;
    end

    assign aw_req_o[w] = valid_q[w] && full_q[w] && !issued_q[w];
  end

  assign valid_o = valid_q;
  assign line_o  = line_q;
  assign data_o  = data_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_alloc_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_i & ~avail_o) == '0)
  else $error("ib_l2_wbb: allocation without an available entry");
  a_done_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_i & ~(valid_q & issued_q)) == '0)
  else $error("ib_l2_wbb: write finished for an entry that was not written");
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (aw_gnt_i & ~aw_req_o) == '0)
  else $error("ib_l2_wbb: AW granted to an entry that did not request");
  for (genvar w = 0; w < W; w++) begin : g_chk
    a_data_to_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (dvalid_i[0] && dslot_i[0] == SW'(w)) ||
                     (dvalid_i[1] && dslot_i[1] == SW'(w)) |-> valid_q[w] && !full_q[w])
    else $error("ib_l2_wbb: data for entry %0d that is free or full", w);
    // One entry per line: a line leaves the L2 again only after a refill that waited for this
    // entry, so two entries never hold the same line.
    for (genvar v = w + 1; v < W; v++) begin : g_pair
      a_one_per_line :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[w] && valid_q[v] && line_q[w] == line_q[v]))
      else $error("ib_l2_wbb: entries %0d and %0d hold the same line", w, v);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_wbb
