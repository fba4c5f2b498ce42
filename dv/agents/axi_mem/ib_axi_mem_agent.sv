// ib_axi_mem_agent: memory-model slave for one AXI4 master port of ib_top: configuration,
// memory, responder (driver) and passive monitor on one virtual interface.
class ib_axi_mem_agent;

  ib_axi_mem_cfg    cfg;
  ib_axi_mem        mem;
  ib_axi_mem_driver drv;
  ib_axi_monitor    mon;

  function new(string name, ib_axi_vif vif, ib_axi_mem mem = null);
    cfg = new();
    if (mem != null) this.mem = mem;
    else this.mem = new();
    drv = new(name, vif, cfg, this.mem);
    mon = new(name, vif);
  endfunction

  task run();
    fork
      drv.run();
      mon.run();
    join_none
  endtask

endclass : ib_axi_mem_agent
