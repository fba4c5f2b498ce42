// ib_tb_vifs: the virtual interfaces of the testbench top, handed to the test and the env.
class ib_tb_vifs;

  virtual ib_clk_rst_if  core_cr;  // core clock domain and reset
  virtual ib_clk_rst_if  dbg_cr;  // debug APB clock domain and reset
  virtual ib_clk_rst_if  wdt_cr;  // watchdog clock domain and reset
  virtual ib_axi_if      axi_i;  // AXI instruction master
  virtual ib_axi_if      axi_d;  // AXI data master
  virtual ib_axi_if      axi_s;  // AXI slave port
  virtual ib_periph_if   periph;
  virtual ib_irq_if      irq;
  virtual ib_apb_if      apb;
  virtual ib_probe_if    probe;
  virtual ib_tcm_bd_if   bd;
  virtual ib_dc_probe_if dc;  // D-cache and data-master error events
  virtual ib_dc_bd_if    dc_bd;  // D-cache RAM backdoor (error injection)
  virtual ib_fault_if    fault;  // fault collector observation
  virtual ib_ic_bd_if    ic_bd;  // I-cache RAM backdoor
  virtual ib_ls_if       ls;  // split-lock pair (IB_TB_LS build): injection and observation
  virtual ib_axi_if      axi_s1;  // AXI slave port of port set 1 (IB_TB_LS build, split mode)
  virtual ib_tcm_wr_if   tcm_wr;  // core writes granted into the TCMs
  // Port set 1 of the split-lock pair (IB_TB_LS build): its interfaces and complex 1's probes, in
  // the same fields (null in the ib_top build). Its debug port and debug reset are dummies (the
  // pair's APB port and debug reset are port set 0's); dc_bd, ic_bd and tcm_wr are null.
  ib_tb_vifs             p1;

endclass : ib_tb_vifs
