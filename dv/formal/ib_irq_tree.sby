# Proof of ib_irq_tree (ftl: 64 sources, channel: 16) against a plain scan for the eligible
# source of highest priority (lowest number among equals) above the running level. The tree is
# a pipeline without feedback, so k-induction over six steps covers every reachable state (the
# base case reaches three cycles past the warm-up of the reference).
[tasks]
ftl
channel

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
ftl: read_slang -DSYNTHESIS -DFORMAL --top ib_irq_tree_formal ib_isa_pkg.sv ib_pkg.sv \
ftl:   ib_irq_ctrl_pkg.sv ib_irq_tree.sv ib_irq_tree_formal.sv
channel: read_slang -DSYNTHESIS -DFORMAL -G Channel=1 --top ib_irq_tree_formal ib_isa_pkg.sv \
channel:   ib_pkg.sv ib_irq_ctrl_pkg.sv ib_irq_tree.sv ib_irq_tree_formal.sv
prep -top ib_irq_tree_formal

[files]
../../rtl/pkg/ib_isa_pkg.sv
../../rtl/pkg/ib_pkg.sv
../../rtl/irq/ib_irq_ctrl_pkg.sv
../../rtl/irq/ib_irq_tree.sv
ib_irq_tree_formal.sv
