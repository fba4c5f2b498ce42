# Proof of ib_lsu_seq's performed flag and device request handshake, every input free, in every
# reachable state (abc pdr).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top ib_lsu_seq_formal ib_isa_pkg.sv ib_pkg.sv ib_lsu_pkg.sv \
  ib_late_mux.sv ib_amo_alu.sv ib_lsu_seq.sv ib_lsu_seq_formal.sv
prep -top ib_lsu_seq_formal

[files]
../../rtl/pkg/ib_isa_pkg.sv
../../rtl/pkg/ib_pkg.sv
../../rtl/lsu/ib_lsu_pkg.sv
../../rtl/common/ib_late_mux.sv
../../rtl/lsu/ib_amo_alu.sv
../../rtl/lsu/ib_lsu_seq.sv
ib_lsu_seq_formal.sv
