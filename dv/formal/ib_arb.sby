# Proof of ib_arb_rr and ib_arb_prio: one-hot grant, grant implies request, request implies
# grant, fixed priority order and round-robin fairness, for 1, 3, 4 and 5 requesters.
[tasks]
n1
n3
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n1: read_slang -DSYNTHESIS -G N=1 --top ib_arb_formal ib_arb_prio.sv ib_arb_rr.sv ib_arb_formal.sv
n3: read_slang -DSYNTHESIS -G N=3 --top ib_arb_formal ib_arb_prio.sv ib_arb_rr.sv ib_arb_formal.sv
n4: read_slang -DSYNTHESIS -G N=4 --top ib_arb_formal ib_arb_prio.sv ib_arb_rr.sv ib_arb_formal.sv
n5: read_slang -DSYNTHESIS -G N=5 --top ib_arb_formal ib_arb_prio.sv ib_arb_rr.sv ib_arb_formal.sv
prep -top ib_arb_formal

[files]
../../rtl/common/ib_arb_prio.sv
../../rtl/common/ib_arb_rr.sv
ib_arb_formal.sv
