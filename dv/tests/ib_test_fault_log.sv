// ib_test_fault_log: error events through the fault collector's log, with program fault_log
// (see its header). Before the start the test flips one bit (a different data or check bit for
// each) in the twelve even words of ecc_words (one per 64-bit TCM word) and two bits in ecc_dbl, in the DTCM RAM by backdoor;
// the reference model keeps the written values (a corrected load returns them), and the
// double-bit word's load access fault is the expected answer of the memory. The fault-collector
// checker (ib_fault_checker, written from the specification) checks every record, counter,
// status and cause the program reads, the error answers and nmi_o, fault_o; this test also
// requires that it saw the twelve corrected and the uncorrected event, the two drops (queue of
// eight and the slots of the two DTCM event ports the loads use) and the eleven records popped,
// and prints its report.
class ib_test_fault_log extends ib_test_fault_base;

  function new(ib_tb_vifs vifs);
    super.new("fault_log", vifs);
    max_cycles = 100_000;
  endfunction

  task body();
    int              code;
    ib_mem_image     img;
    longint unsigned e0;
    reset_fault();
    img = load_fault_program("fault_log");
    if (errors.size() != 0) return;
    for (int k = 0; k < 12; k++) begin
      bit [31:0] a = img.sym("ecc_words") + 8 * k;
      env.loader.write_raw(a, env.loader.read_raw(a) ^ (39'h1 << (3 * k + 1)));
    end
    begin
      bit [31:0] a = img.sym("ecc_dbl");
      env.loader.write_raw(a, env.loader.read_raw(a) ^ 39'h1_0000_0001);  // data 0, check 0
      env.sb.ecc_fault_words.push_back(a);
    end
    e0 = env.fault_chk.model.n_events;
    run_program(max_cycles - 1000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(env.fault_chk.model.n_events - e0 == 13, $sformatf(
          "%0d events at the collector, 13 expected", env.fault_chk.model.n_events - e0));
    check(env.fault_chk.model.n_dropped == 2, $sformatf(
          "%0d events dropped by the model, 2 expected", env.fault_chk.model.n_dropped));
    check(env.fault_chk.model.n_popped == 11, $sformatf(
          "%0d records popped, 11 expected", env.fault_chk.model.n_popped));
    check(env.fault_chk.n_log_reads >= 30, "fewer than 30 log register reads checked");
    check(nmi_cycles.size() == 1, $sformatf("%0d NMIs taken, 1 expected", nmi_cycles.size()));
    note(env.fault_chk.report());
  endtask

endclass : ib_test_fault_log
