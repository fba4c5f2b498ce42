// Execution units (ALU, multiplier, divider). Paths are relative to the repository root (read
// with -f from there). Needs the packages (rtl/pkg) and the common cells (common.f, for ib_lzc)
// before it.
rtl/exec/ib_alu_shift.sv
rtl/exec/ib_alu_bitmanip.sv
rtl/exec/ib_alu.sv
rtl/exec/ib_mul.sv
rtl/exec/ib_div.sv
