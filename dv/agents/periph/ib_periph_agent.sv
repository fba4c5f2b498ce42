// ib_periph_agent: register-file slave and monitor on the peripheral port of ib_top.
class ib_periph_agent;

  ib_periph_cfg     cfg;
  ib_periph_driver  drv;
  ib_periph_monitor mon;

  function new(string name, virtual ib_periph_if vif);
    cfg = new();
    drv = new(name, vif, cfg);
    mon = new(name, vif);
  endfunction

  task run();
    fork
      drv.run();
      mon.run();
    join_none
  endtask

endclass : ib_periph_agent
