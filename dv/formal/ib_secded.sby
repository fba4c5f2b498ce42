# Proof of the SECDED pair ib_secded_enc + ib_secded_dec (combinational: one step): for every
# 32-bit data word, no flip decodes clean, every single-bit flip of the 39-bit code word is
# corrected, every double-bit flip is detected as uncorrectable.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top ib_secded_formal ib_secded_pkg.sv ib_secded_enc.sv \
  ib_secded_dec.sv ib_secded_formal.sv
prep -top ib_secded_formal

[files]
../../rtl/common/ib_secded_pkg.sv
../../rtl/common/ib_secded_enc.sv
../../rtl/common/ib_secded_dec.sv
ib_secded_formal.sv
