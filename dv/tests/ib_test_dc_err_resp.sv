// ib_test_dc_err_resp: with dc_err, both responses (SLVERR and DECERR) on each path of the D-cache
// and the AXI4 data master: this test answers the other response of dc_err's cases (a load's
// later refill beat, an AMO's refill, a write-back's B, a store's refill, an uncached store's B,
// an uncached load) and adds a store refill with an error on a later beat only and the
// write-back of an evicted dirty line, with program dc_err_resp (cases in its header) under the
// reference-model scoreboard. One error rule of the AXI memory model per case; the scoreboard
// accepts an access fault only at an access whose burst got the error; the program checks mcause
// and mtval of each precise fault and that the imprecise cases do not trap. Every rule must have
// been used, no event lost, and the error events must be the injected ones (source AXI_D, kind
// BUS, at the case's line): uncorrected for the later read beat, the AMO refill and the uncached
// load; fatal for the write-backs, the store refills and the uncached store (D-cache
// specification, data master events).
class ib_test_dc_err_resp extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_err_resp", vifs);
    max_cycles = 300_000;
  endfunction

  task body();
    bit [31:0] eb = DcBase + 32'h2800;
    ib_axi_mem_pkg::ib_axi_mem_cfg c = env.axi_d.cfg;
    ib_pkg::ib_err_class_e cls[8] = '{
        ib_pkg::ECLS_UNCORRECTED,
        ib_pkg::ECLS_UNCORRECTED,
        ib_pkg::ECLS_FATAL,
        ib_pkg::ECLS_FATAL,
        ib_pkg::ECLS_FATAL,
        ib_pkg::ECLS_FATAL,
        ib_pkg::ECLS_FATAL,
        ib_pkg::ECLS_UNCORRECTED
    };
    exp_event_t exp[$];
    c.add_err_rule(1'b0, eb + 32'h000, 32, ib_pkg::AXI_RESP_DECERR, 1, 1);
    c.add_err_rule(1'b0, eb + 32'h040, 32, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b1, eb + 32'h080, 32, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b0, eb + 32'h0c0, 32, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b0, eb + 32'h100, 32, ib_pkg::AXI_RESP_SLVERR, 1, 2);
    c.add_err_rule(1'b1, eb + 32'h140, 32, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b1, eb + 32'h180, 32, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b0, eb + 32'h1c0, 32, ib_pkg::AXI_RESP_DECERR);
    foreach (c.rules[i])
      expect_event(exp, c.rules[i].base, ib_pkg::ESRC_AXI_D, ib_pkg::EKIND_BUS, cls[i]);
    run_err_rules("dc_err_resp", 32'h2_0000, exp);
  endtask

endclass : ib_test_dc_err_resp
