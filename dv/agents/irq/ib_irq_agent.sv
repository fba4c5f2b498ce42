// ib_irq_agent: interrupt and NMI driver and monitor.
class ib_irq_agent;

  ib_irq_driver  drv;
  ib_irq_monitor mon;

  function new(string name, virtual ib_irq_if vif);
    drv = new(name, vif);
    mon = new(name, vif);
  endfunction

  task run();
    drv.drive_idle();
    fork
      mon.run();
    join_none
  endtask

endclass : ib_irq_agent
