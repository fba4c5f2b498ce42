// Common cells, synthesis file list: without the behavioral RAM macro models, which
// synthesis takes as liberty cells (read_liberty -lib) or black boxes.
// Paths are relative to the repository root (read with -f from there).
rtl/common/ib_tech_pkg.sv
rtl/common/ib_secded_pkg.sv
rtl/common/ib_ram_row_dec.sv
rtl/common/ib_ram_row_mux.sv
rtl/common/ib_ram_sp.sv
rtl/common/ib_ram_1r1w.sv
rtl/common/ib_clock_gate.sv
rtl/common/ib_secded_enc.sv
rtl/common/ib_secded_dec.sv
rtl/common/ib_parity.sv
rtl/common/ib_late_mux.sv
rtl/common/ib_fifo.sv
rtl/common/ib_spill_reg.sv
rtl/common/ib_arb_prio.sv
rtl/common/ib_arb_rr.sv
rtl/common/ib_lzc.sv
rtl/common/ib_sync.sv
rtl/common/ib_rst_sync.sv
rtl/common/ib_cdc_pulse.sv
rtl/common/ib_cdc_handshake.sv
rtl/common/ib_axi_id_timeout.sv
