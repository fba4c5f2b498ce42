// ib_tcm_err_events: error events of a TCM controller (ib_tcm_ctrl): one detector per bank and
// half, each with its own registered event port (bank * 2 + half), so that no event of a cycle
// is lost. A half checked in this cycle (rd_single_i or rd_double_i) that is not dropped
// (rd_dropped_i) raises an event: its source, kind, class, requester, address and syndrome.
// Latency: the events of the halves checked in t (read in t-1) show on err_valid_o and err_o in
// t+1; err_o holds the last event of its port.
// Handshakes: none (err_valid_o is a one-cycle pulse per event, never stalled).
// Specification: chapter "TCM controller and AXI4 slave port", Error events.
module ib_tcm_err_events
  import ib_pkg::*;
#(
    parameter  logic        [31:0] BaseAddr   = 32'h0,
    parameter  int unsigned        Rows       = 512,
    parameter  ib_err_src_e        ErrSrc     = ESRC_DTCM,
    // Core port A carries instruction fetches (ITCM): its uncorrectable errors are latent
    parameter  bit                 CoreAFetch = 1'b0,
    localparam int unsigned        NumBanks   = ib_tcm_pkg::TcmNumBanks,
    localparam int unsigned        RowW       = $clog2(Rows),
    localparam int unsigned        NumCand    = IbErrTcmDets
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Check of each bank's read of the last cycle (from the banks)
    input logic [NumBanks-1:0][1:0] rd_single_i,  // corrected error per half
    input logic [NumBanks-1:0][1:0] rd_double_i,  // uncorrectable error per half
    input logic [NumBanks-1:0][1:0][IbSyndW-1:0] rd_synd_i,  // syndrome per half
    input logic [NumBanks-1:0] rd_rmw_i,  // the check is the merge of a read-modify-write
    input logic [NumBanks-1:0] rd_dropped_i,  // the read is dropped: no event
    // The access of each bank in the last cycle
    input ib_err_req_e who_i[NumBanks],  // its requester
    input logic [NumBanks-1:0][RowW-1:0] row_i,  // its row
    // Error events toward the fault collector, one port per bank and half (bank * 2 + half)
    output logic [NumCand-1:0] err_valid_o,  // an event (registered)
    output ib_err_event_t [NumCand-1:0] err_o  // source, class, requester, address
);

  localparam int unsigned BankBit = 3;  // address bit that selects the bank (2:0 the byte)
  localparam int unsigned RowLsb = BankBit + 1;  // lowest row address bit

  if (NumCand != NumBanks * 2) begin : g_det_err
    $error("ib_tcm_err_events: one error event port per bank and half");
  end

  logic          [NumCand-1:0] cand_valid;
  ib_err_event_t [NumCand-1:0] cand;
  logic          [NumCand-1:0] err_valid_q;
  ib_err_event_t [NumCand-1:0] err_q;

  // Byte address of a half: the access lies in the window (a read outside it, of the data port,
  // reports no event), so its upper bits are the base's.
  function automatic logic [31:0] ev_addr(logic [RowW-1:0] row, logic bank, logic half);
    logic [31:0] a;
    a               = BaseAddr;
    a[RowLsb+:RowW] = row;
    a[BankBit]      = bank;
    a[BankBit-1:0]  = {half, 2'b00};
    return a;
  endfunction

  // Class of an uncorrectable error: reported to software only for core and AXI reads and for
  // AXI merges (SLVERR); otherwise data is lost.
  function automatic ib_err_class_e double_class(ib_err_req_e who, logic rmw);
    if (CoreAFetch && who == EREQ_CORE_A) return ECLS_LATENT;
    if (who == EREQ_AXI) return ECLS_UNCORRECTED;
    if ((who == EREQ_CORE_A || who == EREQ_CORE_B) && !rmw) return ECLS_UNCORRECTED;
    return ECLS_FATAL;
  endfunction

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        cand_valid[2*b+h] = (rd_single_i[b][h] || rd_double_i[b][h]) && !rd_dropped_i[b];
        cand[2*b+h].src = ErrSrc;
        cand[2*b+h].kind = rd_double_i[b][h] ? EKIND_ECC_DOUBLE : EKIND_ECC_SINGLE;
        cand[2*b+h].cls = rd_double_i[b][h] ? double_class(who_i[b], rd_rmw_i[b]) : ECLS_CORRECTED;
        cand[2*b+h].requester = who_i[b];
        cand[2*b+h].addr = ev_addr(row_i[b], 1'(b), 1'(h));
        cand[2*b+h].syndrome = rd_synd_i[b][h];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= '0;
    end else begin
      err_valid_q <= cand_valid;
    end
  end

  for (genvar c = 0; c < NumCand; c++) begin : g_err
    always_ff @(posedge clk_i) begin
      if (cand_valid[c]) begin
        err_q[c] <= cand[c];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The decoder flags a half as corrected or uncorrectable, never both, and only with a
  // nonzero syndrome; an event therefore carries a nonzero syndrome.
  for (genvar c = 0; c < NumCand; c++) begin : g_sva_ev
    a_single_or_double :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(rd_single_i[c/2][c%2] && rd_double_i[c/2][c%2]))
    else $error("ib_tcm_err_events: half %0d both corrected and uncorrectable", c);
    a_event_syndrome :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     err_valid_q[c] |-> (err_q[c].syndrome != '0))
    else $error("ib_tcm_err_events: event on port %0d with a zero syndrome", c);
    a_event_addr_in_tcm :
    assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_q[c] |-> ib_in_tcm(
        err_q[c].addr, BaseAddr, Rows * 16
    ))
    else $error("ib_tcm_err_events: event on port %0d outside the TCM window", c);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_err_events
