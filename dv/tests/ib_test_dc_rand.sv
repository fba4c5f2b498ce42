// ib_test_dc_rand: constrained-random programs with their data in AXI memory (ib_rand_prog with
// the AXI-memory segments) under the reference-model scoreboard, with the data master's memory
// model at random latency (1 to 40 cycles), reordering by ID, random backpressure and stalls on
// every channel. The working set (windows aliasing onto the same sets, plus a linear region of
// one and a half cache sizes) is larger than the D-cache, so dirty lines are evicted while later
// accesses hit under the miss. +RAND_PROGS=<n> programs (default 4), one profile each: balanced;
// eviction heavy (stores and loads only); atomics heavy; maintenance heavy (cache-block and
// whole-cache operations, a stretch with the D-cache disabled). Each program ends with a
// whole-cache flush; then every byte of the working set in the AXI memory model must equal the
// model's memory, and the data master must be idle. Over the run, at least one AXI-memory load
// must retire while a refill of another line and a write-back are both in flight (counted by
// ib_dc_checker). +RAND_FIRST=<p> starts at profile p.
class ib_test_dc_rand extends ib_test_base;

  localparam longint unsigned ProgCycles = 200_000;  // cycle limit of one program

  function new(ib_tb_vifs vifs);
    super.new("dc_rand", vifs);
    // Cycle limits about four times the longest run measured (make test-top-ftl-dc_rand, before
    // these limits: at most 45,000 cycles a program, 115,000 for the four; channel: 20,000 and
    // 71,000), so that a program that hangs fails here within the wall-clock limit of an
    // unoptimized build.
    max_cycles = 1_000_000;
  endfunction

  function void configure();
    ib_axi_mem_pkg::ib_axi_mem_cfg c = env.axi_d.cfg;
    c.lat_min      = 1;
    c.lat_max      = 40;
    c.b_lat_min    = 1;
    c.b_lat_max    = 30;
    c.ar_ready_pct = 60;
    c.aw_ready_pct = 60;
    c.w_ready_pct  = 70;
    c.r_gap_pct    = 20;
    c.stall_pct    = 2;
    c.stall_max    = 30;
    c.reorder      = 1'b1;
  endfunction

  function ib_gen_pkg::ib_rand_prog make(int unsigned profile);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h6000);
    g.n_segments  = 500;
    g.axi_base    = env.cfg.AxiMemBase + 32'h0010_0000 * (profile + 1);
    g.axi_way     = env.cfg.DcacheBytes / env.cfg.DcacheWays;
    g.axi_aliases = 2 * env.cfg.DcacheWays + 1;
    g.axi_window  = 512;
    g.axi_linear  = env.cfg.DcacheBytes + env.cfg.DcacheBytes / 2;
    g.w_axi       = 30;
    g.w_axi_amo   = 6;
    g.w_cbo       = 4;
    g.w_whole     = 1;
    case (profile % 4)
      1: begin
        g.allow_exc   = 1'b0;
        g.w_axi       = 80;
        g.w_axi_amo   = 0;
        g.w_cbo       = 0;
        g.w_whole     = 0;
        g.axi_window  = 128;
        g.axi_aliases = 3 * env.cfg.DcacheWays;
      end
      2: begin
        g.w_axi_amo = 30;
        g.w_cbo     = 6;
      end
      3: begin
        g.w_cbo   = 20;
        g.w_whole = 5;
      end
      default: ;
    endcase
    return g;
  endfunction

  // Every byte of the working set: AXI memory model against the reference model.
  function void compare_memory(ib_gen_pkg::ib_rand_prog g, int unsigned p);
    int unsigned        n_bad = 0;
    int unsigned        n_cmp = 0;
    bit          [31:0] lo = g.axi_base;
    bit          [31:0] hi = g.axi_base + g.axi_way * g.axi_aliases + g.axi_linear;
    for (bit [31:0] a = lo; a < hi; a++) begin
      if ((a - lo) < g.axi_way * g.axi_aliases && ((a - lo) % g.axi_way) >= g.axi_window) continue;
      n_cmp++;
      if (ib_env_pkg::ib_ref_axi_unknown_at(env.ref_inst, a) != 0) continue;
      if (env.ext_mem.read8(a) != ib_env_pkg::ib_ref_mem_read8_at(env.ref_inst, a)) begin
        if (n_bad < 4) begin
          fail($sformatf(
               "program %0d: after the final flush AXI memory byte %h holds %h, the model %h",
               p,
               a,
               env.ext_mem.read8(
                   a
               ),
               ib_env_pkg::ib_ref_mem_read8_at(
                   env.ref_inst, a
               )
               ));
        end
        n_bad++;
      end
    end
    note($sformatf("program %0d: %0d bytes of AXI memory compared, %0d differ", p, n_cmp, n_bad));
  endfunction

  task body();
    int unsigned n = 4;
    int unsigned first = 0;
    string       trace;
    void'($value$plusargs("RAND_PROGS=%d", n));
    void'($value$plusargs("RAND_FIRST=%d", first));
    if ($value$plusargs("TRACE=%s", trace)) env.sb.open_trace(trace);
    for (
        int unsigned p = first; p < first + n && errors.size() == 0 && env.failure() == ""; p++
    ) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         n0 = env.sb.n_insn;
      longint unsigned         r0 = env.axi_d.drv.n_reads;
      longint unsigned         w0 = env.axi_d.drv.n_writes;
      longint unsigned         h0 = env.dc_chk.n_hit_under_evict;
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      run_program(ProgCycles, code);
      if (errors.size() != 0 || env.failure() != "") break;
      clks(200);
      check(env.axi_d.drv.outstanding() == 0, "data master not idle after the program");
      compare_memory(g, p);
      note($sformatf(
           "program %0d: %0d instructions generated, %0d retired; %0d AXI reads, %0d writes; %0d loads retired under a refill and a write-back",
           p,
           g.n_insn,
           env.sb.n_insn - n0,
           env.axi_d.drv.n_reads - r0,
           env.axi_d.drv.n_writes - w0,
           env.dc_chk.n_hit_under_evict - h0
           ));
      check(env.sb.n_insn - n0 > 100, "fewer than 100 instructions retired");
      check(env.axi_d.drv.n_writes - w0 > 10, "fewer than 10 write-backs");
    end
    if (errors.size() == 0)
      check(env.dc_chk.n_hit_under_evict != 0,
            "no load retired under a refill and a write-back (dirty eviction under a miss)");
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_rand
