// ib_env: the top-level verification environment of ib_top: one agent per interface (memory
// models on both AXI masters sharing one memory, DMA master on the slave port, peripheral-port
// slave, interrupt driver, APB debug master), the reference-model scoreboard, the DMA
// scoreboard with the monitor that applies DMA writes to the model as they reach the TCM,
// coverage, the DTCM wait monitor, the instruction-master checker and the TCM backdoor loader.
// start() runs them. In the split-lock pair's split mode each port set has its own env on its
// own interfaces and reference-model instance (inst: 0 for port set 0, 1 for port set 1).
class ib_env;

  ib_tb_vifs                       vifs;
  ib_pkg::ib_cfg_t                 cfg;
  int                              cfg_id;  // 0 ftl, 1 channel (reference-model configuration)
  ib_axi_mem_pkg::ib_axi_mem       ext_mem;  // memory behind both AXI masters
  ib_axi_mem_pkg::ib_axi_mem_agent axi_i;
  ib_axi_mem_pkg::ib_axi_mem_agent axi_d;
  ib_axi_dma_pkg::ib_axi_dma_agent dma;
  ib_periph_pkg::ib_periph_agent   periph;
  ib_irq_pkg::ib_irq_agent         irq;
  ib_apb_pkg::ib_apb_agent         apb;
  ib_scoreboard                    sb;
  ib_dma_scoreboard                dma_sb;
  ib_dma_write_monitor             dma_wr;
  ib_coverage                      cov;
  ib_dbg_cov                       dbg_cov;  // cg_dbg
  ib_tcm_loader                    loader;
  ib_dtcm_wait_monitor             dtcm_mon;
  ib_dc_checker                    dc_chk;
  ib_local_monitor                 local_mon;
  ib_fault_model                   fault_model;  // started by the fault tests
  ib_fault_checker                 fault_chk;  // model of the fault collector, every test
  ib_ifetch_monitor                ifetch_mon;  // AXI instruction master checker
  ib_err_event_monitor             err_mon;  // error events of the I-cache and its master
  ib_trace_monitor                 trace_mon;  // retirement stream of the trace checks
  ib_trace_cov                     trace_cov;  // cg_trace
  ib_excl_ref_monitor              excl_ref;  // slave-port exclusive accesses (run by its tests)
  ib_fp_cov                        fp_cov;  // cg_fp_* (FP unit and its retirement interface)
  bit                              fp_iface;  // the core reports FP retirements and completions
  int unsigned                     ref_inst;  // reference-model instance of this env

  function new(ib_tb_vifs vifs, int unsigned inst = 0);
    int unsigned prev;
    this.vifs          = vifs;
    ref_inst           = inst;
    cfg                = ib_pkg::IbCfgDefault;
    cfg_id             = (cfg.AxiDataWidth == 32) ? 1 : 0;
    ext_mem            = new();
    axi_i              = new("m_axi_i", vifs.axi_i, ext_mem);
    axi_d              = new("m_axi_d", vifs.axi_d, ext_mem);
    dma                = new("s_axi", vifs.axi_s);
    periph             = new("periph", vifs.periph);
    irq                = new("irq", vifs.irq);
    apb                = new("dbg_apb", vifs.apb);
    cov                = new();
    dbg_cov            = new(vifs.probe);
    sb                 = new(vifs.probe, cfg);
    sb.periph_mon      = periph.mon;
    sb.axi_d_mon       = axi_d.mon;
    sb.cov             = cov;
    local_mon          = new(vifs.fault);
    sb.local_mon       = local_mon;
    fault_model        = new(vifs.fault, cfg);
    fault_chk          = new(vifs.fault, vifs.probe, vifs.periph, cfg);
    dma_sb             = new(dma.mon, cfg);
    dma_wr             = new(vifs.axi_s, vifs.probe, cfg);
    sb.dma_wr          = dma_wr;
    dc_chk             = new(cfg, vifs.axi_d, axi_d);
    dc_chk.probe       = vifs.probe;
    sb.dc              = dc_chk;
    dtcm_mon           = new(vifs.probe);
    loader             = new(vifs.bd, cfg, ext_mem);
    ifetch_mon         = new(vifs.axi_i, cfg);
    sb.ifetch_mon      = ifetch_mon;
    ifetch_mon.cov     = cov;
    err_mon            = new(vifs.probe);
    trace_mon          = new(vifs.probe);
    trace_cov          = new();
    excl_ref           = new(vifs.axi_s, vifs.probe, vifs.tcm_wr, cfg);
    // The monitors of the master ports keep only what the scoreboard asks for (device reads).
    axi_i.mon.keep     = 1'b0;
    // ib_top completes a peripheral access with an error when no response comes in time.
    periph.mon.timeout = cfg.PeriphTimeoutReset;
    sb.ref_inst        = inst;
    dma_sb.ref_inst    = inst;
    dma_wr.ref_inst    = inst;
    dc_chk.ref_inst    = inst;
    fault_chk.ref_inst = inst;
    loader.ref_inst    = inst;
    prev               = ib_ref_enter(inst);
    ib_ref_dpi_pkg::ib_ref_init(cfg_id);
`ifdef IB_TB_FP_IFACE
    fp_iface = 1'b1;
`else
    fp_iface = 1'b0;
`endif
    // Without the core's FP retirement interface the model has no FP unit either (F illegal).
    if (!fp_iface) ib_ref_dpi_pkg::ib_ref_set_fpu(0);
    ib_ref_leave(prev);
    if (fp_iface && cfg.HasFpu) begin
      fp_cov    = new();
      sb.fp_cov = fp_cov;
    end
  endfunction

  task start();
    axi_i.run();
    axi_d.run();
    dma.run();
    periph.run();
    irq.run();
    apb.run();
    fork
      sb.run();
      dma_sb.run();
      dtcm_mon.run();
      dc_chk.run();
      local_mon.run();
      fault_chk.run();
      ifetch_mon.run();
      dbg_cov.run();
      trace_mon.run();
    join_none
    err_mon.run();
  endtask

  // First failure of a scoreboard, or "".
  function string failure();
    if (sb.failed) return sb.fail_msg;
    if (dma_sb.failed) return dma_sb.fail_msg;
    if (dma_wr.failed) return dma_wr.fail_msg;
    if (dc_chk.failed) return dc_chk.fail_msg;
    if (fault_model.failed) return fault_model.fail_msg;
    if (fault_chk.failed) return fault_chk.fail_msg;
    if (ifetch_mon.failed) return ifetch_mon.fail_msg;
    if (excl_ref.failed) return excl_ref.fail_msg;
    return "";
  endfunction

endclass : ib_env
