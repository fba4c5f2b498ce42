// ib_test_irq_fencei: forward progress of FENCE.I under a steady interrupt load, with program
// irq_fencei (three rounds, each a start store, 2, 16 or 16 lines made dirty in the D-cache,
// FENCE.I, done store) under the reference-model scoreboard. The AXI memory answers a read
// 20 cycles after its address and B 10 cycles after the last W. From each start store the test
// raises the level source 1, drops it right after the edge at which the handler's store is on
// the peripheral port and raises it again 20 cycles after the handler's MRET retires (about one
// take every 60 cycles, slower than the take cost), until the round's done store retires: the
// interrupts already arrive when the FENCE.I starts. The FENCE.I must complete under that load:
// the done store within 60,000 cycles and 1,000 takes of the start store (the test's cycle
// watchdog for the round). At the done store the AXI memory must hold every word
// the round stored (word 0 and word 7 of each line: r << 16 | j, a fixed fact of the program),
// and the same as the reference model's memory.
class ib_test_irq_fencei extends ib_test_irq_axi_base;

  localparam longint unsigned RoundCycles = 60_000;
  localparam int unsigned RoundTakes = 1_000;
  localparam int unsigned NRounds = 3;
  localparam int unsigned RoundLines[NRounds] = '{2, 16, 16};
  localparam bit [31:0] LineBase = DcBase + 32'h1000;

  bit              [31:0] start_addr;
  bit              [31:0] done_addr;
  bit              [31:0] mret_lo;
  bit              [31:0] mret_hi;
  int unsigned            n_start;
  int unsigned            n_done;
  longint unsigned        done_cycle;
  int unsigned            n_mret;
  longint unsigned        mret_cycle;
  bit                     mem_ok     [NRounds];
  string                  mem_msg    [NRounds];

  function new(ib_tb_vifs vifs);
    super.new("irq_fencei", vifs);
    max_cycles    = 600_000;
    drop_at_store = 1'b1;
  endfunction

  function void configure();
    set_axi_timing(20, 10);
  endfunction

  // The words of round r in the AXI memory against the program's values and the model's memory.
  function void check_memory(int unsigned r);
    mem_ok[r] = 1'b1;
    for (int unsigned j = 0; j < RoundLines[r]; j++) begin
      for (int unsigned w = 0; w < 8; w += 7) begin
        bit [31:0] a = LineBase + 32 * j + 4 * w;
        bit [31:0] exp = ((r + 1) << 16) | j;
        bit [31:0] got = env.ext_mem.read32(a);
        bit [31:0] ref_w;
        for (int b = 0; b < 4; b++) ref_w[8*b+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(a + b);
        if (got != exp || ref_w != exp) begin
          mem_ok[r] = 1'b0;
          mem_msg[r] = $sformatf(
              "round %0d: AXI memory word %h holds %h at the done store (program %h, model %h)",
              r + 1,
              a,
              got,
              exp,
              ref_w
          );
          return;
        end
      end
    end
  endfunction

  // The handler's MRET, the start and done stores; the device drops its request at the
  // handler's store (drop_at_store).
  function void retired(ib_pkg::ib_retire_t r);
    if (r.pc >= mret_lo && r.pc < mret_hi && r.insn == 32'h3020_0073) begin
      n_mret++;
      mret_cycle = vifs.probe.cycle;
    end
    if (r.mem_valid && r.mem_we && r.mem_addr == start_addr) n_start++;
    if (r.mem_valid && r.mem_we && r.mem_addr == done_addr) begin
      if (n_done < NRounds) check_memory(n_done);
      n_done++;
      done_cycle = vifs.probe.cycle;
    end
  endfunction

  task body();
    ib_mem_image     img;
    int              code;
    int unsigned     takes[NRounds];
    longint unsigned dur  [NRounds];
    load_irq_program("irq_fencei", 32'h2000, img);
    if (errors.size() != 0) return;
    start_addr = img.sym("start");
    done_addr  = img.sym("done");
    mret_lo    = handler_pc;
    mret_hi    = img.sym("main");
    fork
      watch();
    join_none
    start_fetch();
    for (int unsigned r = 0; r < NRounds && env.failure() == "" && errors.size() == 0; r++) begin
      longint unsigned t0 = cycle();
      longint unsigned ts;
      while (n_start <= r && cycle() - t0 < 50_000 && env.failure() == "") clks(1);
      if (n_start <= r) begin
        fail($sformatf("round %0d: start store not reached", r + 1));
        break;
      end
      ts = cycle();
      // Interrupts until the done store: raised, dropped at the handler's store (watch), raised
      // again 20 cycles after the handler's MRET (after the last one, when a take that began
      // before the level fell follows).
      while (n_done <= r && takes[r] < RoundTakes && cycle() - ts < RoundCycles
             && env.failure() == "") begin
        int unsigned s0 = n_store;
        env.irq.drv.set_irq(1, 1'b1);
        while (n_store == s0 && cycle() - ts < RoundCycles && env.failure() == "") clks(1);
        if (n_store == s0) break;
        takes[r]++;
        while ((n_entry != n_mret || cycle() < mret_cycle + 20) && cycle() - ts < RoundCycles)
        clks(1);
      end
      env.irq.drv.set_irq(1, 1'b0);
      dur[r] = cycle() - ts;
      if (n_done <= r) begin
        fail($sformatf(
             "round %0d (%0d dirty lines): FENCE.I not completed within %0d cycles (%0d takes)",
             r + 1,
             RoundLines[r],
             dur[r],
             takes[r]
             ));
        break;
      end
      check(mem_ok[r], mem_msg[r]);
      note($sformatf(
           "round %0d (%0d dirty lines): FENCE.I done %0d cycles after the start store, %0d takes",
           r + 1,
           RoundLines[r],
           done_cycle - ts,
           takes[r]
           ));
    end
    if (errors.size() != 0 || env.failure() != "") return;
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    note($sformatf("%0d handler entries in all", n_entry));
  endtask

endclass : ib_test_irq_fencei
