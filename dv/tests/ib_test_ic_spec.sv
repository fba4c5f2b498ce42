// ib_test_ic_spec: program ic_spec (code in AXI memory): no speculative bus read of the AXI
// instruction master. From the architecture's speculation rules: no read for a fetch the PMP
// denies (den1 behind a mispredicted branch, den2 behind an ECALL, both PMP-denied 64-byte
// regions in AXI memory), and no fetch from the AXI device region that is not the oldest thing
// in flight (dev_wrong1 behind a mispredicted branch, dev_wrong2 behind an ECALL, in the
// device region). On the instruction master's monitor, no read may fall into any of the four
// regions, and at most one device read may be outstanding at a time. The device code around
// them runs (the program's checks and the reference model's, at every retirement). Printed:
// the fetch rate of straight-line device code, the mcycle difference over the call of dev_lin
// (DEV_N + 2 instructions, result word 1) per instruction and per 64-bit block.
class ib_test_ic_spec extends ib_test_ic_base;

  localparam int unsigned DevN = 32;  // additions of dev_lin (DEV_N of the program)
  localparam int unsigned RegionBytes = 64;

  int unsigned dev_outstanding;
  int unsigned dev_max_outstanding;

  function new(ib_tb_vifs vifs);
    super.new("ic_spec", "ic_spec", vifs);
  endfunction

  // Device reads outstanding on m_axi_i, from the pins: an address handshake into the device
  // region opens one, its beat with RLAST closes it (device reads use IDs of their own buffer).
  local bit dev_id[16];

  function void on_cycle();
    if (vifs.axi_i.arvalid === 1'b1 && vifs.axi_i.arready === 1'b1 && ib_pkg::ib_region(
            env.cfg, vifs.axi_i.araddr
        ) == ib_pkg::REGION_AXIDEV) begin
      dev_id[vifs.axi_i.arid] = 1'b1;
      dev_outstanding++;
      if (dev_outstanding > dev_max_outstanding) dev_max_outstanding = dev_outstanding;
    end
    if (vifs.axi_i.rvalid === 1'b1 && vifs.axi_i.rready === 1'b1 && vifs.axi_i.rlast === 1'b1 &&
        dev_id[vifs.axi_i.rid]) begin
      dev_id[vifs.axi_i.rid] = 1'b0;
      dev_outstanding--;
    end
  endfunction

  local function void no_reads(string name, string what);
    bit          [31:0] lo = sym(name);
    int unsigned        n = env.ifetch_mon.reads_in(lo, RegionBytes, 0, ~64'd0);
    check(n == 0, $sformatf("%0d reads of %s at %h (%s)", n, name, lo, what));
  endfunction

  function void final_checks();
    real cycles = real'(result(1));
    check(sym("den1") % RegionBytes == 0 && sym("den2") % RegionBytes == 0,
          "den1 and den2 are not aligned to their PMP regions");
    check(sym("dev_wrong1") % 8 == 0 && sym("dev_wrong2") % 8 == 0,
          "dev_wrong1 and dev_wrong2 do not start a fetch block");
    no_reads("den1", "PMP-denied, behind a mispredicted branch");
    no_reads("den2", "PMP-denied, behind an ECALL");
    no_reads("dev_wrong1", "device region, behind a mispredicted branch");
    no_reads("dev_wrong2", "device region, behind an ECALL");
    check(dev_max_outstanding == 1, $sformatf(
          "%0d device reads outstanding at once (one expected)", dev_max_outstanding));
    check(result(1) != 0, "no fetch-rate figure (result word 1)");
    note($sformatf(
         "device fetch: dev_lin (%0d instructions, %0d blocks) in %0d cycles: %.2f %s",
         DevN + 2,
         (DevN + 2) / 2,
         result(
             1
         ),
         cycles / real'(DevN + 2),
         $sformatf(
             "cycles per instruction, %.2f per block", cycles * 2.0 / real'(DevN + 2)
         )
         ));
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    run_ic();
  endtask

endclass : ib_test_ic_spec
