// ib_test_irq_dc_fencei: FENCE.I under interrupt handlers that store to cacheable memory,
// with program irq_dc_fencei under the reference-model scoreboard. The AXI memory answers a
// read 20 cycles after its address and B 10 cycles after the last W. Each handler makes the
// line of COUNT dirty; each of the six rounds makes 16 lines dirty and runs FENCE.I, then a
// marker store. Round 1 runs without interrupts; from its marker on the test raises the level
// source 1 at once, drops it at the handler's last store (PERIPH_REG) and raises it again
// Gap[r] cycles after that store (r the round the program is in, 1,500 cycles in round 2 down
// to 150 in round 6). Bound per round, from the D-cache and irq chapters (a clean walk visits
// the sets holding a dirty line, every way of each, and writes each dirty line back; a FENCE.I
// completes once the walk of the lines dirty at its last execution has ended before the next
// interrupt): from the round's last line store to its marker at most
//   Drain + W(17) + Takes * StallPerTake + Gap + 2 * TakeMax + W(1) + Commit
// with W(n) = WalkStart + n * (SetCost + WbCost), SetCost = 3 + 2 * ways, WbCost = copy (4) +
// beats + B latency + 6, Drain the store buffer's misses, Takes the takes possible during the
// first walk (Drain + W(17)) / Gap + 1; in round 1 Drain + W(16) + Commit. Also checked: every
// take's latency (irq_lat's count) at most 20 cycles and rise to MRET at most TakeMax; at each
// FENCE.I's retirement the AXI memory holds the round's 16 words and COUNT equals the handler
// runs so far (program facts, and the reference model's memory); the program's exit code 0.
class ib_test_irq_dc_fencei extends ib_test_irq_axi_base;

  localparam int unsigned NRound = 6;
  localparam int unsigned NLine = 16;
  localparam int unsigned LatTarget = 20;
  localparam int unsigned RLat = 20;
  localparam int unsigned BLat = 10;
  localparam int unsigned Gap[NRound] = '{0, 1500, 1000, 600, 300, 150};
  localparam int unsigned TakeMax = 120;  // rise to the handler's MRET retired
  localparam int unsigned StallPerTake = 8;  // the handler's D-cache accesses ahead of walk steps
  localparam int unsigned WalkStart = 8;  // grant to the first step, the answer "again"
  localparam int unsigned Commit = 20;  // hold end to the grant asked again, answer, ME to commit
  localparam bit [31:0] LineBase = 32'h8009_0000;
  localparam bit [31:0] CountAddr = 32'h800B_0000;

  bit              [31:0] fence_pc;
  bit              [31:0] marker_reg;
  int unsigned            n_marker;
  longint unsigned        marker_cycle [NRound];
  longint unsigned        last_st_cycle[NRound];
  longint unsigned        fence_cycle  [NRound];
  int unsigned            takes        [NRound];
  int unsigned            n_fence;
  bit                     stim_on;
  string                  mem_msg      [     $];

  function new(ib_tb_vifs vifs);
    super.new("irq_dc_fencei", vifs);
    max_cycles    = 400_000;
    drop_at_store = 1'b1;
  endfunction

  function void configure();
    set_axi_timing(RLat, BLat);
  endfunction

  function int unsigned walk_cost(int unsigned n);
    int unsigned beats = env.cfg.CacheLineBytes / (env.cfg.AxiDataWidth / 8);
    int unsigned set_cost = 3 + 2 * env.cfg.DcacheWays;
    int unsigned wb_cost = 4 + beats + BLat + 6;
    return WalkStart + n * (set_cost + wb_cost);
  endfunction

  // Misses of the stores still in the store buffer (round 1: write-allocate refills), serial.
  function int unsigned drain_cost();
    int unsigned beats = env.cfg.CacheLineBytes / (env.cfg.AxiDataWidth / 8);
    return (env.cfg.SbEntries + 1) * (RLat + beats + 12);
  endfunction

  function longint unsigned bound(int unsigned r);
    longint unsigned first;
    if (r == 0) return drain_cost() + walk_cost(NLine) + Commit;
    first = drain_cost() + walk_cost(NLine + 1);
    return first + (first / Gap[r] + 1) * StallPerTake + Gap[r] + 2 * TakeMax + walk_cost(
        1
    ) + Commit;
  endfunction

  function bit [31:0] ref_word(bit [31:0] a);
    bit [31:0] w;
    for (int b = 0; b < 4; b++) w[8*b+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(a + b);
    return w;
  endfunction

  // At the FENCE.I of round r: the round's words and COUNT in the AXI memory (they were stored
  // before the FENCE.I, the handlers' stores included), against the program and the model.
  function void check_memory(int unsigned r);
    for (int unsigned j = 0; j < NLine; j++) begin
      bit [31:0] a = LineBase + 32 * j;
      bit [31:0] exp = ((r + 1) << 16) | j;
      bit [31:0] got = env.ext_mem.read32(a);
      if (got != exp || ref_word(a) != exp) begin
        mem_msg.push_back($sformatf(
                          "round %0d: at FENCE.I AXI memory %h holds %h (program %h, model %h)",
                          r + 1,
                          a,
                          got,
                          exp,
                          ref_word(
                              a
                          )
                          ));
        return;
      end
    end
    if (env.ext_mem.read32(CountAddr) != n_ret || ref_word(CountAddr) != n_ret) begin
      mem_msg.push_back($sformatf(
                        "round %0d: at FENCE.I COUNT is %0d (model %0d) after %0d handler runs",
                        r + 1,
                        env.ext_mem.read32(
                            CountAddr
                        ),
                        ref_word(
                            CountAddr
                        ),
                        n_ret
                        ));
    end
  endfunction

  // The FENCE.I, the round's last line store and its marker; the device
  // drops its request at the handler's last store (drop_at_store).
  function void retired(ib_pkg::ib_retire_t r);
    if (r.pc == fence_pc && n_fence < NRound) begin
      fence_cycle[n_fence] = vifs.probe.cycle;
      check_memory(n_fence);
      n_fence++;
    end
    if (r.mem_valid && r.mem_we && r.mem_addr == LineBase + 32 * (NLine - 1) && n_marker < NRound)
      last_st_cycle[n_marker] = vifs.probe.cycle;
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_reg && n_marker < NRound) begin
      marker_cycle[n_marker] = vifs.probe.cycle;
      n_marker++;
    end
  endfunction

  // From the first marker to the last: one take at a time, raised Gap cycles after the last
  // handler store of the round the program is in.
  task stim();
    while (n_marker < 1 && env.failure() == "") clks(1);
    while (n_marker < NRound && env.failure() == "" && stim_on) begin
      int unsigned rd = n_marker;
      bit          ok;
      take_round(rd, LatTarget, TakeMax, ok);
      if (!ok) break;
      if (rd < NRound) takes[rd]++;
      while (cycle() < store_cycle + Gap[n_marker<NRound?n_marker : NRound-1] && n_marker < NRound)
      clks(1);
    end
  endtask

  task body();
    ib_mem_image img;
    int          code;
    load_irq_program("irq_dc_fencei", 0, img);
    if (errors.size() != 0) return;
    for (int unsigned j = 0; j < NLine; j++)
      for (int unsigned w = 0; w < 8; w++)
        write_behind(LineBase + 32 * j + 4 * w, InitWord + 4 * w);
    for (int unsigned w = 0; w < 8; w++) write_behind(CountAddr + 4 * w, 32'h0);
    fence_pc   = img.sym("fence_pc");
    marker_reg = env.cfg.PeriphBase + 32'h28;
    worst_lat  = -1;
    worst_take = -1;
    stim_on    = 1'b1;
    fork
      watch();
      stim();
    join_none
    start_fetch();
    // A round over its bound is reported and the next rounds still run.
    for (int unsigned r = 0; r < NRound && env.failure() == ""; r++) begin
      longint unsigned t0 = cycle();
      longint unsigned d;
      while (n_marker <= r && cycle() - t0 < 50_000 && env.failure() == "") clks(1);
      if (n_marker <= r) begin
        fail($sformatf(
             "round %0d (gap %0d): marker not reached in 50,000 cycles, %0d takes meanwhile",
             r + 1,
             Gap[r],
             takes[r]
             ));
        break;
      end
      d = marker_cycle[r] - last_st_cycle[r];
      note($sformatf(
           "round %0d (gap %0d): marker %0d cycles after its last store (bound %0d), %0d takes",
           r + 1,
           Gap[r],
           d,
           bound(
               r
           ),
           takes[r]
           ));
      check(d <= bound(r), $sformatf(
            "round %0d: marker %0d cycles after the last line store > bound %0d", r + 1, d, bound(r)
            ));
    end
    stim_on = 1'b0;
    env.irq.drv.set_irq(1, 1'b0);
    foreach (mem_msg[i]) fail(mem_msg[i]);
    if (errors.size() != 0 || env.failure() != "") return;
    check(n_fence == NRound, $sformatf("%0d FENCE.I retired, expected %0d", n_fence, NRound));
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    note($sformatf(
         "worst latency %0d cycles over %0d takes (target %0d), worst take %0d cycles",
         worst_lat,
         n_entry,
         LatTarget,
         worst_take
         ));
  endtask

endclass : ib_test_irq_dc_fencei
