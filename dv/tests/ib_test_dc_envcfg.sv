// ib_test_dc_envcfg: cache-block operations in U-mode under menvcfg.CBCFE and menvcfg.CBIE
// (program dc_envcfg, cases in its header) under the reference-model scoreboard, which predicts
// the illegal-instruction traps from its menvcfg.
class ib_test_dc_envcfg extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_envcfg", vifs);
    max_cycles = 200_000;
  endfunction

  task body();
    reset_dut();
    void'(load_dc_program("dc_envcfg"));
    if (errors.size() != 0) return;
    init_axi(32'h1000);
    finish_program();
  endtask

endclass : ib_test_dc_envcfg
