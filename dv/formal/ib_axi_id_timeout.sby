# Proof of ib_axi_id_timeout (two IDs, 32-bit counters, free limit below 15, free injection):
# expiry, outstanding and quarantine state of every ID equal a reference written from the
# cell's description, in every reachable state (abc pdr, unbounded).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL --top ib_axi_id_timeout_formal ib_isa_pkg.sv ib_pkg.sv \
  ib_axi_id_timeout.sv ib_axi_id_timeout_formal.sv
prep -top ib_axi_id_timeout_formal

[files]
../../rtl/pkg/ib_isa_pkg.sv
../../rtl/pkg/ib_pkg.sv
../../rtl/common/ib_axi_id_timeout.sv
ib_axi_id_timeout_formal.sv
