// ib_test_dc_err: SLVERR and DECERR on every path of the D-cache and the AXI4 data master, with
// program dc_err (cases in its header) under the reference-model scoreboard. One error rule of
// the AXI memory model per case hits the first burst of that access: a load's critical refill
// beat, every beat, a later beat, an AMO's refill, AXI device loads and stores, an uncached
// load, a write-back's B, a store's refill and an uncached store's B. The scoreboard accepts an
// access fault only at an access whose burst got the error; the program checks mcause and mtval
// of each precise fault and that the imprecise cases do not trap. Every rule must have been
// used, and the error events must be the injected ones: every event of source AXI_D, kind BUS,
// at the line of an injected error with its class (uncorrected for the precise cases and the
// later refill beat, fatal for the write-back, the store's refill and the uncached store), and
// at least one event per injected error.
class ib_test_dc_err extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_err", vifs);
    max_cycles = 300_000;
  endfunction

  task body();
    bit                            [31:0] eb = DcBase + 32'h2000;
    bit                            [31:0] dev = 32'h6000_1000;
    ib_axi_mem_pkg::ib_axi_mem_cfg        c = env.axi_d.cfg;
    exp_event_t                           exp                    [$];
    c.add_err_rule(1'b0, eb + 32'h000, 32, ib_pkg::AXI_RESP_SLVERR, 1, 0);
    c.add_err_rule(1'b0, eb + 32'h040, 32, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b0, eb + 32'h080, 32, ib_pkg::AXI_RESP_SLVERR, 1, 1);
    c.add_err_rule(1'b0, eb + 32'h0c0, 32, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b0, dev + 32'h000, 4, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b1, dev + 32'h040, 4, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b0, dev + 32'h080, 4, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b1, dev + 32'h0c0, 4, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b0, eb + 32'h100, 32, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b1, eb + 32'h140, 32, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b0, eb + 32'h180, 32, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b1, eb + 32'h1c0, 32, ib_pkg::AXI_RESP_DECERR);
    foreach (c.rules[i]) begin
      expect_event(exp, c.rules[i].base, ib_pkg::ESRC_AXI_D, ib_pkg::EKIND_BUS,
                   (i >= 9) ? ib_pkg::ECLS_FATAL : ib_pkg::ECLS_UNCORRECTED);
    end
    run_err_rules("dc_err", 32'h4000, exp);
  endtask

endclass : ib_test_dc_err
