// ib_test_dc_fill: a load to a line being filled, before and after its word has arrived, with
// program dc_fill (cases in its header) under the reference-model scoreboard, which checks the
// data, and the data master's memory model at a fixed read latency (+DC_LAT=<cycles>, default
// 20; no gaps, always ready, so the beats of a refill handshake in consecutive cycles). The test
// records the R beats of every refill and the retirement of the two loads of each pair (miss A,
// then B to the same line). Expected, from the D-cache specification (miss handling, refill): a
// read bound to the MSHR is answered from the fill buffer in the cycle after its word's beat has
// reached the MSHR (the critical word two cycles after its R handshake), or the cycle after its
// lookup when the beat is already there; B is looked up after A's answer. So B retires
// max(1, rB - rA) cycles after A, where rA and rB are the handshake cycles of their beats (rB - rA
// from the WRAP order of the burst), plus at most one cycle (the registered answer after a
// lookup). Every pair is checked and printed.
class ib_test_dc_fill extends ib_test_dc_base;

  localparam bit [31:0] FillBase = DcBase + 32'h7000;
  localparam int unsigned Pairs = 16;

  int unsigned lat = 20;
  longint unsigned beat_cycle[bit [31:0]][$];  // R beat handshakes per refilled line
  longint unsigned ret_cycle[bit [31:0]];  // first retirement of a load per word address

  function new(ib_tb_vifs vifs);
    super.new("dc_fill", vifs);
    max_cycles = 200_000;
    void'($value$plusargs("DC_LAT=%d", lat));
  endfunction

  function void configure();
    env.axi_d.cfg.set_fixed_latency(lat);
  endfunction

  task watch();
    ib_axi_pkg::ib_axi_vif        v = env.dc_chk.vif;
    bit                    [31:0] open_line          [16];
    forever begin
      @(posedge v.clk);
      if (v.rst_n !== 1'b1) continue;
      if (v.arvalid === 1'b1 && v.arready === 1'b1) open_line[v.arid] = v.araddr & ~32'h1f;
      if (v.rvalid === 1'b1 && v.rready === 1'b1) beat_cycle[open_line[v.rid]].push_back(cycle());
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind == ib_pkg::RET_INSN && r.mem_valid && !r.mem_we && !ret_cycle.exists(r.mem_addr))
          ret_cycle[r.mem_addr] = cycle();
      end
    end
  endtask

  task body();
    int unsigned bus = env.dc_chk.vif.bus_bytes;
    int unsigned beats = 32 / bus;
    int unsigned worst = 0;
    reset_dut();
    void'(load_dc_program("dc_fill"));
    if (errors.size() != 0) return;
    init_axi(32'h8000);
    fork
      watch();
    join_none
    finish_program();
    if (errors.size() != 0 || env.failure() != "") return;
    for (int unsigned i = 0; i < Pairs; i++) begin
      int unsigned        c = i / 4;
      bit          [31:0] line = FillBase + 32'h40 * i;
      int unsigned        off_a = (c == 2) ? 16 : 0;
      int unsigned        off_b = (c == 1) ? bus : (c == 2) ? 0 : 28;
      int unsigned        crit = off_a / bus;
      int unsigned        idx_b = (off_b / bus + beats - crit) % beats;
      longint unsigned r_a, r_b;
      int exp, got;
      string what;
      if (!beat_cycle.exists(line) || beat_cycle[line].size() != beats) begin
        fail($sformatf(
             "pair %0d: line %h refilled with %0d beats, expected one burst of %0d",
             i,
             line,
             beat_cycle.exists(
                 line
             ) ? beat_cycle[line].size() : 0,
             beats
             ));
        return;
      end
      if (!ret_cycle.exists(line + off_a) || !ret_cycle.exists(line + off_b)) begin
        fail($sformatf("pair %0d: a load of line %h did not retire", i, line));
        return;
      end
      r_a = beat_cycle[line][0];
      r_b = beat_cycle[line][idx_b];
      exp = (r_b - r_a > 1) ? int'(r_b - r_a) : 1;
      got = int'(ret_cycle[line+off_b]) - int'(ret_cycle[line+off_a]);
      what = $sformatf(
          "pair %0d (case %0d): B's beat %0d cycles after A's, B retired %0d cycles after A (expected %0d)",
          i,
          c,
          r_b - r_a,
          got,
          exp
      );
      note(what);
      if (got > exp + 1 || got < exp) fail(what);
      if (got - exp > int'(worst)) worst = got - exp;
    end
    note($sformatf("fill-buffer service: at most %0d cycles beyond the expected", worst));
  endtask

endclass : ib_test_dc_fill
