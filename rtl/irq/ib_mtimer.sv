// ib_mtimer: machine timer and software interrupt (page LPAGE_TIMER of the core-local block).
// Function: 64-bit mtime incremented every PRESCALE + 1 core cycles (16-bit prescale counter),
//   64-bit mtimecmp, MTIP = mtime >= mtimecmp, MSIP register. Either 32-bit half of mtime and
//   mtimecmp is written by software; a write to mtime replaces the increment of that cycle.
// Latency: mtip_o is registered from the registered mtime and mtimecmp (one edge after them);
//   mtime_o is the register. Page reads are combinational from registers.
// Handshakes: reg_valid_i is a one-cycle access answered in the same cycle (reg_rsp_o).
module ib_mtimer
  import ib_pkg::*;
  import ib_irq_ctrl_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     reg_req_t = ib_reg_req_t,
    parameter type     reg_rsp_t = ib_reg_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Register page
    input  logic            reg_valid_i,
    input  reg_req_t        reg_req_i,
    output reg_rsp_t        reg_rsp_o,
    // To the core
    output logic     [63:0] mtime_o,
    output logic            mtip_o,
    output logic            msip_o
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_mtimer: IrqSources must be at least 1");
  end

  logic [               63:0] mtime_q;
  logic [               63:0] mtimecmp_q;
  logic [TmrPrescaleBits-1:0] prescale_q;
  logic [TmrPrescaleBits-1:0] presc_cnt_q;
  logic                       msip_q;
  logic                       mtip_q;

  // ---------------------------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------------------------
  logic [               31:0] wmask;
  logic                       wr;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.be[b]}};
    end
  end
  assign wr = reg_valid_i && reg_req_i.we;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] m);
    return (old & ~m) | (wdata & m);
  endfunction

  logic wr_mtime_lo;
  logic wr_mtime_hi;
  logic wr_cmp_lo;
  logic wr_cmp_hi;
  logic wr_msip;
  logic wr_presc;

  assign wr_mtime_lo = wr && (reg_req_i.offset == TMR_MTIME);
  assign wr_mtime_hi = wr && (reg_req_i.offset == TMR_MTIMEH);
  assign wr_cmp_lo   = wr && (reg_req_i.offset == TMR_MTIMECMP);
  assign wr_cmp_hi   = wr && (reg_req_i.offset == TMR_MTIMECMPH);
  assign wr_msip     = wr && (reg_req_i.offset == TMR_MSIP) && reg_req_i.be[0];
  assign wr_presc    = wr && (reg_req_i.offset == TMR_PRESCALE);

  // ---------------------------------------------------------------------------------------------
  // Prescaler and mtime
  // ---------------------------------------------------------------------------------------------
  logic                       tick;
  logic [TmrPrescaleBits-1:0] presc_cnt_d;
  logic [               63:0] mtime_inc;
  logic [               63:0] mtime_d;

  assign tick        = presc_cnt_q == prescale_q;
  assign presc_cnt_d = tick ? '0 : presc_cnt_q + TmrPrescaleBits'(1);
  assign mtime_inc   = tick ? mtime_q + 64'd1 : mtime_q;

  always_comb begin
    mtime_d = mtime_inc;
    if (wr_mtime_lo) begin
      mtime_d = {mtime_q[63:32], merge(mtime_q[31:0], reg_req_i.wdata, wmask)};
    end else if (wr_mtime_hi) begin
      mtime_d = {merge(mtime_q[63:32], reg_req_i.wdata, wmask), mtime_q[31:0]};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // mtimecmp, MSIP, PRESCALE
  // ---------------------------------------------------------------------------------------------
  logic [               63:0] mtimecmp_d;
  logic [TmrPrescaleBits-1:0] prescale_d;

  always_comb begin
    mtimecmp_d = mtimecmp_q;
    if (wr_cmp_lo) begin
      mtimecmp_d[31:0] = merge(mtimecmp_q[31:0], reg_req_i.wdata, wmask);
    end
    if (wr_cmp_hi) begin
      mtimecmp_d[63:32] = merge(mtimecmp_q[63:32], reg_req_i.wdata, wmask);
    end
  end

  assign prescale_d = wr_presc ? TmrPrescaleBits'(merge(
      32'(prescale_q), reg_req_i.wdata, wmask
  )) : prescale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtime_q     <= '0;
      mtimecmp_q  <= '1;
      prescale_q  <= '0;
      presc_cnt_q <= '0;
      msip_q      <= 1'b0;
      mtip_q      <= 1'b0;
    end else begin
      mtime_q     <= mtime_d;
      mtimecmp_q  <= mtimecmp_d;
      prescale_q  <= prescale_d;
      // A new prescale value restarts the count, so the next tick is PRESCALE + 1 cycles away.
      presc_cnt_q <= wr_presc ? '0 : presc_cnt_d;
      msip_q      <= wr_msip ? reg_req_i.wdata[0] : msip_q;
      mtip_q      <= mtime_q >= mtimecmp_q;
    end
  end

  assign mtime_o = mtime_q;
  assign mtip_o  = mtip_q;
  assign msip_o  = msip_q;

  // ---------------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    reg_rsp_o = '0;
    unique case (reg_req_i.offset)
      TMR_MTIME:     reg_rsp_o.rdata = mtime_q[31:0];
      TMR_MTIMEH:    reg_rsp_o.rdata = mtime_q[63:32];
      TMR_MTIMECMP:  reg_rsp_o.rdata = mtimecmp_q[31:0];
      TMR_MTIMECMPH: reg_rsp_o.rdata = mtimecmp_q[63:32];
      TMR_MSIP:      reg_rsp_o.rdata = {31'd0, msip_q};
      TMR_PRESCALE:  reg_rsp_o.rdata = 32'(prescale_q);
      default:       reg_rsp_o.err = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // mtime never goes backwards unless software writes it.
  a_mtime_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      wr_mtime_lo || wr_mtime_hi
  ) |-> mtime_q >= $past(
      mtime_q
  ));
  a_prescale_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      wr_presc
  ) |-> presc_cnt_q <= prescale_q);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({mtip_q, msip_q}));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_mtimer
