// ib_test_irq_walk_wide: FENCE.I and the whole D-cache clean of mcachectl under interrupt
// handlers that make NH = 16 lines dirty at every take, with program irq_walk_wide under the
// reference-model scoreboard. The AXI memory answers a read 20 cycles after its address and B 10
// cycles after the last W. Each of the 24 rounds makes the program's 16 lines dirty, then runs
// FENCE.I (odd rounds) or a clean-all by mcachectl polled until DC_BUSY is clear (even rounds),
// then a marker store. Rounds 1 and 2 run without interrupts; from the second marker on the test
// raises the level source 1 two cycles after a write's AW handshake (a write-back of the walk
// of the round the program is in) once gap(r) cycles have passed since the last handler's store
// (1,800 cycles in rounds 3 to 10, 1,500 to round 18, then 1,200: some thirty times a take),
// and drops it at the handler's last store (PERIPH_REG); so each take falls into a walk. Bounds
// per round, from the D-cache and irq chapters
// (a clean walk visits the sets holding a dirty line, every way of each, and writes each dirty
// line back; a FENCE.I completes once the walk of the lines dirty at its last execution has
// ended before the next interrupt; a clean-all's walk runs to its end under the handlers, which
// only hold the polling loop), from the round's last line store to its marker:
//   FENCE.I: Drain + W(16 + NH) + Takes * StallPerTake + Gap + 2 * TakeMax + W(NH) + Commit
//   clean-all: Drain + W(16 + NH) + Takes * (StallPerTake + TakeMax) + Commit
// with W(n) = WalkStart + n * (SetCost + WbCost), SetCost = 3 + 2 * ways, WbCost = copy (4) +
// beats + B latency + 6, Takes = (Drain + W(16 + NH)) / Gap + 1; in rounds 1 and 2 Drain +
// W(16) + Commit. Also checked: takes in FENCE.I and in clean-all rounds (at least MinTakes
// each: the scenario was reached); every take's latency (irq_lat's count) at most 20 cycles and
// rise to MRET at most TakeMax; at each FENCE.I's retirement the AXI memory holds the round's 16
// words and the handler's NH words equal the handler runs so far; when the polling loop ends
// (DC_BUSY read clear) the AXI memory holds the round's 16 words (program facts, and the
// reference model's memory); the program's exit code 0.
class ib_test_irq_walk_wide extends ib_test_irq_axi_base;

  localparam int unsigned NRound = 24;
  localparam int unsigned MinTakes = 2;  // per kind of round
  localparam int unsigned NLine = 16;
  localparam int unsigned NH = 16;
  localparam int unsigned LatTarget = 20;
  localparam int unsigned RLat = 20;
  localparam int unsigned BLat = 10;
  localparam int unsigned TakeMax = 120 + 4 * NH;  // rise to the handler's MRET retired
  localparam int unsigned StallPerTake = 8 + 2 * NH;  // the handler's accesses ahead of steps
  localparam int unsigned WalkStart = 8;  // grant to the first step, the answer "again"
  localparam int unsigned Commit = 20;  // hold end to the grant asked again, answer, commit
  localparam bit [31:0] LineBase = DcBase + 32'h1000;
  localparam bit [31:0] HLineBase = DcBase + 32'h2200;

  bit              [31:0] fence_pc;
  bit              [31:0] poll_pc;
  bit              [31:0] marker_reg;
  int unsigned            n_marker;
  longint unsigned        marker_cycle [NRound];
  longint unsigned        last_st_cycle[NRound];
  int unsigned            takes        [NRound];
  int unsigned            n_sync;
  bit                     stim_on;
  string                  mem_msg      [     $];

  function new(ib_tb_vifs vifs);
    super.new("irq_walk_wide", vifs);
    max_cycles    = 400_000;
    drop_at_store = 1'b1;
  endfunction

  function void configure();
    set_axi_timing(RLat, BLat);
  endfunction

  function int unsigned gap(int unsigned r);
    if (r < 2) return 0;
    if (r < 10) return 1800;
    if (r < 18) return 1500;
    return 1200;
  endfunction

  function int unsigned walk_cost(int unsigned n);
    int unsigned beats = env.cfg.CacheLineBytes / (env.cfg.AxiDataWidth / 8);
    int unsigned set_cost = 3 + 2 * env.cfg.DcacheWays;
    int unsigned wb_cost = 4 + beats + BLat + 6;
    return WalkStart + n * (set_cost + wb_cost);
  endfunction

  function int unsigned drain_cost();
    int unsigned beats = env.cfg.CacheLineBytes / (env.cfg.AxiDataWidth / 8);
    return (env.cfg.SbEntries + 1) * (RLat + beats + 12);
  endfunction

  function longint unsigned bound(int unsigned r);
    longint unsigned first;
    longint unsigned n_takes;
    if (gap(r) == 0) return drain_cost() + walk_cost(NLine) + Commit;
    first   = drain_cost() + walk_cost(NLine + NH);
    n_takes = first / gap(r) + 1;
    if (r % 2 == 1) return first + n_takes * (StallPerTake + TakeMax) + Commit;
    return first + n_takes * StallPerTake + gap(r) + 2 * TakeMax + walk_cost(NH) + Commit;
  endfunction

  function bit [31:0] ref_word(bit [31:0] a);
    bit [31:0] w;
    for (int b = 0; b < 4; b++) w[8*b+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(a + b);
    return w;
  endfunction

  // At the FENCE.I or the end of the polling loop of round r: the round's words in the AXI
  // memory, and at a FENCE.I the handler's words, against the program and the model.
  function void check_memory(int unsigned r, bit handler_words);
    for (int unsigned j = 0; j < NLine; j++) begin
      bit [31:0] a = LineBase + 32 * j;
      bit [31:0] exp = ((r + 1) << 16) | j;
      bit [31:0] got = env.ext_mem.read32(a);
      if (got != exp || ref_word(a) != exp) begin
        mem_msg.push_back($sformatf(
                          "round %0d (%s): cycle %0d, AXI memory %h = %h (program %h, model %h)",
                          r + 1,
                          r % 2 == 0 ? "FENCE.I" : "clean-all",
                          vifs.probe.cycle,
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
    if (!handler_words) return;
    for (int unsigned k = 0; k < NH; k++) begin
      bit [31:0] a = HLineBase + 32 * k;
      if (env.ext_mem.read32(a) != n_ret || ref_word(a) != n_ret) begin
        mem_msg.push_back($sformatf(
                          "round %0d: at FENCE.I %h holds %0d (model %0d) after %0d handler runs",
                          r + 1,
                          a,
                          env.ext_mem.read32(
                              a
                          ),
                          ref_word(
                              a
                          ),
                          n_ret
                          ));
        return;
      end
    end
  endfunction

  function void retired(ib_pkg::ib_retire_t r);
    if ((r.pc == fence_pc || r.pc == poll_pc) && n_sync < NRound) begin
      check_memory(n_sync, r.pc == fence_pc);
      n_sync++;
    end
    if (r.mem_valid && r.mem_we && r.mem_addr == LineBase + 32 * (NLine - 1) && n_marker < NRound)
      last_st_cycle[n_marker] = vifs.probe.cycle;
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_reg && n_marker < NRound) begin
      marker_cycle[n_marker] = vifs.probe.cycle;
      n_marker++;
    end
  endfunction

  // From the second marker to the last: one take at a time, raised two cycles after a write's AW
  // handshake once gap(r) cycles have passed since the last handler store (r the round the
  // program is in).
  task stim();
    while (n_marker < 2 && env.failure() == "") clks(1);
    while (n_marker < NRound && env.failure() == "" && stim_on) begin
      int unsigned rd;
      bit          ok;
      @(posedge vifs.probe.clk);
      if (!(vifs.axi_d.awvalid === 1'b1 && vifs.axi_d.awready === 1'b1)) continue;
      if (n_store != 0 && cycle() < store_cycle + gap(n_marker)) continue;
      clks(2);
      if (n_marker >= NRound || !stim_on) break;
      rd = n_marker;
      take_round(rd, LatTarget, TakeMax, ok);
      if (!ok) break;
      if (rd < NRound) takes[rd]++;
    end
  endtask

  task body();
    ib_mem_image img;
    int          code;
    int unsigned kind_takes[2];
    load_irq_program("irq_walk_wide", 0, img);
    if (errors.size() != 0) return;
    for (int unsigned j = 0; j < NLine; j++)
      for (int unsigned w = 0; w < 8; w++)
        write_behind(LineBase + 32 * j + 4 * w, InitWord + 4 * w);
    for (int unsigned k = 0; k < NH; k++)
      for (int unsigned w = 0; w < 8; w++) write_behind(HLineBase + 32 * k + 4 * w, 32'h0);
    fence_pc   = img.sym("fence_pc");
    poll_pc    = img.sym("poll_done");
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
             "round %0d (%s, gap %0d): marker not reached in 50,000 cycles, %0d takes meanwhile",
             r + 1,
             r % 2 == 0 ? "FENCE.I" : "clean-all",
             gap(
                 r
             ),
             takes[r]
             ));
        break;
      end
      d = marker_cycle[r] - last_st_cycle[r];
      note($sformatf(
           "round %0d (%s, gap %0d): marker %0d cycles after its last store (bound %0d), %0d takes",
           r + 1,
           r % 2 == 0 ? "FENCE.I" : "clean-all",
           gap(
               r
           ),
           d,
           bound(
               r
           ),
           takes[r]
           ));
      kind_takes[r%2] += takes[r];
      check(d <= bound(r), $sformatf(
            "round %0d: marker %0d cycles after the last line store > bound %0d", r + 1, d, bound(r)
            ));
    end
    stim_on = 1'b0;
    env.irq.drv.set_irq(1, 1'b0);
    foreach (mem_msg[i]) fail(mem_msg[i]);
    if (errors.size() != 0 || env.failure() != "") return;
    check(n_sync == NRound, $sformatf(
          "%0d FENCE.I or polling ends retired, expected %0d", n_sync, NRound));
    check(kind_takes[0] >= MinTakes && kind_takes[1] >= MinTakes, $sformatf(
          "takes in FENCE.I rounds %0d, in clean-all rounds %0d: fewer than %0d",
          kind_takes[0],
          kind_takes[1],
          MinTakes
          ));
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

endclass : ib_test_irq_walk_wide
