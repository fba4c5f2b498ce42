// ib_l2_mshr: the L2's miss status holding registers (doc/l2.rst), shared by both banks.
// Function: an entry is taken by a bank's decision stage for a line read (its transaction-table
//   entry, the critical word's address); it requests an AR (WRAP burst of one line, critical
//   word first, AXI ID L2AxiIdMshr + entry) once no write-back buffer entry holds the line;
//   the R beats of its ID, in any order against other IDs, fill its line buffer; a bus error or
//   a timeout marks the fill in error. A complete fill is delivered to its bank, which frees the
//   entry when it takes the fill.
// Allocation: avail_o[b] says bank b may take an entry this cycle; with one entry left it goes
//   to the bank whose turn it is (alternating each cycle), so two banks never take one entry.
// Latency: AR request the cycle after allocation; fill valid the cycle after the last beat.
module ib_l2_mshr
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg = IbCfgDefault,
    localparam int unsigned M   = Cfg.L2Mshrs,
    localparam int unsigned W   = L2WbbEntries,
    localparam int unsigned Dw  = Cfg.AxiDataWidth
) (
    // Clock and reset
    input  logic                                clk_i,         // clock
    input  logic                                rst_ni,        // asynchronous reset, active low
    // Allocation by the banks' decision stages
    output logic     [L2Banks-1:0]              avail_o,       // an entry may be taken
    input  logic     [L2Banks-1:0]              alloc_i,       // take one
    input  logic     [L2Banks-1:0][       31:0] alloc_addr_i,  // critical word address
    input  logic     [L2Banks-1:0][L2TtabW-1:0] alloc_idx_i,   // transaction-table entry
    // AR requests toward the AXI master
    output logic     [      M-1:0]              ar_req_o,      // AR wanted
    output logic     [      M-1:0][       31:0] ar_addr_o,     // its address (beat aligned)
    input  logic     [      M-1:0]              ar_gnt_i,      // AR taken
    input  logic     [      M-1:0]              quar_i,        // ID quarantined: not allocated
    // Write-back buffer lines: a read of the same line waits
    input  logic     [      W-1:0]              wbb_valid_i,
    input  logic     [      W-1:0][       31:5] wbb_line_i,
    // R beats, routed by ID
    input  logic     [      M-1:0]              r_valid_i,     // a beat for entry m
    input  logic     [       63:0]              r_data_i,      // its data (low Dw bits)
    input  logic                                r_err_i,       // SLVERR or DECERR
    input  logic                                r_last_i,      // RLAST
    input  logic     [      M-1:0]              exp_i,         // the entry's ID expired
    // Fills toward the banks
    output logic     [L2Banks-1:0]              fill_valid_o,
    output l2_fill_t [L2Banks-1:0]              fill_o,
    input  logic     [L2Banks-1:0]              fill_ready_i
);

  localparam int unsigned CntW = $clog2(M + 1);
  localparam int unsigned BeatB = Dw / 8;

  if (M < 1 || M > 8) begin : g_chk_m
    $error("ib_l2_mshr: L2Mshrs must be 1 to 8");
  end
  if (Dw != 32 && Dw != 64) begin : g_chk_dw
    $error("ib_l2_mshr: AxiDataWidth must be 32 or 64");
  end

  logic [      M-1:0]              valid_q;
  logic [      M-1:0]              issued_q;
  logic [      M-1:0]              done_q;
  logic [      M-1:0]              err_q;
  logic [      M-1:0][L2BankW-1:0] bank_q;
  logic [      M-1:0][L2TtabW-1:0] idx_q;
  logic [      M-1:0][       31:0] addr_q;
  logic [      M-1:0][        2:0] cnt_q;  // beats received
  logic [      M-1:0][L2LineW-1:0] buf_q;

  // ---------------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------------
  logic [      M-1:0]              free;
  logic [   CntW-1:0]              nfree;
  logic [      M-1:0]              pick0;  // lowest free entry
  logic [      M-1:0]              pick1;  // next free entry
  logic [L2Banks-1:0][      M-1:0] take;
  logic                            turn_q;

  assign free = ~valid_q & ~quar_i;

  always_comb begin
    nfree = '0;
    pick0 = '0;
    pick1 = '0;
    for (int unsigned m = 0; m < M; m++) begin
      if (free[m]) begin
        nfree = nfree + CntW'(1);
        if (pick0 == '0) pick0[m] = 1'b1;
        else if (pick1 == '0) pick1[m] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      avail_o[b] = (nfree >= CntW'(2)) || ((nfree == CntW'(1)) && (turn_q == L2BankW'(b)));
    end
    take[0] = alloc_i[0] ? pick0 : '0;
    take[1] = alloc_i[1] ? (alloc_i[0] ? pick1 : pick0) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) turn_q <= 1'b0;
    else turn_q <= ~turn_q;
  end

  // ---------------------------------------------------------------------------------------------
  // AR requests: wait while the write-back buffer holds the line
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned m = 0; m < M; m++) begin
      logic wb_hit;
      wb_hit = 1'b0;
      for (int unsigned w = 0; w < W; w++) begin
        if (wbb_valid_i[w] && (wbb_line_i[w] == addr_q[m][31:5])) wb_hit = 1'b1;
      end
      ar_req_o[m]  = valid_q[m] && !issued_q[m] && !wb_hit;
      ar_addr_o[m] = {addr_q[m][31:$clog2(BeatB)], {$clog2(BeatB) {1'b0}}};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Fill delivery: the lowest complete entry of each bank
  // ---------------------------------------------------------------------------------------------
  logic [L2Banks-1:0][M-1:0] dsel;

  always_comb begin
    dsel = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      fill_valid_o[b] = 1'b0;
      fill_o[b]       = '0;
      for (int unsigned m = 0; m < M; m++) begin
        if (done_q[m] && (bank_q[m] == L2BankW'(b)) && !fill_valid_o[b]) begin
          fill_valid_o[b] = 1'b1;
          dsel[b][m]      = 1'b1;
          fill_o[b].idx   = idx_q[m];
          fill_o[b].err   = err_q[m];
          fill_o[b].data  = buf_q[m];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------------
  for (genvar m = 0; m < M; m++) begin : g_ent
    logic       taken0;
    logic       taken1;
    logic       delivered;
    logic [2:0] pos;  // buffer beat written by this R beat

    assign taken0    = take[0][m];
    assign taken1    = take[1][m];
    assign delivered = (dsel[0][m] && fill_ready_i[0]) || (dsel[1][m] && fill_ready_i[1]);
    assign pos       = l2_beat_of(Cfg, addr_q[m][4:0]) + cnt_q[m];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[m]  <= 1'b0;
        issued_q[m] <= 1'b0;
        done_q[m]   <= 1'b0;
        err_q[m]    <= 1'b0;
        cnt_q[m]    <= '0;
      end else if (taken0 || taken1) begin
        valid_q[m]  <= 1'b1;
        issued_q[m] <= 1'b0;
        done_q[m]   <= 1'b0;
        err_q[m]    <= 1'b0;
        cnt_q[m]    <= '0;
      end else if (delivered) begin
        valid_q[m] <= 1'b0;
        done_q[m]  <= 1'b0;
      end else begin
        if (ar_gnt_i[m]) issued_q[m] <= 1'b1;
        if (exp_i[m] && !done_q[m]) begin
          done_q[m] <= 1'b1;
          err_q[m]  <= 1'b1;
        end else if (r_valid_i[m] && !done_q[m]) begin
          cnt_q[m] <= cnt_q[m] + 3'd1;
          if (r_err_i) err_q[m] <= 1'b1;
          if (r_last_i) done_q[m] <= 1'b1;
        end
      end
    end

    // Request fields and line buffer (datapath, with enables).
    always_ff @(posedge clk_i) begin
      if (taken0) begin
        bank_q[m] <= 1'b0;
        idx_q[m]  <= alloc_idx_i[0];
        addr_q[m] <= alloc_addr_i[0];
      end else if (taken1) begin
        bank_q[m] <= 1'b1;
        idx_q[m]  <= alloc_idx_i[1];
        addr_q[m] <= alloc_addr_i[1];
      end
      if (r_valid_i[m] && !done_q[m]) begin
        if (Dw == 64) buf_q[m][64*pos[1:0]+:64] <= r_data_i;
        else buf_q[m][32*pos+:32] <= r_data_i[31:0];
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_alloc_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_i & ~avail_o) == '0)
  else $error("ib_l2_mshr: allocation without an available entry");
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ar_gnt_i & ~ar_req_o) == '0)
  else $error("ib_l2_mshr: AR granted to an entry that did not request");
  a_beat_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (r_valid_i & ~(valid_q & issued_q)) == '0)
  else $error("ib_l2_mshr: R beat for an entry without an outstanding read");
  a_r_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(r_valid_i))
  else $error("ib_l2_mshr: R beat routed to several entries");
  for (genvar m = 0; m < M; m++) begin : g_chk_beats
    // Beats per read: the last beat is the line's last (len + 1 beats).
    a_last_at_line_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     r_valid_i[m] && !done_q[m] |->
                     (r_last_i == (32'(cnt_q[m]) == l2_beats(
        Cfg
    ) - 1)))
    else $error("ib_l2_mshr: entry %0d got RLAST off the line's last beat", m);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_mshr
