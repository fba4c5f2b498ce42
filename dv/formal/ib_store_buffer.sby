# Proof of ib_store_buffer (ftl: 4 entries, channel: 2): occupancy, drain order and forwarding
# against a reference queue with entry and commit counts, in every reachable state (abc pdr).
[tasks]
ftl
channel

[options]
mode prove

[engines]
abc pdr

[script]
ftl: read_slang -DSYNTHESIS -DFORMAL --top ib_store_buffer_formal ib_isa_pkg.sv ib_pkg.sv \
ftl:   ib_lsu_pkg.sv ib_store_buffer.sv ib_store_buffer_formal.sv
channel: read_slang -DSYNTHESIS -DFORMAL -G Channel=1 --top ib_store_buffer_formal \
channel:   ib_isa_pkg.sv ib_pkg.sv ib_lsu_pkg.sv ib_store_buffer.sv ib_store_buffer_formal.sv
prep -top ib_store_buffer_formal

[files]
../../rtl/pkg/ib_isa_pkg.sv
../../rtl/pkg/ib_pkg.sv
../../rtl/lsu/ib_lsu_pkg.sv
../../rtl/lsu/ib_store_buffer.sv
ib_store_buffer_formal.sv
