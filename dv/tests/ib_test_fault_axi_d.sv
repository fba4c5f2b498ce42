// ib_test_fault_axi_d: response timeouts of the AXI4 data master raised as NMIs by the fault
// collector, with program fault_axi_d (AXI_TIMEOUT 200; cases in its header). The AXI memory
// model answers one burst per case 1500 cycles late (a load's refill, a store's refill, an
// uncached load, an AXI device store's B, a write-back's B) and gives the first beat of one more
// load's refill in the cycle its counter expires. A timeout model of the master's pins
// (ib_fault_axi_tmo, from the specification) predicts each expiry from the handshakes and checks
// that no transaction starts on an outstanding or quarantined ID. Checked besides the program's
// own checks (traps, NMI causes, records, counters), the reference-model scoreboard and the
// fault-collector model:
// * five expiries, one handshake in an expiry cycle (a normal response), five late responses
//   ended (dropped by the master: the ID is free again only after them);
// * the data master's events at the collector are exactly the expiries: kind timeout, in the
//   line of the expired transaction, class uncorrected for the precise cases and fatal for the
//   store's refill and the write-back (D-cache chapter, data master events);
// * one NMI per expiry, taken more than the timeout and at most the timeout plus 16 cycles after
//   the transaction's last progress; the worst figure is printed.
class ib_test_fault_axi_d extends ib_test_fault_base;

  localparam int unsigned Limit = 200;
  localparam int unsigned Late = 1500;
  localparam bit [31:0] DcBase = 32'h8100_0000;
  localparam bit [31:0] Tb = DcBase + 32'h1000;
  localparam bit [31:0] Dev = 32'h6000_2000;

  ib_fault_axi_tmo tmo;

  function new(ib_tb_vifs vifs);
    super.new("fault_axi_d", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    ib_axi_mem_pkg::ib_axi_mem_cfg c = env.axi_d.cfg;
    c.add_drop_rule(1'b0, Tb + 32'h000, 32, 1, Late);
    c.add_drop_rule(1'b0, Tb + 32'h040, 32, 1, Late);
    c.add_drop_rule(1'b0, Tb + 32'h080, 32, 1, Late);
    c.add_drop_rule(1'b1, Dev + 32'h000, 4, 1, Late);
    c.add_drop_rule(1'b1, Tb + 32'h100, 32, 1, Late);
    // First beat latency + 1 cycles after the address handshake (R always ready, no stall).
    c.add_addr_latency(Tb + 32'h140, Limit - 1);
    c.stall_pct = 0;
  endfunction

  // Expected class of a data-master timeout by the line of its transaction.
  function ib_pkg::ib_err_class_e exp_class(bit [31:0] addr);
    bit [31:0] line = addr & ~32'h1f;
    return (line == Tb + 32'h040 || line == Tb + 32'h100) ? ib_pkg::ECLS_FATAL :
        ib_pkg::ECLS_UNCORRECTED;
  endfunction

  task body();
    int code;
    tmo = new("m_axi_d", vifs.axi_d, vifs.fault, ib_fault_pkg::FLT_INJ_AXI_D_TIMEOUT_BIT, Limit);
    reset_fault();
    void'(load_fault_program("fault_axi_d"));
    if (errors.size() != 0) return;
    init_axi(DcBase, 32'h2000);
    fork
      tmo.run();
      watch_src(ib_pkg::ESRC_AXI_D);
    join_none
    run_program(max_cycles - 5000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    clks(2000);
    check_tmo_counts(tmo, env.axi_d.cfg, 5, 1);
    begin
      ib_pkg::ib_err_class_e cls[$];
      foreach (tmo.exps[i]) cls.push_back(exp_class(tmo.exps[i].addr));
      check_tmo_events(tmo, src_ev, src_ev_t, cls, ~32'h1f);
    end
    void'(check_tmo_nmi(tmo, Limit));
    check_model();
  endtask

endclass : ib_test_fault_axi_d
