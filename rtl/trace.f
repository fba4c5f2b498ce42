// Instruction trace file list. Paths are relative to the repository root (read with -f), after
// the packages, common cells and the debug list (the trace unit uses the trigger definitions).
rtl/trace/ib_trace_pkg.sv
rtl/trace/ib_trace_in.sv
rtl/trace/ib_trace_pack.sv
rtl/trace/ib_trace_buf.sv
rtl/trace/ib_trace_regs.sv
rtl/trace/ib_trace.sv
