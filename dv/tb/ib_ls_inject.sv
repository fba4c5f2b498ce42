// ib_ls_inject: fault injection into one complex of ib_top_ls and the testbench's own check of
// its outputs (IB_TB_LS build). On ls.inj_req the fault is applied at the next falling clock
// edge: a flop target (TargetNames) of complex inj_cplx gets bit inj_sel (modulo its width)
// inverted, forced for one cycle and released (the flop keeps the wrong value until it is next
// loaded); a RAM target has one (RamSingle) or two bits of a 39-bit TCM word inverted. The
// comparison of the testbench, written from the grouping of the lockstep chapter: in every cycle
// each compare group of complex 1 is compared with complex 0's of LsDelay cycles earlier,
// payloads under their valids; the first difference after ls.obs_clear is the divergence. The
// module also records ls_err_o, the lockstep status and the lockstep event at complex 0's fault
// collector.
`include "ib_tb_paths.svh"

module ib_ls_inject #(
    parameter int unsigned LsDelay = 2
) (
    input logic    clk_i,
          ib_ls_if ls
);

  import ib_pkg::*;

  localparam int unsigned Groups = 8;
  localparam int unsigned GW = 1024;  // wide enough for every group
  localparam int unsigned Targets = 18;
  localparam int unsigned RamItcm = 16;  // RAM targets: an ITCM word, a DTCM word
  localparam int unsigned RamDtcm = 17;

  typedef logic [Groups-1:0][GW-1:0] grp_t;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------------------------
  // Groups of one complex's outputs (paths of the complex's outputs inside ib_top_ls)
  // ---------------------------------------------------------------------------------------------
  `define LS_GROUPS(o, g) \
    g[0] = GW'({o.i_arvalid, o.i_arvalid ? o.i_ar : '0, o.i_rready}); \
    g[1] = GW'({o.d_awvalid, o.d_awvalid ? o.d_aw : '0, o.d_wvalid, o.d_wvalid ? o.d_w : '0, \
                o.d_bready, o.d_arvalid, o.d_arvalid ? o.d_ar : '0, o.d_rready}); \
    g[2] = GW'({o.s_awready, o.s_wready, o.s_arready, o.s_bvalid, o.s_bvalid ? o.s_b : '0, \
                o.s_rvalid, o.s_rvalid ? o.s_r : '0}); \
    g[3] = GW'({o.periph_req, o.periph_req ? {o.periph_we, o.periph_addr, o.periph_be, \
                o.periph_wdata} : 69'h0, o.ls_page_valid, o.ls_page_valid ? o.ls_page_req : '0}); \
    g[4] = GW'({o.dbg_req_ready, o.dbg_rsp_valid, o.dbg_rsp_valid ? o.dbg_rsp : '0, \
                o.dbg_core_up}); \
    g[5] = GW'({o.irq_ack, o.irq_ack ? {o.irq_ack_id, o.irq_ack_cause} : 12'h0, o.nmi_ack, \
                o.exc_ack, o.mret}); \
    g[6] = GW'({o.fault, o.safe_state, o.reset_req, o.wdt_cfg, o.wdt_cfg_write, o.wdt_kick}); \
    g[7] = GW'({ret_fields(o.retire[1]), ret_fields(o.retire[0])});

  // A retirement slot as the lockstep chapter compares it: nothing without a kind; pc, insn,
  // priv, next pc, rd_we and mem_valid always; rd and its value with rd_we; address, byte enables
  // and write flag with mem_valid, write data with a write, read data with a read; cause with an
  // exception or interrupt, tval with an exception, nmi with an interrupt.
  function automatic logic [511:0] ret_fields(ib_retire_t r);
    logic [511:0] v;
    v = '0;
    if (r.kind == RET_NONE) return v;
    v = 512'({
      r.kind,
      r.pc,
      r.insn,
      r.priv,
      r.next_pc,
      r.rd_we,
      r.mem_valid,
      r.rd_we ? {r.rd, r.rd_wdata} : 37'h0,
      r.mem_valid ? {r.mem_we, r.mem_addr, r.mem_be} : 37'h0,
      (r.mem_valid && r.mem_we) ? r.mem_wdata : 32'h0,
      (r.mem_valid && !r.mem_we) ? r.mem_rdata : 32'h0,
      (r.kind == RET_EXC || r.kind == RET_INTR) ? r.cause : 32'h0,
      (r.kind == RET_EXC) ? r.tval : 32'h0,
      (r.kind == RET_INTR) ? r.nmi : 1'b0
    });
    return v;
  endfunction

  grp_t g0;
  grp_t g1;
  grp_t hist[LsDelay];

  always @(negedge clk_i) begin
    logic [Groups-1:0] diff;
    `LS_GROUPS(`IB_TB_PAIR.cpl_out[0], g0)
    `LS_GROUPS(`IB_TB_PAIR.cpl_out[1], g1)
    for (int unsigned g = 0; g < Groups; g++) diff[g] = (g1[g] != hist[LsDelay-1][g]);
    for (int unsigned d = LsDelay - 1; d > 0; d--) hist[d] = hist[d-1];
    hist[0] = g0;
    if (ls.obs_clear) begin
      // Assertions, switched off for the window after an injection, watch the next run.
      $asserton;
      ls.div_seen  = 1'b0;
      ls.err_seen  = 1'b0;
      ls.safe_seen = 1'b0;
      ls.ev_seen   = 1'b0;
      ls.nmi_seen  = 1'b0;
      ls.obs_clear = 1'b0;
    end else if (`IB_TB_PAIR.u_lockstep.u_ctrl.en_q) begin
      if (!ls.div_seen && diff != 0) begin
        ls.div_seen   = 1'b1;
        ls.div_cycle  = cycle;
        ls.div_groups = diff;
      end
      if (!ls.err_seen && `IB_TB_PAIR.ls_err_o) begin
        ls.err_seen   = 1'b1;
        ls.err_cycle  = cycle;
        ls.err_groups = `IB_TB_PAIR.u_lockstep.u_ctrl.grp_q;
        ls.safe_seen  = `IB_TB_PAIR.p0_safe_state_o;
      end
      if (ls.ev_seen && `IB_TB_FAULT.nmi_o) begin
        ls.nmi_seen = 1'b1;
      end
      if (!ls.ev_seen && `IB_TB_FAULT.ev_valid[ib_fault_pkg::FltPortLs]) begin
        ls.ev_seen     = 1'b1;
        ls.ev_syndrome = 16'(`IB_TB_FAULT.ev[ib_fault_pkg::FltPortLs].addr);
      end
    end
  end

  assign ls.ls_err  = `IB_TB_PAIR.ls_err_o;
  assign ls.st_done = `IB_TB_PAIR.u_lockstep.u_ctrl.st_done_q;
  assign ls.st_fail = `IB_TB_PAIR.u_lockstep.u_ctrl.fail_q;
  assign ls.st_seen = `IB_TB_PAIR.u_lockstep.u_ctrl.st_seen_q;

  initial begin
    ls.present = 1'b1;
    ls.delay   = LsDelay;
  end

  // ---------------------------------------------------------------------------------------------
  // Injection
  // ---------------------------------------------------------------------------------------------
  localparam string TargetNames[Targets] = '{
      "u_cpu.u_core.u_fe.u_fetch.f1_pc_q",
      "u_cpu.u_core.u_fe.u_idu.u_issue.u_regfile.regs_q",
      "u_cpu.u_core.u_be.u_wb.u_commit.arch_pc_q",
      "u_cpu.u_core.u_be.u_wb.u_csr.u_trap.mepc_q",
      "u_cpu.u_core.u_be.u_wb.u_csr.u_trap.mscratch_q",
      "u_cpu.u_core.u_be.u_lsu.me_q",
      "u_cpu.u_core.u_fe.u_idu.u_issue.is_uop_q",
      "u_cpu.u_core.u_be.wb_q",
      "u_cpu.u_core.u_be.me_q",
      "u_local_sub.u_irq_ctrl.enable_q",
      "u_local_sub.u_irq_ctrl.prio_q",
      "u_local_sub.u_fault.u_regs.act_q",
      "u_local_sub.u_fault.u_regs.axi_to_q",
      "u_local_sub.u_dev_bridge.wait_cnt_q",
      "u_cpu.u_core.u_fe.u_fetch.outst_q",
      "u_local_sub.u_irq_ctrl.me_q",
      "u_itcm RAM word",
      "u_dtcm RAM word"
  };

  // Inverts bit sel (modulo the width) of a flop for one cycle, then releases it.
  `define LS_FLIP(path) \
    begin \
      logic [$bits(path)-1:0] v; \
      v = path; \
      v[ls.inj_sel % $bits(path)] = ~v[ls.inj_sel % $bits(path)]; \
      force path = v; \
      @(negedge clk_i); \
      release path; \
    end

  `define LS_FLIPS(c) \
    case (ls.inj_target) \
      0:  `LS_FLIP(c.u_cpu.u_core.u_fe.u_fetch.f1_pc_q) \
      1:  `LS_FLIP(c.u_cpu.u_core.u_fe.u_idu.u_issue.u_regfile.regs_q) \
      2:  `LS_FLIP(c.u_cpu.u_core.u_be.u_wb.u_commit.arch_pc_q) \
      3:  `LS_FLIP(c.u_cpu.u_core.u_be.u_wb.u_csr.u_trap.mepc_q) \
      4:  `LS_FLIP(c.u_cpu.u_core.u_be.u_wb.u_csr.u_trap.mscratch_q) \
      5:  `LS_FLIP(c.u_cpu.u_core.u_be.u_lsu.me_q) \
      6:  `LS_FLIP(c.u_cpu.u_core.u_fe.u_idu.u_issue.is_uop_q) \
      7:  `LS_FLIP(c.u_cpu.u_core.u_be.wb_q) \
      8:  `LS_FLIP(c.u_cpu.u_core.u_be.me_q) \
      9:  `LS_FLIP(c.u_local_sub.u_irq_ctrl.enable_q) \
      10: `LS_FLIP(c.u_local_sub.u_irq_ctrl.prio_q) \
      11: `LS_FLIP(c.u_local_sub.u_fault.u_regs.act_q) \
      12: `LS_FLIP(c.u_local_sub.u_fault.u_regs.axi_to_q) \
      13: `LS_FLIP(c.u_local_sub.u_dev_bridge.wait_cnt_q) \
      14: `LS_FLIP(c.u_cpu.u_core.u_fe.u_fetch.outst_q) \
      15: `LS_FLIP(c.u_local_sub.u_irq_ctrl.me_q) \
      RamItcm: \
        c.u_cpu.u_tcm_sub.u_itcm.g_bank[0].u_bank.g_half[0].u_ram.g_macro.g_row[0].g_col[0].g_m \
            .u_macro.mem[ls.inj_sel % 256] ^= ram_mask(); \
      RamDtcm: \
        c.u_cpu.u_tcm_sub.u_dtcm.g_bank[0].u_bank.g_half[0].u_ram.g_macro.g_row[0].g_col[0].g_m \
            .u_macro.mem[ls.inj_sel % 256] ^= ram_mask(); \
      default: $fatal(1, "ib_ls_inject: no target %0d", ls.inj_target); \
    endcase

  // One bit (corrected by the SECDED code) or two (uncorrectable), drawn from the selector.
  function automatic logic [38:0] ram_mask();
    logic [38:0] m;
    m = 39'h1 << (ls.inj_sel % 39);
    if (ls.inj_sel[8]) m = m | (39'h1 << ((ls.inj_sel / 39 + 1) % 39));
    return m;
  endfunction

  initial begin
    ls.inj_done = 1'b0;
    forever begin
      @(negedge clk_i);
      if (ls.inj_req) begin
        ls.inj_req   = 1'b0;
        ls.inj_cycle = cycle;
        // A fault breaks the invariants the assertions check in the complex it hits (and the
        // protocols of complex 0's ports): they are off until the next ls.obs_clear.
        $assertoff;
        ls.inj_name = TargetNames[ls.inj_target%Targets];
        if (ls.inj_cplx == 0) begin
          `LS_FLIPS(`IB_TB_PAIR.g_core[0].u_core.u_complex)
        end else begin
          `LS_FLIPS(`IB_TB_PAIR.g_core[1].u_core.u_complex)
        end
        ls.inj_done = 1'b1;
      end
    end
  end

endmodule : ib_ls_inject
