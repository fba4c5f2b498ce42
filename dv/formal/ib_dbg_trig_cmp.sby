# Proof of ib_dbg_trig_cmp: every match kind equals its definition for all base, offset and
# TADDR values (combinational: one step).
[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top ib_dbg_trig_cmp_formal ib_isa_pkg.sv ib_pkg.sv ib_dbg_pkg.sv \
  ib_dbg_trig_pkg.sv ib_dbg_trig_cmp.sv ib_dbg_trig_cmp_formal.sv
prep -top ib_dbg_trig_cmp_formal

[files]
../../rtl/pkg/ib_isa_pkg.sv
../../rtl/pkg/ib_pkg.sv
../../rtl/debug/ib_dbg_pkg.sv
../../rtl/debug/ib_dbg_trig_pkg.sv
../../rtl/debug/ib_dbg_trig_cmp.sv
ib_dbg_trig_cmp_formal.sv
