// ib_trace_regs: trace registers, reached from two ports: the debug unit's register block (APB
//   debug port, through its crossing) and the core-local page LPAGE_TRACE (self-hosted trace).
// Function: decodes the 16-word block of both ports, answers reads, performs writes (a write
//   needs all four byte enables; the APB write wins over a core-local write in the same cycle),
//   drives the configuration to the encoder as levels and FLUSH, CLEAR and the read-address
//   controls as one-cycle pulses. The debug port answers an error for an unmapped offset or a
//   write to a read-only register; the core-local port for an unmapped offset only (read-only
//   writes are ignored there, as in every core-local page).
// Latency: both answers are combinational in the cycle of the access; writes take effect at
//   the next edge.
// Handshakes: dbg_valid_i and loc_valid_i are one-cycle accesses, answered in the same cycle.
module ib_trace_regs
  import ib_pkg::*;
  import ib_trace_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         reg_req_t = ib_reg_req_t,
    parameter  type         reg_rsp_t = ib_reg_rsp_t,
    localparam int unsigned Words     = Cfg.TraceBufBytes / 4,
    localparam int unsigned AddrW     = $clog2(Words)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,         // debug reset
    // Debug register block (APB)
    input  logic                      dbg_valid_i,
    input  reg_req_t                  dbg_req_i,
    output reg_rsp_t                  dbg_rsp_o,
    // Core-local page
    input  logic                      loc_valid_i,
    input  reg_req_t                  loc_req_i,
    output reg_rsp_t                  loc_rsp_o,
    // Encoder configuration and commands
    output ib_trace_cfg_t             cfg_o,
    output logic                      flush_o,
    output logic                      clear_o,
    // Buffer read port
    output logic                      raddr_we_o,
    output logic          [AddrW-1:0] raddr_wdata_o,
    output logic                      raddr_inc_o,
    input  logic          [AddrW-1:0] raddr_i,
    input  logic          [     31:0] rdata_i,
    // Status
    input  logic          [AddrW-1:0] wptr_i,
    input  logic                      started_i,
    input  logic                      wrap_i,
    input  logic                      stopped_i,
    input  logic                      ovf_set_i,      // an OVERFLOW packet was written
    input  logic                      busy_i,
    input  logic                      open_i
);

  localparam int unsigned NRegs = 12;
  localparam int unsigned IdxW = 4;

  // Word index of a mapped offset, or NRegs for an unmapped one.
  function automatic logic [IdxW-1:0] reg_index(logic [IbLocalPageLog2-1:0] offset);
    if ((offset[IbLocalPageLog2-1:TrOffW] != '0) || (offset[1:0] != 2'b00)
        || (offset[TrOffW-1:2] >= IdxW'(NRegs))) begin
      return IdxW'(NRegs);
    end
    return offset[TrOffW-1:2];
  endfunction

  function automatic logic reg_ro(logic [IdxW-1:0] idx);
    return (idx == TrOffStatus[TrOffW-1:2]) || (idx == TrOffWptr[TrOffW-1:2])
        || (idx == TrOffRdata[TrOffW-1:2]) || (idx == TrOffRdataInc[TrOffW-1:2])
        || (idx == TrOffInfo[TrOffW-1:2]);
  endfunction

  logic [IdxW-1:0] dbg_idx;
  logic [IdxW-1:0] loc_idx;
  logic            dbg_wr;
  logic            loc_wr;
  logic [    31:0] rd_word [NRegs+1];

  assign dbg_idx = reg_index(dbg_req_i.offset);
  assign loc_idx = reg_index(loc_req_i.offset);
  assign dbg_wr  = dbg_valid_i && dbg_req_i.we && (dbg_req_i.be == 4'hf)
                && (dbg_idx != IdxW'(NRegs)) && !reg_ro(
      dbg_idx
  );
  assign loc_wr  = loc_valid_i && loc_req_i.we && (loc_req_i.be == 4'hf)
                && (loc_idx != IdxW'(NRegs)) && !reg_ro(
      loc_idx
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  ib_trace_cfg_t                   cfg_q;
  logic                            ovf_q;

  // Write of word i by either port; the APB write wins over a core-local write of the same word.
  logic          [NRegs-1:0]       wr_en;
  logic          [NRegs-1:0][31:0] wr_data;

  for (genvar i = 0; i < NRegs; i++) begin : g_wr
    logic by_dbg;
    logic by_loc;
    assign by_dbg     = dbg_wr && (dbg_idx == IdxW'(i));
    assign by_loc     = loc_wr && (loc_idx == IdxW'(i));
    assign wr_en[i]   = by_dbg || by_loc;
    assign wr_data[i] = by_dbg ? dbg_req_i.wdata : loc_req_i.wdata;
  end

  localparam int unsigned ICtrl = int'(TrOffCtrl[TrOffW-1:2]);
  localparam int unsigned ISync = int'(TrOffSync[TrOffW-1:2]);
  localparam int unsigned IR0Lo = int'(TrOffR0Lo[TrOffW-1:2]);
  localparam int unsigned IR0Hi = int'(TrOffR0Hi[TrOffW-1:2]);
  localparam int unsigned IR1Lo = int'(TrOffR1Lo[TrOffW-1:2]);
  localparam int unsigned IR1Hi = int'(TrOffR1Hi[TrOffW-1:2]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.en             <= 1'b0;
      cfg_q.stop_when_full <= 1'b0;
      cfg_q.trig_start     <= 1'b0;
      cfg_q.priv_m         <= 1'b1;
      cfg_q.priv_u         <= 1'b1;
      cfg_q.range_mode     <= '0;
    end else if (wr_en[ICtrl]) begin
      cfg_q.en             <= wr_data[ICtrl][TrCtrlEn];
      cfg_q.stop_when_full <= wr_data[ICtrl][TrCtrlMode];
      cfg_q.trig_start     <= wr_data[ICtrl][TrCtrlTrigStart];
      cfg_q.priv_m         <= wr_data[ICtrl][TrCtrlPrivM];
      cfg_q.priv_u         <= wr_data[ICtrl][TrCtrlPrivU];
      cfg_q.range_mode[0]  <= ib_trace_range_e'(wr_data[ICtrl][TrCtrlR0ModeLsb+:2]);
      cfg_q.range_mode[1]  <= ib_trace_range_e'(wr_data[ICtrl][TrCtrlR1ModeLsb+:2]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.sync_period <= TrSyncPeriodReset;
    end else if (wr_en[ISync]) begin
      cfg_q.sync_period <= wr_data[ISync][15:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.range_lo <= '0;
      cfg_q.range_hi <= '0;
    end else begin
      if (wr_en[IR0Lo]) cfg_q.range_lo[0] <= {wr_data[IR0Lo][31:1], 1'b0};
      if (wr_en[IR0Hi]) cfg_q.range_hi[0] <= {wr_data[IR0Hi][31:1], 1'b0};
      if (wr_en[IR1Lo]) cfg_q.range_lo[1] <= {wr_data[IR1Lo][31:1], 1'b0};
      if (wr_en[IR1Hi]) cfg_q.range_hi[1] <= {wr_data[IR1Hi][31:1], 1'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_q <= 1'b0;
    end else if (clear_o) begin
      ovf_q <= 1'b0;
    end else if (ovf_set_i) begin
      ovf_q <= 1'b1;
    end
  end

  assign cfg_o = cfg_q;

  // Commands: FLUSH and CLEAR of either port's TRCTRL write. CLEAR only while disabled and idle.
  logic dbg_ctrl_wr;
  logic loc_ctrl_wr;
  assign dbg_ctrl_wr = dbg_wr && (dbg_idx == TrOffCtrl[TrOffW-1:2]);
  assign loc_ctrl_wr = loc_wr && (loc_idx == TrOffCtrl[TrOffW-1:2]);
  assign flush_o = (dbg_ctrl_wr && dbg_req_i.wdata[TrCtrlFlush])
                || (loc_ctrl_wr && loc_req_i.wdata[TrCtrlFlush]);
  assign clear_o = !cfg_q.en && !busy_i
                && ((dbg_ctrl_wr && dbg_req_i.wdata[TrCtrlClear])
                 || (loc_ctrl_wr && loc_req_i.wdata[TrCtrlClear]));

  // Read address: a TRRADDR write (APB first) or a TRRDATAI read of either port.
  always_comb begin
    raddr_we_o    = 1'b0;
    raddr_wdata_o = '0;
    if (dbg_wr && (dbg_idx == TrOffRaddr[TrOffW-1:2])) begin
      raddr_we_o    = 1'b1;
      raddr_wdata_o = dbg_req_i.wdata[AddrW-1:0];
    end else if (loc_wr && (loc_idx == TrOffRaddr[TrOffW-1:2])) begin
      raddr_we_o    = 1'b1;
      raddr_wdata_o = loc_req_i.wdata[AddrW-1:0];
    end
  end

  assign raddr_inc_o = (dbg_valid_i && !dbg_req_i.we && (dbg_idx == TrOffRdataInc[TrOffW-1:2]))
                    || (loc_valid_i && !loc_req_i.we && (loc_idx == TrOffRdataInc[TrOffW-1:2]));

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i <= NRegs; i++) rd_word[i] = '0;
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlEn]           = cfg_q.en;
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlMode]         = cfg_q.stop_when_full;
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlTrigStart]    = cfg_q.trig_start;
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlPrivM]        = cfg_q.priv_m;
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlPrivU]        = cfg_q.priv_u;
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlR0ModeLsb+:2] = cfg_q.range_mode[0];
    rd_word[TrOffCtrl[TrOffW-1:2]][TrCtrlR1ModeLsb+:2] = cfg_q.range_mode[1];
    rd_word[TrOffStatus[TrOffW-1:2]][TrStsStarted]     = started_i;
    rd_word[TrOffStatus[TrOffW-1:2]][TrStsWrap]        = wrap_i;
    rd_word[TrOffStatus[TrOffW-1:2]][TrStsStopped]     = stopped_i;
    rd_word[TrOffStatus[TrOffW-1:2]][TrStsOvf]         = ovf_q;
    rd_word[TrOffStatus[TrOffW-1:2]][TrStsBusy]        = busy_i;
    rd_word[TrOffStatus[TrOffW-1:2]][TrStsOpen]        = open_i;
    rd_word[TrOffWptr[TrOffW-1:2]][AddrW-1:0]          = wptr_i;
    rd_word[TrOffRaddr[TrOffW-1:2]][AddrW-1:0]         = raddr_i;
    rd_word[TrOffRdata[TrOffW-1:2]]                    = rdata_i;
    rd_word[TrOffRdataInc[TrOffW-1:2]]                 = rdata_i;
    rd_word[TrOffSync[TrOffW-1:2]][15:0]               = cfg_q.sync_period;
    rd_word[TrOffInfo[TrOffW-1:2]][15:0]               = 16'(Words);
    rd_word[TrOffInfo[TrOffW-1:2]][23:16]              = TrFormatVersion;
    rd_word[TrOffR0Lo[TrOffW-1:2]]                     = cfg_q.range_lo[0];
    rd_word[TrOffR0Hi[TrOffW-1:2]]                     = cfg_q.range_hi[0];
    rd_word[TrOffR1Lo[TrOffW-1:2]]                     = cfg_q.range_lo[1];
    rd_word[TrOffR1Hi[TrOffW-1:2]]                     = cfg_q.range_hi[1];
  end

  always_comb begin
    dbg_rsp_o       = '0;
    dbg_rsp_o.err   = (dbg_idx == IdxW'(NRegs)) || (dbg_req_i.we && reg_ro(dbg_idx));
    dbg_rsp_o.rdata = dbg_req_i.we ? '0 : rd_word[dbg_idx];
    loc_rsp_o       = '0;
    loc_rsp_o.err   = (loc_idx == IdxW'(NRegs));
    loc_rsp_o.rdata = loc_req_i.we ? '0 : rd_word[loc_idx];
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |-> !cfg_q.en && !busy_i);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dbg_valid_i, loc_valid_i, cfg_q.en, flush_o, clear_o, raddr_inc_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_trace_regs
