// ib_test_dc_resv: the LR/SC reservation on a line of AXI memory against maintenance operations
// and the hart's own writes (program dc_resv, cases in its header) under the reference-model
// scoreboard: architecture section 5 clears the reservation on eviction or maintenance of the
// reserved D-cache line, so an SC after a cbo.clean, cbo.flush or whole-cache clean fails.
class ib_test_dc_resv extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_resv", vifs);
    max_cycles = 200_000;
  endfunction

  task body();
    reset_dut();
    void'(load_dc_program("dc_resv"));
    if (errors.size() != 0) return;
    init_axi(32'h2_0000);
    finish_program();
  endtask

endclass : ib_test_dc_resv
