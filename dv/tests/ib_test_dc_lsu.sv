// ib_test_dc_lsu: the path between the load-store unit and the D-cache under back-to-back loads.
// Constrained-random programs (ib_rand_prog with the AXI-memory segments and its dense
// load-store segments, w_axi_dense) with their data in cacheable AXI memory, D-cache on, under
// the reference-model scoreboard (every load's value, every retired instruction): pointer chains
// (`lw p, 0(p)`, each load's address the previous load's data) through pointer areas that map
// onto the same sets as two data windows, so a load in EX waits behind an older load in ME that
// hits, misses or is answered from the fill buffer; loads of the same set with another tag back
// to back (miss under miss, evictions of dirty lines); stores followed at once by loads of the
// same word (full coverage, partial overlap, another byte of the word); loads paired with a long
// divide or a multiply (EX held for tens of cycles with the load in it) behind a chain load in
// ME; loads behind a branch and behind a faulting load (their reads flushed in flight); AMOs,
// LR/SC, cbo.clean/flush/inval and FENCE between a store and a load of the block; with the
// generator's other segments (AXI loads and stores, whole-cache operations, divides, traps)
// between them. The working set is larger than the D-cache in both configurations.
// Programs (+RAND_PROGS=<n>, default 4, 8 with an ITCM under 24 KiB; +RAND_FIRST=<p>), one
// data-master memory timing each (program p: timing p mod 4):
// 0 fast answers (latency 1 to 3, no backpressure: fills end while the next load is in EX);
// 1 random latency 1 to 40 with reordering, backpressure and stalls; 2 divide and multiply
// pairs, latency 10 to 60, B latency up to 40 (write-backs racing loads), stalls; 3 atomics and
// cache-block operations, latency 1 to 12, backpressure. Each program ends with a whole-cache
// flush; then every byte of the working set (data windows, pointer areas, linear region) in the
// AXI memory model must equal the reference model's and the data master must be idle.
class ib_test_dc_lsu extends ib_test_base;

  // Cycle limits: about six times the longest program measured (make test-top-ftl-dc_lsu: at
  // most 49,000 cycles a program, 142,000 for the four; channel: 29,000 and 75,000 for four) and
  // ten times the whole run, so that a hang fails here within the wall-clock limit.
  localparam longint unsigned ProgCycles = 300_000;  // cycle limit of one program
  localparam int unsigned PtrBytes = 256;  // pointer area of every alias window

  function new(ib_tb_vifs vifs, string name = "dc_lsu");
    super.new(name, vifs);
    max_cycles = 1_500_000;
  endfunction

  // Data-master memory timing of program p.
  function void mem_timing(int unsigned p);
    ib_axi_mem_pkg::ib_axi_mem_cfg c = env.axi_d.cfg;
    c.reorder   = 1'b1;
    c.stall_max = 30;
    case (p % 4)
      0: begin
        c.lat_min      = 1;
        c.lat_max      = 3;
        c.b_lat_min    = 1;
        c.b_lat_max    = 3;
        c.ar_ready_pct = 100;
        c.aw_ready_pct = 100;
        c.w_ready_pct  = 100;
        c.r_gap_pct    = 0;
        c.stall_pct    = 0;
      end
      1: begin
        c.lat_min      = 1;
        c.lat_max      = 40;
        c.b_lat_min    = 1;
        c.b_lat_max    = 30;
        c.ar_ready_pct = 60;
        c.aw_ready_pct = 60;
        c.w_ready_pct  = 70;
        c.r_gap_pct    = 20;
        c.stall_pct    = 2;
      end
      2: begin
        c.lat_min      = 10;
        c.lat_max      = 60;
        c.b_lat_min    = 5;
        c.b_lat_max    = 40;
        c.ar_ready_pct = 80;
        c.aw_ready_pct = 50;
        c.w_ready_pct  = 60;
        c.r_gap_pct    = 30;
        c.stall_pct    = 1;
      end
      default: begin
        c.lat_min      = 1;
        c.lat_max      = 12;
        c.b_lat_min    = 1;
        c.b_lat_max    = 12;
        c.ar_ready_pct = 70;
        c.aw_ready_pct = 70;
        c.w_ready_pct  = 80;
        c.r_gap_pct    = 15;
        c.stall_pct    = 0;
      end
    endcase
  endfunction

  virtual function ib_gen_pkg::ib_rand_prog make(int unsigned p);
    ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h6000);
    g.n_segments  = 400;
    g.axi_base    = env.cfg.AxiMemBase + 32'h0010_0000 * (p % 4 + 1);
    g.axi_way     = env.cfg.DcacheBytes / env.cfg.DcacheWays;
    g.axi_aliases = 2 * env.cfg.DcacheWays + 1;
    g.axi_window  = 512;
    g.axi_ptrs    = PtrBytes;
    g.axi_linear  = env.cfg.DcacheBytes / 2;
    g.w_axi_dense = 60;
    g.w_axi       = 10;
    g.w_axi_amo   = 2;
    g.w_cbo       = 2;
    g.w_whole     = 1;
    g.w_rvc       = 4;
    g.w_csr       = 2;
    case (p % 4)
      0:       g.allow_exc = 1'b0;
      2: begin
        g.w_muldiv = 20;
        g.w_lineup = 12;
      end
      3: begin
        g.w_axi_amo = 10;
        g.w_cbo     = 10;
        g.w_whole   = 3;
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
      if ((a - lo) < g.axi_way * g.axi_aliases &&
          ((a - lo) % g.axi_way) >= g.axi_window + g.axi_ptrs)
        continue;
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

  // Started once before the first program (interrupt stimulus in the derived test).
  virtual task start_stimulus();
  endtask

  // Runs one program to its end; the derived test enables its stimulus around it.
  virtual task run_one(int unsigned p, output int code);
    run_program(ProgCycles, code);
  endtask

  // Checks after each program and at the end (derived tests add theirs).
  virtual function void program_done(int unsigned p);
  endfunction

  virtual function void all_done();
  endfunction

  task body();
    // Four programs, eight where the ITCM holds less than the generator's code limit (channel:
    // a third of the code per program).
    int unsigned n = (env.cfg.ItcmBytes < 32'h6000) ? 8 : 4;
    int unsigned first = 0;
    string       trace;
    void'($value$plusargs("RAND_PROGS=%d", n));
    void'($value$plusargs("RAND_FIRST=%d", first));
    if (n > 8) max_cycles = max_cycles * n / 8;
    if ($value$plusargs("TRACE=%s", trace)) env.sb.open_trace(trace);
    start_stimulus();
    for (
        int unsigned p = first; p < first + n && errors.size() == 0 && env.failure() == ""; p++
    ) begin
      ib_gen_pkg::ib_rand_prog g = make(p);
      ib_mem_image             img = g.generate_program();
      int                      code;
      longint unsigned         n0 = env.sb.n_insn;
      longint unsigned         c0 = env.sb.n_checked;
      longint unsigned         r0 = env.axi_d.drv.n_reads;
      longint unsigned         w0 = env.axi_d.drv.n_writes;
      longint unsigned         h0 = env.dc_chk.n_hit_under_evict;
      longint unsigned         t0 = cycle();
      mem_timing(p);
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      run_one(p, code);
      if (errors.size() != 0 || env.failure() != "") break;
      clks(200);
      check(env.axi_d.drv.outstanding() == 0, "data master not idle after the program");
      compare_memory(g, p);
      note($sformatf(
           "program %0d: %0d instructions generated, %0d retired (%0d records checked), %0d cycles",
           p,
           g.n_insn,
           env.sb.n_insn - n0,
           env.sb.n_checked - c0,
           cycle() - t0
           ));
      note($sformatf(
           "program %0d: %0d AXI reads, %0d writes, %0d loads under a refill and a write-back",
           p,
           env.axi_d.drv.n_reads - r0,
           env.axi_d.drv.n_writes - w0,
           env.dc_chk.n_hit_under_evict - h0
           ));
      check(env.sb.n_insn - n0 > 1000, "fewer than 1000 instructions retired");
      check(env.axi_d.drv.n_reads - r0 > 50, "fewer than 50 AXI reads (refills)");
      check(env.axi_d.drv.n_writes - w0 > 10, "fewer than 10 write-backs");
      program_done(p);
    end
    if (errors.size() == 0) all_done();
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_lsu
