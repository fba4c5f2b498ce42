// ib_irq_pkg: interrupt and NMI agent.
package ib_irq_pkg;

  `include "ib_irq_driver.sv"
  `include "ib_irq_monitor.sv"
  `include "ib_irq_agent.sv"

endpackage : ib_irq_pkg
