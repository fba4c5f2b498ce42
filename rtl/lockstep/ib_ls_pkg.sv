// ib_ls_pkg: split-lock definitions: compare groups, the lockstep status page and its fields,
//   the ports of a core complex as ib_top_ls and the lockstep unit see them (structs of the
//   build's configuration, ib_pkg::IbCfgDefault) and the compare-group vectors made from them.
`include "ib_axi_typedef.svh"

package ib_ls_pkg;

  import ib_pkg::*;

  // Compare groups of the lockstep unit, one comparator and one status bit each.
  localparam int unsigned LsGroups = 8;
  typedef enum logic [2:0] {
    LSG_AXI_I  = 3'd0,  // AXI4 instruction master: AR under ARVALID, RREADY
    LSG_AXI_D  = 3'd1,  // AXI4 data master: AW, W, AR under their valids, BREADY, RREADY
    LSG_AXI_S  = 3'd2,  // AXI4 slave: the readies, B and R under their valids
    LSG_PERIPH = 3'd3,  // peripheral port request, lockstep page request
    LSG_DEBUG  = 3'd4,  // debug register crossing: request ready, response, core-up flag
    LSG_IRQ    = 3'd5,  // interrupt, NMI and exception acknowledges, MRET
    LSG_FAULT  = 3'd6,  // fault, safe state, reset request, windowed watchdog configuration
    LSG_RETIRE = 3'd7   // retirement port, each slot under its kind
  } ib_ls_group_e;

  // Lockstep page (ib_pkg::LPAGE_LS of the core-local block): word offsets in the page.
  localparam logic [11:0] LS_STATUS = 12'h000;  // RO
  localparam logic [11:0] LS_CTRL = 12'h004;  // WO: bit 0 starts a comparator self-test
  localparam logic [11:0] LS_INFO = 12'h008;  // RO: LsDelay, number of groups

  // LS_STATUS fields
  localparam int unsigned LsStLock = 0;  // lock mode (sampled at reset)
  localparam int unsigned LsStErr = 1;  // ls_err_o (sticky until reset)
  localparam int unsigned LsStBusy = 2;  // a self-test runs
  localparam int unsigned LsStDone = 3;  // a self-test has completed since reset
  localparam int unsigned LsStFail = 4;  // a self-test failed (sticky; raises ERR)
  localparam int unsigned LsStErrGrp = 8;  // [15:8] groups that mismatched (sticky)
  localparam int unsigned LsStSeenGrp = 16;  // [23:16] groups that flagged the last self-test

  // Address field of the fatal event (it has no address): the mismatching groups in [7:0], a
  // self-test failure in bit 8. The syndrome is 0.
  localparam int unsigned LsEvStFail = 8;


  // ---------------------------------------------------------------------------------------------
  // Ports of a core complex (ib_complex) in the build's configuration
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LsAxiIw = IbCfgDefault.AxiIdWidth;
  localparam int unsigned LsAxiDw = IbCfgDefault.AxiDataWidth;
  localparam int unsigned LsIrqN = IbCfgDefault.IrqSources;

  `IB_AXI_TYPEDEF_AX(ib_ls_ax_t, LsAxiIw)
  `IB_AXI_TYPEDEF_W(ib_ls_w_t, LsAxiDw)
  `IB_AXI_TYPEDEF_B(ib_ls_b_t, LsAxiIw)
  `IB_AXI_TYPEDEF_R(ib_ls_r_t, LsAxiIw, LsAxiDw)

  // Inputs of a complex, all synchronous to clk_i: what its shell and its port set give it.
  typedef struct packed {
    logic                      rst_core_n;
    logic                      rst_dbg_core_n;
    logic [31:0]               hart_id;
    logic [31:0]               boot_addr;
    logic                      fetch_enable;
    logic                      i_arready;
    ib_ls_r_t                  i_r;
    logic                      i_rvalid;
    logic                      d_awready;
    logic                      d_wready;
    ib_ls_b_t                  d_b;
    logic                      d_bvalid;
    logic                      d_arready;
    ib_ls_r_t                  d_r;
    logic                      d_rvalid;
    ib_ls_ax_t                 s_aw;
    logic                      s_awvalid;
    ib_ls_w_t                  s_w;
    logic                      s_wvalid;
    logic                      s_bready;
    ib_ls_ax_t                 s_ar;
    logic                      s_arvalid;
    logic                      s_rready;
    logic                      periph_rvalid;
    logic [31:0]               periph_rdata;
    logic                      periph_err;
    logic [LsIrqN-1:0]         irq;
    logic                      nmi;
    logic                      dbg_req_valid;
    ib_dbg_pkg::ib_dbg_req_t   dbg_req;
    logic                      dbg_rsp_ready;
    logic                      wdt_cfg_busy;
    logic                      wdt_kick_busy;
    logic                      wdt_err_valid;
    ib_err_event_t             wdt_err;
    ib_fault_pkg::ib_wdt_exp_t wdt_exp;
    logic                      ls_page_present;
    ib_reg_rsp_t               ls_page_rsp;
    logic                      ls_err_valid;
    ib_err_event_t             ls_err;
  } ib_ls_in_t;

  // Outputs of a complex.
  typedef struct packed {
    ib_ls_ax_t                 i_ar;
    logic                      i_arvalid;
    logic                      i_rready;
    ib_ls_ax_t                 d_aw;
    logic                      d_awvalid;
    ib_ls_w_t                  d_w;
    logic                      d_wvalid;
    logic                      d_bready;
    ib_ls_ax_t                 d_ar;
    logic                      d_arvalid;
    logic                      d_rready;
    logic                      s_awready;
    logic                      s_wready;
    ib_ls_b_t                  s_b;
    logic                      s_bvalid;
    logic                      s_arready;
    ib_ls_r_t                  s_r;
    logic                      s_rvalid;
    logic                      periph_req;
    logic                      periph_we;
    logic [31:0]               periph_addr;
    logic [3:0]                periph_be;
    logic [31:0]               periph_wdata;
    logic                      dbg_req_ready;
    logic                      dbg_rsp_valid;
    ib_dbg_pkg::ib_dbg_rsp_t   dbg_rsp;
    logic                      dbg_core_up;
    ib_fault_pkg::ib_wdt_cfg_t wdt_cfg;
    logic                      wdt_cfg_write;
    logic                      wdt_kick;
    logic                      fault;
    logic                      safe_state;
    logic                      reset_req;
    logic                      ls_page_valid;
    ib_reg_req_t               ls_page_req;
    ib_retire_t [1:0]          retire;
    logic                      irq_ack;
    logic [6:0]                irq_ack_id;
    logic [4:0]                irq_ack_cause;
    logic                      nmi_ack;
    logic                      exc_ack;
    logic                      mret;
  } ib_ls_out_t;

  // Compare groups (ib_ls_group_e): widths, and the widest one (CmpW, the self-test's number of
  // forced bit positions).
  localparam int unsigned LsAxW = $bits(ib_ls_ax_t);
  localparam int unsigned LsGwAxiI = LsAxW + 2;
  localparam int unsigned LsGwAxiD = 2 * LsAxW + $bits(ib_ls_w_t) + 5;
  localparam int unsigned LsGwAxiS = $bits(ib_ls_b_t) + $bits(ib_ls_r_t) + 5;
  localparam int unsigned LsGwPeriph = 71 + $bits(ib_reg_req_t);
  localparam int unsigned LsGwDebug = $bits(ib_dbg_pkg::ib_dbg_rsp_t) + 3;
  localparam int unsigned LsGwIrq = 16;
  localparam int unsigned LsGwFault = $bits(ib_fault_pkg::ib_wdt_cfg_t) + 5;
  localparam int unsigned LsGwRetire = 2 * $bits(ib_retire_t);
  localparam int unsigned LsCmpW = LsGwRetire > LsGwAxiD ? LsGwRetire : LsGwAxiD;
  localparam int unsigned LsGwW = 16;  // width of a group-width field
  localparam logic [LsGroups-1:0][LsGwW-1:0] LsGroupW = {
    LsGwW'(LsGwRetire),
    LsGwW'(LsGwFault),
    LsGwW'(LsGwIrq),
    LsGwW'(LsGwDebug),
    LsGwW'(LsGwPeriph),
    LsGwW'(LsGwAxiS),
    LsGwW'(LsGwAxiD),
    LsGwW'(LsGwAxiI)
  };

  typedef logic [LsGroups-1:0][LsCmpW-1:0] ib_ls_cmp_t;

  // A retirement slot under its kind, each field under its own qualifier: the destination and
  // its value under rd_we (the FP one under frd_we), the data access under mem_valid (write data under mem_we, read data
  // without it), cause under an exception or interrupt, tval under an exception, nmi under an
  // interrupt.
  function automatic ib_retire_t ls_ret_masked(ib_retire_t r);
    ib_retire_t m;
    m = '0;
    if (r.kind != RET_NONE) begin
      m.kind    = r.kind;
      m.pc      = r.pc;
      m.insn    = r.insn;
      m.priv    = r.priv;
      m.next_pc = r.next_pc;
      m.rd_we   = r.rd_we;
      if (r.rd_we) begin
        m.rd       = r.rd;
        m.rd_wdata = r.rd_wdata;
      end
      m.mem_valid = r.mem_valid;
      if (r.mem_valid) begin
        m.mem_we   = r.mem_we;
        m.mem_addr = r.mem_addr;
        m.mem_be   = r.mem_be;
        if (r.mem_we) begin
          m.mem_wdata = r.mem_wdata;
        end else begin
          m.mem_rdata = r.mem_rdata;
        end
      end
      if (r.kind == RET_EXC || r.kind == RET_INTR) begin
        m.cause = r.cause;
      end
      if (r.kind == RET_EXC) begin
        m.tval = r.tval;
      end
      if (r.kind == RET_INTR) begin
        m.nmi = r.nmi;
      end
      // RV32F fields (zero without HasFpu): the FP destination under frd_we
      m.frd_we  = r.frd_we;
      m.fp_late = r.fp_late;
      m.fp_tag  = r.fp_tag;
      m.fflags  = r.fflags;
      if (r.frd_we) begin
        m.frd       = r.frd;
        m.frd_wdata = r.frd_wdata;
      end
    end
    return m;
  endfunction

  // Compare-group vectors of a complex's outputs: payloads under their valids, so that a payload
  // register that is not reset compares only once it has been loaded.
  function automatic ib_ls_cmp_t ls_groups(ib_ls_out_t o);
    ib_ls_cmp_t g;
    ib_retire_t r0;
    ib_retire_t r1;
    g = '0;
    r0 = ls_ret_masked(o.retire[0]);
    r1 = ls_ret_masked(o.retire[1]);
    g[LSG_AXI_I] = LsCmpW'({o.i_arvalid, o.i_arvalid ? o.i_ar : '0, o.i_rready});
    g[LSG_AXI_D] = LsCmpW'({
      o.d_awvalid,
      o.d_awvalid ? o.d_aw : '0,
      o.d_wvalid,
      o.d_wvalid ? o.d_w : '0,
      o.d_bready,
      o.d_arvalid,
      o.d_arvalid ? o.d_ar : '0,
      o.d_rready
    });
    g[LSG_AXI_S] = LsCmpW'({
      o.s_awready,
      o.s_wready,
      o.s_arready,
      o.s_bvalid,
      o.s_bvalid ? o.s_b : '0,
      o.s_rvalid,
      o.s_rvalid ? o.s_r : '0
    });
    g[LSG_PERIPH] = LsCmpW'({
      o.periph_req,
      o.periph_req ? {o.periph_we, o.periph_addr, o.periph_be, o.periph_wdata} : '0,
      o.ls_page_valid,
      o.ls_page_valid ? o.ls_page_req : '0
    });
    g[LSG_DEBUG] = LsCmpW'({
      o.dbg_req_ready, o.dbg_rsp_valid, o.dbg_rsp_valid ? o.dbg_rsp : '0, o.dbg_core_up
    });
    g[LSG_IRQ] = LsCmpW'({
      o.irq_ack, o.irq_ack ? {o.irq_ack_id, o.irq_ack_cause} : 12'h0, o.nmi_ack, o.exc_ack, o.mret
    });
    g[LSG_FAULT] = LsCmpW'({
      o.fault, o.safe_state, o.reset_req, o.wdt_cfg, o.wdt_cfg_write, o.wdt_kick
    });
    g[LSG_RETIRE] = LsCmpW'({r1, r0});
    return g;
  endfunction

endpackage : ib_ls_pkg
