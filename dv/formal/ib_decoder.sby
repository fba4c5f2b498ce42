# Proof of ib_decoder's interface (pass-through fields, the original instruction word of the
# retirement record and mtval, the exception cause and tval) for any fetch instruction. The
# decoder is combinational: induction of depth 2 covers every input.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top ib_decoder_formal ib_isa_pkg.sv ib_pkg.sv \
  ib_fpu_pkg.sv ib_rvc_expand.sv ib_decoder_fp.sv ib_decoder.sv ib_decoder_formal.sv
prep -top ib_decoder_formal

[files]
../../rtl/pkg/ib_isa_pkg.sv
../../rtl/pkg/ib_pkg.sv
../../rtl/fpu/ib_fpu_pkg.sv
../../rtl/decode/ib_rvc_expand.sv
../../rtl/decode/ib_decoder_fp.sv
../../rtl/decode/ib_decoder.sv
ib_decoder_formal.sv
