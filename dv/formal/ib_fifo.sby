# Proof of ib_fifo: no overflow, no underflow, count consistent with the handshakes.
# Depth 3 (pointer wrap not at a power of two), registered (d3) and fall-through (d3ft);
# Depth 1 registered, Depth 4 fall-through.
[tasks]
d3
d3ft
d1
d4ft

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang -DSYNTHESIS -G Depth=3 --top ib_fifo_formal ib_fifo.sv ib_fifo_formal.sv
d3ft: read_slang -DSYNTHESIS -G Depth=3 -G FallThrough=1 --top ib_fifo_formal ib_fifo.sv \
d3ft:   ib_fifo_formal.sv
d1: read_slang -DSYNTHESIS -G Depth=1 --top ib_fifo_formal ib_fifo.sv ib_fifo_formal.sv
d4ft: read_slang -DSYNTHESIS -G Depth=4 -G FallThrough=1 --top ib_fifo_formal ib_fifo.sv \
d4ft:   ib_fifo_formal.sv
prep -top ib_fifo_formal

[files]
../../rtl/common/ib_fifo.sv
ib_fifo_formal.sv
