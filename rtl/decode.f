// Decode and issue unit (DE and IS stages). Paths are relative to the repository root (read
// with -f from there). Needs the packages (rtl/pkg) and the common cells (common.f) before it.
rtl/decode/ib_rvc_expand.sv
rtl/decode/ib_decoder_fp.sv
rtl/decode/ib_decoder.sv
rtl/decode/ib_regfile.sv
rtl/decode/ib_issue.sv
rtl/decode/ib_idu.sv
