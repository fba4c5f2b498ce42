// ib_test_idle: ib_top out of reset with fetch disabled and every agent idle except the APB
// debug master. Checks: the protocol checkers stay quiet; the AXI masters issue no request and
// the peripheral port none; the fault outputs stay low; every APB access to an unmapped debug
// offset (0x060 and up: run-control debug chapter, register map) completes within the driver's
// bound and answers PSLVERR.
class ib_test_idle extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("idle", vifs);
    max_cycles = 20_000;
  endfunction

  task body();
    ib_apb_pkg::ib_apb_txn t;
    reset_dut();
    // The debug reset (four debug-clock cycles) may outlast the core reset: the monitor ignores
    // transfers under reset, so start once it is released.
    while (vifs.dbg_cr.rst_n !== 1'b1) vifs.dbg_cr.wait_clks(1);
    vifs.dbg_cr.wait_clks(1);
    fork
      begin
        for (int i = 0; i < 16; i++) begin
          t       = new();
          t.write = $urandom % 2;
          t.addr  = 12'h060 + ((12'($urandom) % 12'hfa0) & 12'hffc);
          t.wdata = $urandom;
          t.strb  = 4'hf;
          env.apb.drv.transfer(t);
          check(!t.timed_out, $sformatf("APB %s: no pready", t.sprint()));
          check(t.slverr, $sformatf("APB %s: PSLVERR expected (unmapped offset)", t.sprint()));
        end
      end
      begin
        repeat (2000) begin
          clks(1);
          check(vifs.axi_i.arvalid !== 1'b1, "instruction master requested while idle");
          check(vifs.axi_d.arvalid !== 1'b1 && vifs.axi_d.awvalid !== 1'b1,
                "data master requested while idle");
          check(vifs.periph.req !== 1'b1, "peripheral request while idle");
          check(
              vifs.probe.fault === 1'b0 && vifs.probe.safe_state === 1'b0 &&
                vifs.probe.reset_req === 1'b0,
              "fault outputs not low");
          if (errors.size() != 0) break;
        end
      end
    join
    check(env.apb.mon.done_q.size() == 16, $sformatf(
          "APB monitor saw %0d transfers", env.apb.mon.done_q.size()));
  endtask

endclass : ib_test_idle
