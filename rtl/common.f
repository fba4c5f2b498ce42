// Common cells, simulation file list (behavioral models of the RAM macros included).
// ib_axi_id_timeout imports ib_pkg: read the packages (rtl/pkg) first.
// Paths are relative to the repository root (read with -f from there).
+incdir+rtl/common/tech
rtl/common/ib_tech_pkg.sv
rtl/common/ib_secded_pkg.sv
rtl/common/tech/fakeram7_128x64.sv
rtl/common/tech/fakeram7_2048x39.sv
rtl/common/tech/fakeram7_256x256.sv
rtl/common/tech/fakeram7_256x32.sv
rtl/common/tech/fakeram7_256x34.sv
rtl/common/tech/fakeram7_64x21.sv
rtl/common/tech/fakeram7_64x25.sv
rtl/common/tech/fakeram7_64x256.sv
rtl/common/tech/fakeram7_64x28.sv
rtl/common/tech/fakeram_256x128.sv
rtl/common/tech/fakeram_256x64.sv
rtl/common/tech/fakeram_32x46.sv
rtl/common/tech/fakeram_512x8.sv
rtl/common/tech/fakeram_64x20.sv
rtl/common/tech/fakeram_64x22.sv
rtl/common/tech/fakeregfile_128x64.sv
rtl/common/tech/fakeregfile_32x46.sv
rtl/common/tech/fakeregfile_64x64.sv
rtl/common/tech/ICGx1_ASAP7_75t_R.sv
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
