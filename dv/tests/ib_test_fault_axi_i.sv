// ib_test_fault_axi_i: response timeouts of the AXI4 instruction master raised as NMIs by the
// fault collector, with program fault_axi_i (AXI_TIMEOUT 200; cases in its header). The test
// writes four leaf functions into AXI memory (both memory models) and sets the first-beat
// latency of their first fills: in the cycle the counter expires, one cycle later (twice: once
// with the NMI masked), and 1500 cycles late (a drop rule). A timeout model of the master's pins
// (ib_fault_axi_tmo) predicts each expiry and checks that no read starts on an outstanding or
// quarantined ID; the instruction-master monitor gets the same limit, so the scoreboard accepts
// the instruction access faults of the expired fills only. Checked besides the program's own
// checks and the fault-collector model: three expiries, one first beat in an expiry cycle (a
// normal response), three late responses ended; the instruction master's events at the
// collector are exactly the expiries (kind timeout, class fatal as the instruction cache chapter
// gives, address in the expired read's block, the cycle after the expiry); the call with the NMI
// masked took the instruction access fault; one NMI per expiry, those taken with the NMI enabled
// within the timeout plus 16 cycles of the read's last progress; the worst figure is printed.
class ib_test_fault_axi_i extends ib_test_fault_base;

  localparam int unsigned Limit = 200;
  localparam int unsigned Late = 1500;
  localparam bit [31:0] FnLate0 = 32'h8200_0100;
  localparam bit [31:0] FnExact = 32'h8200_0200;
  localparam bit [31:0] FnLate1 = 32'h8200_0300;
  localparam bit [31:0] FnLate2 = 32'h8200_0400;
  localparam bit [31:0] AddiA0 = 32'h05a0_0513;  // addi a0, zero, 0x5a
  localparam bit [31:0] Ret = 32'h0000_8067;  // jalr zero, 0(ra)

  ib_fault_axi_tmo tmo;

  function new(ib_tb_vifs vifs);
    super.new("fault_axi_i", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    ib_axi_mem_pkg::ib_axi_mem_cfg c = env.axi_i.cfg;
    // First beat latency + 1 cycles after the address handshake (R always ready, no stall).
    c.r_gap_pct = 0;
    c.stall_pct = 0;
    c.add_addr_latency(FnLate0, Limit);
    c.add_addr_latency(FnExact, Limit - 1);
    c.add_addr_latency(FnLate1, Limit);
    c.add_drop_rule(1'b0, FnLate2, 32, 1, Late);
    env.ifetch_mon.limit = Limit;
  endfunction

  function void patch_image(ib_mem_image img);
    img.write32(FnLate0, AddiA0);
    img.write32(FnLate0 + 4, Ret);
    img.write32(FnExact, AddiA0);
    img.write32(FnExact + 4, Ret);
    img.write32(FnLate1, AddiA0);
    img.write32(FnLate1 + 4, Ret);
    img.write32(FnLate2, AddiA0);
    img.write32(FnLate2 + 4, Ret);
  endfunction

  task body();
    int                    code;
    int unsigned           n_fault;
    ib_pkg::ib_err_class_e cls     [$];
    tmo = new("m_axi_i", vifs.axi_i, vifs.fault, ib_fault_pkg::FLT_INJ_AXI_I_TIMEOUT_BIT, Limit);
    reset_fault();
    void'(load_fault_program("fault_axi_i"));
    if (errors.size() != 0) return;
    fork
      tmo.run();
      watch_src(ib_pkg::ESRC_AXI_I);
    join_none
    run_program(max_cycles - 5000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    clks(2000);
    check_tmo_counts(tmo, env.axi_i.cfg, 3, 1);
    n_fault = result(0);
    note($sformatf(
         {
           "%0d of the 3 expired calls took the instruction access fault (the others ",
           "were interrupted by the NMI first and fetched again)"
         },
         n_fault
         ));
    foreach (tmo.exps[i]) cls.push_back(ib_pkg::ECLS_FATAL);
    check_tmo_events(tmo, src_ev, src_ev_t, cls, ~32'h7);
    check(n_fault >= 1, "the call with the NMI masked did not take the instruction access fault");
    // The first expiry happens with the NMI masked: its NMI is not measured.
    void'(check_tmo_nmi(tmo, Limit, 1));
    check_model();
  endtask

endclass : ib_test_fault_axi_i
