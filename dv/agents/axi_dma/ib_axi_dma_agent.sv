// ib_axi_dma_agent: DMA master on the AXI slave port of ib_top: configuration, burst generator,
// driver and passive monitor on one virtual interface.
class ib_axi_dma_agent;

  ib_axi_dma_cfg    cfg;
  ib_axi_dma_seq    seq;
  ib_axi_dma_driver drv;
  ib_axi_monitor    mon;

  function new(string name, ib_axi_vif vif);
    cfg = new();
    seq = new();
    drv = new(name, vif, cfg);
    mon = new(name, vif);
  endfunction

  task run();
    seq.bus_bytes = drv.vif.bus_bytes;
    fork
      drv.run();
      mon.run();
    join_none
  endtask

endclass : ib_axi_dma_agent
