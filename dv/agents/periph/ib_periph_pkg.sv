// ib_periph_pkg: peripheral-port agent (register-file slave with late responses and errors).
package ib_periph_pkg;

  `include "ib_periph_txn.sv"
  `include "ib_periph_cfg.sv"
  `include "ib_periph_driver.sv"
  `include "ib_periph_monitor.sv"
  `include "ib_periph_agent.sv"

endpackage : ib_periph_pkg
