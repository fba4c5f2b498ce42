// Interrupt controller and machine timer file list. Paths are relative to the repository root
// (read with -f), after the package and common-cell lists.
rtl/irq/ib_irq_ctrl_pkg.sv
rtl/irq/ib_irq_stack.sv
rtl/irq/ib_irq_tree.sv
rtl/irq/ib_irq_ctrl.sv
rtl/irq/ib_mtimer.sv
