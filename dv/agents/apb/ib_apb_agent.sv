// ib_apb_agent: APB4 debug-port master and monitor.
class ib_apb_agent;

  ib_apb_driver  drv;
  ib_apb_monitor mon;

  function new(string name, virtual ib_apb_if vif);
    drv = new(name, vif);
    mon = new(name, vif);
  endfunction

  task run();
    drv.drive_idle();
    fork
      mon.run();
    join_none
  endtask

endclass : ib_apb_agent
