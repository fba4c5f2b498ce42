// ib_apb_pkg: APB4 debug-port agent.
package ib_apb_pkg;

  `include "ib_apb_txn.sv"
  `include "ib_apb_driver.sv"
  `include "ib_apb_monitor.sv"
  `include "ib_apb_agent.sv"

endpackage : ib_apb_pkg
