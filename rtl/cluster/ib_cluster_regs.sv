// ib_cluster_regs: the cluster register block (doc/cluster.rst, cluster page 0x000 to 0x7FC).
// Function: the shared machine timer (mtime with its prescaler) with mtimecmp and MSIP per core,
//   the halt group (a member entering debug mode requests a halt of the other members), the L2's
//   control (enable, maintenance operation by address or whole), its error injection and event
//   counters, and the core that takes the cluster fault collector's NMI. Two access ports, one
//   per core, both answered in the cycle of their access; when both write one register in a
//   cycle, core 1's bytes are written over core 0's.
// Latency: mtip_o and halt_req_o are registered (one edge after the registers they follow);
//   l2_op_valid_o is a register set by the L2OP write and held until l2_op_ready_i. Reads are
//   combinational from registers.
// Handshakes: reg_valid_i[c] is a one-cycle access answered in the same cycle (reg_rsp_o[c]);
//   the L2 operation valid/ready; injection arms held until the L2's done pulse.
module ib_cluster_regs
  import ib_pkg::*;
  import ib_cluster_pkg::*;
  import ib_l2_pkg::l2_op_e;
  import ib_l2_pkg::l2_inject_t;
  import ib_l2_pkg::l2_inject_ack_t;
  import ib_l2_pkg::l2_perf_t;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         reg_req_t = ib_reg_req_t,
    parameter  type         reg_rsp_t = ib_reg_rsp_t,
    localparam int unsigned NC        = ClCores
) (
    // Core clock, cluster reset and debug reset (the halt-group register)
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    rst_dbg_ni,
    // Register accesses of core c (offsets of the register block)
    input  logic           [NC-1:0] reg_valid_i,
    input  reg_req_t       [NC-1:0] reg_req_i,
    output reg_rsp_t       [NC-1:0] reg_rsp_o,
    // Machine timer and software interrupts of the cores
    output logic           [  63:0] mtime_o,
    output logic           [NC-1:0] mtip_o,
    output logic           [NC-1:0] msip_o,
    // Halt groups: debug-mode state of the cores, halt requests to them
    input  logic           [NC-1:0] halted_i,
    output logic           [NC-1:0] halt_req_o,
    // L2 control
    output logic                    l2_en_o,
    output logic                    l2_op_valid_o,
    input  logic                    l2_op_ready_i,
    output l2_op_e                  l2_op_o,
    output logic                    l2_op_all_o,
    output logic           [  31:0] l2_op_addr_o,
    input  logic                    l2_busy_i,
    // L2 error injection
    output l2_inject_t              l2_inj_o,
    input  l2_inject_ack_t          l2_inj_ack_i,
    // L2 event pulses
    input  l2_perf_t                l2_perf_i,
    // Core that takes the cluster fault collector's NMI
    output logic                    nmi_core_o
);

  localparam int unsigned OffW = IbLocalPageLog2;
  localparam int unsigned MaskHiW = IbEccWordW - 32;  // flip mask bits 38:32

  if (NC != 2) begin : g_chk_nc
    $error("ib_cluster_regs: two cores");
  end

  // ---------------------------------------------------------------------------------------------
  // Write decode, per port
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0]           wr;
  logic [NC-1:0][    31:0] wmask;
  logic [NC-1:0][OffW-1:0] off;
  logic [NC-1:0][    31:0] wdata;

  for (genvar p = 0; p < NC; p++) begin : g_wdec
    assign wr[p]    = reg_valid_i[p] && reg_req_i[p].we;
    assign off[p]   = reg_req_i[p].offset;
    assign wdata[p] = reg_req_i[p].wdata;
    for (genvar b = 0; b < 4; b++) begin : g_be
      assign wmask[p][8*b+:8] = {8{reg_req_i[p].be[b]}};
    end
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wd, logic [31:0] m);
    return (old & ~m) | (wd & m);
  endfunction

  // The word at offset o after this cycle's writes of both ports (core 1's bytes last).
  function automatic logic [31:0] wr_word(logic [31:0] old, logic [OffW-1:0] o, logic [NC-1:0] w,
                                          logic [NC-1:0][OffW-1:0] offs, logic [NC-1:0][31:0] wd,
                                          logic [NC-1:0][31:0] m);
    logic [31:0] v;
    v = old;
    for (int unsigned p = 0; p < NC; p++) begin
      if (w[p] && (offs[p] == o)) v = merge(v, wd[p], m[p]);
    end
    return v;
  endfunction

  // Bit 0 of the word at offset o after this cycle's writes (one-bit registers).
  function automatic logic wr_bit0(logic old, logic [OffW-1:0] o, logic [NC-1:0] w,
                                   logic [NC-1:0][OffW-1:0] offs, logic [NC-1:0][31:0] wd,
                                   logic [NC-1:0][31:0] m);
    logic v;
    v = old;
    for (int unsigned p = 0; p < NC; p++) begin
      if (w[p] && (offs[p] == o) && m[p][0]) v = wd[p][0];
    end
    return v;
  endfunction

  // A write of offset o by either port whose byte 0 is enabled, and the bits it writes there
  // (core 1's over core 0's): for registers whose write is an action.
  logic [NC-1:0] wr_l2op;
  logic [NC-1:0] wr_inj;
  logic [NC-1:0] wr_cnt;
  logic [NC-1:0] wr_sts;

  for (genvar p = 0; p < NC; p++) begin : g_act
    assign wr_l2op[p] = wr[p] && (off[p] == CL_L2OP) && reg_req_i[p].be[0];
    assign wr_inj[p]  = wr[p] && (off[p] == CL_L2INJ) && reg_req_i[p].be[0];
    assign wr_cnt[p]  = wr[p] && (off[p] == CL_L2CNTCTL) && reg_req_i[p].be[0];
    assign wr_sts[p]  = wr[p] && (off[p] == CL_L2STS) && reg_req_i[p].be[0];
  end

  function automatic logic [7:0] act_byte(logic [NC-1:0] w, logic [NC-1:0][31:0] wd);
    logic [7:0] v;
    v = '0;
    for (int unsigned p = 0; p < NC; p++) begin
      if (w[p]) v = wd[p][7:0];
    end
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Machine timer: mtime incremented every PRESCALE + 1 cycles; mtimecmp and MSIP per core
  // ---------------------------------------------------------------------------------------------
  logic [           63:0]       mtime_q;
  logic [           63:0]       mtime_d;
  logic [           63:0]       mtime_base;  // mtime_q, incremented on a tick without a write
  logic                         mtime_wr;  // a write of MTIME or MTIMEH
  logic [ClPrescaleW-1:0]       prescale_q;
  logic [ClPrescaleW-1:0]       prescale_d;
  logic [ClPrescaleW-1:0]       presc_cnt_q;
  logic [ClPrescaleW-1:0]       presc_cnt_d;
  logic                         presc_wr;
  logic                         tick;
  logic [         NC-1:0][63:0] mtimecmp_q;
  logic [         NC-1:0][63:0] mtimecmp_d;
  logic [         NC-1:0]       msip_q;
  logic [         NC-1:0]       msip_d;
  logic [         NC-1:0]       mtip_q;

  assign tick = presc_cnt_q == prescale_q;

  // A write of either half (by either core) replaces the increment of that cycle.
  always_comb begin
    mtime_wr = 1'b0;
    for (int unsigned p = 0; p < NC; p++) begin
      mtime_wr = mtime_wr || (wr[p] && (off[p] inside {CL_MTIME, CL_MTIMEH}));
    end
    mtime_base = mtime_wr ? mtime_q : (tick ? mtime_q + 64'd1 : mtime_q);
    mtime_d = {
      wr_word(mtime_base[63:32], CL_MTIMEH, wr, off, wdata, wmask),
      wr_word(mtime_base[31:0], CL_MTIME, wr, off, wdata, wmask)
    };
  end

  always_comb begin
    presc_wr = 1'b0;
    for (int unsigned p = 0; p < NC; p++) begin
      presc_wr = presc_wr || (wr[p] && (off[p] == CL_PRESCALE));
    end
    prescale_d  = ClPrescaleW'(wr_word(32'(prescale_q), CL_PRESCALE, wr, off, wdata, wmask));
    // A new prescale value restarts the count, so the next tick is PRESCALE + 1 cycles away.
    presc_cnt_d = (presc_wr || tick) ? '0 : presc_cnt_q + ClPrescaleW'(1);
  end

  for (genvar c = 0; c < NC; c++) begin : g_cmp
    localparam logic [OffW-1:0] OffCmp = CL_MTIMECMP0 + OffW'(8 * c);
    localparam logic [OffW-1:0] OffMsip = CL_MSIP0 + OffW'(4 * c);

    assign mtimecmp_d[c] = {
      wr_word(mtimecmp_q[c][63:32], OffCmp + OffW'(4), wr, off, wdata, wmask),
      wr_word(mtimecmp_q[c][31:0], OffCmp, wr, off, wdata, wmask)
    };
    assign msip_d[c] = wr_bit0(msip_q[c], OffMsip, wr, off, wdata, wmask);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtime_q     <= '0;
      prescale_q  <= '0;
      presc_cnt_q <= '0;
      mtimecmp_q  <= '1;
      msip_q      <= '0;
      mtip_q      <= '0;
    end else begin
      mtime_q     <= mtime_d;
      prescale_q  <= prescale_d;
      presc_cnt_q <= presc_cnt_d;
      mtimecmp_q  <= mtimecmp_d;
      msip_q      <= msip_d;
      for (int unsigned c = 0; c < NC; c++) begin
        mtip_q[c] <= mtime_q >= mtimecmp_q[c];
      end
    end
  end

  assign mtime_o = mtime_q;
  assign mtip_o  = mtip_q;
  assign msip_o  = msip_q;

  // ---------------------------------------------------------------------------------------------
  // Halt groups: a member entering debug mode requests a halt of every other member that runs;
  // the request is held until that core is halted or leaves the group.
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0] grp_q;
  logic [NC-1:0] grp_d;
  logic [NC-1:0] halted_q;
  logic [NC-1:0] pend_q;
  logic [NC-1:0] pend_d;
  logic          grp_halt;

  assign grp_d    = NC'(wr_word(32'(grp_q), CL_HALTGRP, wr, off, wdata, wmask));
  assign grp_halt = |(halted_i & ~halted_q & grp_q);
  assign pend_d   = grp_q & ~halted_i & (pend_q | {NC{grp_halt}});

  always_ff @(posedge clk_i or negedge rst_dbg_ni) begin
    if (!rst_dbg_ni) begin
      grp_q <= '0;
    end else begin
      grp_q <= grp_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= '0;
      pend_q   <= '0;
    end else begin
      halted_q <= halted_i;
      pend_q   <= pend_d;
    end
  end

  assign halt_req_o = pend_q;

  // ---------------------------------------------------------------------------------------------
  // L2 control: enable, maintenance operation (held until the L2 takes it), its status
  // ---------------------------------------------------------------------------------------------
  logic        l2_en_q;
  logic        l2_en_d;
  logic [ 1:0] op_q;
  logic        op_all_q;
  logic [31:0] op_addr_q;
  logic [31:0] op_addr_d;
  logic        op_valid_q;
  logic        op_valid_d;
  logic        op_busy;
  logic        op_start;
  logic [ 7:0] op_byte;
  logic [ 7:0] sts_byte;
  logic        drop_q;
  logic        drop_d;

  assign l2_en_d   = wr_bit0(l2_en_q, CL_L2CTRL, wr, off, wdata, wmask);
  assign op_addr_d = wr_word(op_addr_q, CL_L2OPADDR, wr, off, wdata, wmask);
  assign op_busy   = op_valid_q || l2_busy_i;
  assign op_byte   = act_byte(wr_l2op, wdata);
  assign sts_byte  = act_byte(wr_sts, wdata);
  // OP 3 names no operation: the write is ignored.
  assign op_start  = (wr_l2op != '0) && !op_busy && (op_byte[1:0] != 2'd3);

  always_comb begin
    op_valid_d = op_valid_q;
    if (op_valid_q && l2_op_ready_i) op_valid_d = 1'b0;
    if (op_start) op_valid_d = 1'b1;
    drop_d = drop_q;
    if ((wr_sts != '0) && sts_byte[ClL2StsDropBit]) drop_d = 1'b0;
    if ((wr_l2op != '0) && op_busy) drop_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_en_q    <= 1'b1;
      op_valid_q <= 1'b0;
      drop_q     <= 1'b0;
      op_q       <= '0;
      op_all_q   <= 1'b0;
      op_addr_q  <= '0;
    end else begin
      l2_en_q    <= l2_en_d;
      op_valid_q <= op_valid_d;
      drop_q     <= drop_d;
      op_addr_q  <= op_addr_d;
      if (op_start) begin
        op_q     <= op_byte[1:0];
        op_all_q <= op_byte[ClL2OpAllBit];
      end
    end
  end

  assign l2_en_o       = l2_en_q;
  assign l2_op_valid_o = op_valid_q;
  assign l2_op_o       = l2_op_e'(op_q);
  assign l2_op_all_o   = op_all_q;
  assign l2_op_addr_o  = op_addr_q;

  // ---------------------------------------------------------------------------------------------
  // L2 error injection: arms held until the L2's done pulse, the AXI timeout a one-cycle pulse
  // ---------------------------------------------------------------------------------------------
  logic [       31:0] mask_lo_q;
  logic [MaskHiW-1:0] mask_hi_q;
  logic [       31:0] mask_lo_d;
  logic [MaskHiW-1:0] mask_hi_d;
  logic               data_arm_q;
  logic               tag_arm_q;
  logic               axi_to_q;
  logic [        7:0] inj_byte;

  assign mask_lo_d = wr_word(mask_lo_q, CL_L2INJMASK, wr, off, wdata, wmask);
  assign mask_hi_d = MaskHiW'(wr_word(32'(mask_hi_q), CL_L2INJMASKH, wr, off, wdata, wmask));
  assign inj_byte  = act_byte(wr_inj, wdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_lo_q  <= '0;
      mask_hi_q  <= '0;
      data_arm_q <= 1'b0;
      tag_arm_q  <= 1'b0;
      axi_to_q   <= 1'b0;
    end else begin
      mask_lo_q  <= mask_lo_d;
      mask_hi_q  <= mask_hi_d;
      data_arm_q <= (data_arm_q && !l2_inj_ack_i.data_done) || inj_byte[ClInjDataBit];
      tag_arm_q  <= (tag_arm_q && !l2_inj_ack_i.tag_done) || inj_byte[ClInjTagBit];
      axi_to_q   <= inj_byte[ClInjAxiBit];
    end
  end

  always_comb begin
    l2_inj_o             = '0;
    l2_inj_o.data_arm    = data_arm_q;
    l2_inj_o.tag_arm     = tag_arm_q;
    l2_inj_o.flip_mask   = {mask_hi_q, mask_lo_q};
    l2_inj_o.axi_timeout = axi_to_q;
  end

  // ---------------------------------------------------------------------------------------------
  // NMI routing of the cluster fault collector
  // ---------------------------------------------------------------------------------------------
  logic nmi_core_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nmi_core_q <= 1'b0;
    end else begin
      nmi_core_q <= wr_bit0(nmi_core_q, CL_CLNMI, wr, off, wdata, wmask);
    end
  end

  assign nmi_core_o = nmi_core_q;

  // ---------------------------------------------------------------------------------------------
  // L2 event counters: 32 bits, wrapping; each adds both banks' pulses of a cycle
  // ---------------------------------------------------------------------------------------------
  logic [ClCounters-1:0][         31:0] cnt_q;
  logic [ClCounters-1:0][ClCntIncW-1:0] cnt_inc;
  logic                                 cnt_en_q;
  logic [           7:0]                cnt_byte;
  logic                                 cnt_clr;

  function automatic logic [ClCntIncW-1:0] pulses(logic [1:0] v);
    return ClCntIncW'(v[0]) + ClCntIncW'(v[1]);
  endfunction

  always_comb begin
    cnt_inc               = '0;
    cnt_inc[CLCNT_LOOKUP] = pulses(l2_perf_i.lookup);
    cnt_inc[CLCNT_HIT]    = pulses(l2_perf_i.hit);
    cnt_inc[CLCNT_MISS]   = pulses(l2_perf_i.miss);
    cnt_inc[CLCNT_SNOOP]  = pulses(l2_perf_i.snoop);
    cnt_inc[CLCNT_BINV]   = pulses(l2_perf_i.back_inval);
    cnt_inc[CLCNT_VICTWB] = pulses(l2_perf_i.victim_wb);
    cnt_inc[CLCNT_ECCFIX] = pulses(l2_perf_i.ecc_fix);
    cnt_inc[CLCNT_AXIRD]  = ClCntIncW'(l2_perf_i.axi_rd);
    cnt_inc[CLCNT_AXIWR]  = ClCntIncW'(l2_perf_i.axi_wr);
  end

  assign cnt_byte = act_byte(wr_cnt, wdata);
  assign cnt_clr  = (wr_cnt != '0) && cnt_byte[ClCntClrBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_en_q <= 1'b1;
      cnt_q    <= '0;
    end else begin
      if (wr_cnt != '0) cnt_en_q <= cnt_byte[ClCntEnBit];
      for (int unsigned n = 0; n < ClCounters; n++) begin
        if (cnt_clr) cnt_q[n] <= '0;
        else if (cnt_en_q) cnt_q[n] <= cnt_q[n] + 32'(cnt_inc[n]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read, per port
  // ---------------------------------------------------------------------------------------------
  logic [31:0] info;
  logic [31:0] l2sts;
  logic [31:0] haltsts;
  logic [31:0] l2op;
  logic [31:0] l2inj;

  always_comb begin
    l2op                          = '0;
    l2op[1:0]                     = op_q;
    l2op[ClL2OpAllBit]            = op_all_q;
    l2inj                         = '0;
    l2inj[ClInjDataBit]           = data_arm_q;
    l2inj[ClInjTagBit]            = tag_arm_q;
    info                          = '0;
    info[3:0]                     = 4'(NC);
    info[15:8]                    = 8'(Cfg.L2Ways);
    info[31:16]                   = 16'(Cfg.L2Bytes / 1024);
    l2sts                         = '0;
    l2sts[ClL2StsBusyBit]         = op_busy;
    l2sts[ClL2StsDropBit]         = drop_q;
    haltsts                       = '0;
    haltsts[NC-1:0]               = halted_i;
    haltsts[ClHaltStsPendLsb+:NC] = pend_q;
  end

  for (genvar p = 0; p < NC; p++) begin : g_rd
    always_comb begin
      reg_rsp_o[p] = '0;
      unique case (off[p])
        CL_INFO:       reg_rsp_o[p].rdata = info;
        CL_CORE:       reg_rsp_o[p].rdata = 32'(p);
        CL_MTIME:      reg_rsp_o[p].rdata = mtime_q[31:0];
        CL_MTIMEH:     reg_rsp_o[p].rdata = mtime_q[63:32];
        CL_PRESCALE:   reg_rsp_o[p].rdata = 32'(prescale_q);
        CL_HALTGRP:    reg_rsp_o[p].rdata = 32'(grp_q);
        CL_HALTSTS:    reg_rsp_o[p].rdata = haltsts;
        CL_L2CTRL:     reg_rsp_o[p].rdata = 32'(l2_en_q);
        CL_L2OP:       reg_rsp_o[p].rdata = l2op;
        CL_L2OPADDR:   reg_rsp_o[p].rdata = op_addr_q;
        CL_L2STS:      reg_rsp_o[p].rdata = l2sts;
        CL_L2INJ:      reg_rsp_o[p].rdata = l2inj;
        CL_L2INJMASK:  reg_rsp_o[p].rdata = mask_lo_q;
        CL_L2INJMASKH: reg_rsp_o[p].rdata = 32'(mask_hi_q);
        CL_CLNMI:      reg_rsp_o[p].rdata = 32'(nmi_core_q);
        CL_L2CNTCTL:   reg_rsp_o[p].rdata = 32'(cnt_en_q);
        default:       reg_rsp_o[p].err = 1'b1;
      endcase
      // The per-core timer registers and the counters.
      for (int unsigned c = 0; c < NC; c++) begin
        if (off[p] == CL_MTIMECMP0 + OffW'(8 * c)) begin
          reg_rsp_o[p].rdata = mtimecmp_q[c][31:0];
          reg_rsp_o[p].err   = 1'b0;
        end
        if (off[p] == CL_MTIMECMP0 + OffW'(8 * c + 4)) begin
          reg_rsp_o[p].rdata = mtimecmp_q[c][63:32];
          reg_rsp_o[p].err   = 1'b0;
        end
        if (off[p] == CL_MSIP0 + OffW'(4 * c)) begin
          reg_rsp_o[p].rdata = 32'(msip_q[c]);
          reg_rsp_o[p].err   = 1'b0;
        end
      end
      for (int unsigned n = 0; n < ClCounters; n++) begin
        if (off[p] == CL_L2CNT0 + OffW'(4 * n)) begin
          reg_rsp_o[p].rdata = cnt_q[n];
          reg_rsp_o[p].err   = 1'b0;
        end
      end
    end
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
      mtime_wr
  ) |-> mtime_q >= $past(
      mtime_q
  ))
  else $error("ib_cluster_regs: mtime went backwards");
  // An operation is held until the L2 takes it, with its fields stable.
  a_op_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_op_valid_o && !l2_op_ready_i |=> l2_op_valid_o && $stable(
      {op_q, op_all_q}
  ))
  else $error("ib_cluster_regs: L2 operation withdrawn");
  // A group halt request goes only to a member that is not halted.
  a_halt_req_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (halt_req_o & ~grp_q) == '0)
  else $error("ib_cluster_regs: halt request to a core outside the group");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {mtip_o, msip_o, halt_req_o, l2_op_valid_o, l2_en_o, nmi_core_o}
  ))
  else $error("ib_cluster_regs: control output unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_cluster_regs
