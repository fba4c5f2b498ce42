// ib_test_dbg_absord: order of abstract memory writes against what follows them (run-control
// debug chapter, Abstract commands: a write is complete once its store is performed; the
// core's later accesses must see it), under the program dbg_absord with the reference-model
// scoreboard. The AXI memory answers a read ReadLat cycles after its address and B BLat cycles
// after the last W (slower than the APB round trips between two commands), so a write's store
// waits in the D-cache (a write-allocate refill, a dirty victim's write-back, an uncached
// posted store) for longer than a command takes. At each EBREAK halt (DCTRL.EBREAKM):
//  * sync1 (D-cache enabled): for each of eight missing lines a word write, at once a read of
//    the same word and a read of another word of the line; a write to a missing line of a
//    set whose ways the program made dirty, the same read back, and reads of the program's
//    words of that set; last a write to a missing line and the resume at once (the program's
//    first load after the EBREAK is of that word);
//  * sync2 (D-cache disabled): four word writes (uncached posted stores), each read back at once;
//    last a write and the resume (the program loads that word first).
// Every read is compared with the reference model (which takes every write) and with the test's
// own table of the words written (the initial area, the program's stores, the debugger's
// writes); every command must end with ERR 0; the program's loads are checked by the
// scoreboard; the program's exit code 0. The scenario must be reached: at least MinPending
// writes of each phase, each followed at once by a same-word read, had their line read (sync1)
// or their AW (sync2) taken while the write command ran (the store waited for the memory).
class ib_test_dbg_absord extends ib_test_dc_base;

  localparam int unsigned ReadLat = 120;
  localparam int unsigned BLat = 100;
  localparam int unsigned MinPending = 4;

  ib_dbg_ops dbg;
  bit [31:0] table_q[bit [31:0]];  // the test's own value of each word written
  longint unsigned ar_cycle[bit [31:0]];  // per line: the cycle of its last AR handshake
  longint unsigned aw_cycle[bit [31:0]];  // per line: the cycle of its last AW handshake
  int unsigned n_pending[2];  // writes whose line read or AW came while the command ran

  task watch_bus();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1)
        ar_cycle[vifs.axi_d.araddr&~32'h1f] = cycle();
      if (vifs.axi_d.awvalid === 1'b1 && vifs.axi_d.awready === 1'b1)
        aw_cycle[vifs.axi_d.awaddr&~32'h1f] = cycle();
    end
  endtask

  // A write of phase ph started at cycle t0: counted when its line read (ph 0) or its AW (ph 1)
  // was taken while the command ran.
  function void note_pending(int unsigned ph, bit [31:0] addr, longint unsigned t0);
    bit [31:0] line = addr & ~32'h1f;
    if (ph == 0 && ar_cycle.exists(line) && ar_cycle[line] >= t0) n_pending[0]++;
    if (ph == 1 && aw_cycle.exists(line) && aw_cycle[line] >= t0) n_pending[1]++;
  endfunction

  function new(ib_tb_vifs vifs);
    super.new("dbg_absord", vifs);
    max_cycles = 1_000_000;
  endfunction

  function void configure();
    env.axi_d.cfg.lat_min      = ReadLat;
    env.axi_d.cfg.lat_max      = ReadLat;
    env.axi_d.cfg.b_lat_min    = BLat;
    env.axi_d.cfg.b_lat_max    = BLat;
    env.axi_d.cfg.ar_ready_pct = 100;
    env.axi_d.cfg.aw_ready_pct = 100;
    env.axi_d.cfg.w_ready_pct  = 100;
    env.axi_d.cfg.r_gap_pct    = 0;
    env.axi_d.cfg.stall_pct    = 0;
  endfunction

  function bit [31:0] table_word(bit [31:0] a);
    if (table_q.exists(a)) return table_q[a];
    return InitWord + (a - DcBase);
  endfunction

  task wr_word(bit [31:0] addr, bit [31:0] data, string what);
    bit [ 2:0] err;
    bit [31:0] unused;
    int        exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_write(addr, 4, data);
    dbg.mem_access(1'b1, addr, 2, data, unused, err);
    check(err == 0 && exp_err == 0, $sformatf(
          "%s: write %h = %h: ERR %0d (model %0d)", what, addr, data, err, exp_err));
    table_q[addr] = data;
  endtask

  task rd_word(bit [31:0] addr, string what);
    bit          [ 2:0] err;
    bit          [31:0] v;
    int unsigned        exp;
    int unsigned        pred;
    int                 exp_err;
    dbg.mem_access(1'b0, addr, 2, 32'h0, v, err);
    exp_err = ib_ref_dpi_pkg::ib_ref_dbg_mem_read(addr, 4, v, exp, pred);
    check(err == 0 && exp_err == 0, $sformatf(
          "%s: read %h: ERR %0d (model %0d)", what, addr, err, exp_err));
    check(pred != 0, $sformatf("%s: read %h: the model holds no value", what, addr));
    check(v == exp && v == table_word(addr), $sformatf(
          "%s: read %h at cycle %0d returned %h, model %h, written %h",
          what,
          addr,
          cycle(),
          v,
          exp,
          table_word(
              addr
          )
          ));
  endtask

  task sync1();
    int unsigned ways = env.cfg.DcacheWays;
    bit [31:0] way_bytes = env.cfg.DcacheWays == 0 ? 0 : 32'(env.cfg.DcacheBytes / ways);
    bit [31:0] v_line = DcBase + ways * way_bytes;
    longint unsigned t0;
    for (int unsigned k = 0; k < ways; k++) table_q[DcBase+k*way_bytes] = DcBase + k * way_bytes;
    for (int unsigned k = 0; k < 8; k++) begin
      bit [31:0] line = DcBase + 32'h100 + 32 * k;
      t0 = cycle();
      wr_word(line + 4 * k, 32'hd1a0_0000 | k, "sync1 missing line");
      note_pending(0, line + 4 * k, t0);
      rd_word(line + 4 * k, "sync1 same word");
      rd_word(line + 4 * ((k + 3) % 8), "sync1 other word of the line");
    end
    t0 = cycle();
    wr_word(v_line + 8, 32'hd1b0_0008, "sync1 dirty set");
    note_pending(0, v_line + 8, t0);
    rd_word(v_line + 8, "sync1 dirty set, same word");
    for (int unsigned k = 0; k < ways; k++) rd_word(DcBase + k * way_bytes, "sync1 victim word");
    wr_word(DcBase + 32'h200, 32'hd1c0_0200, "sync1 before the resume");
  endtask

  task sync2();
    for (int unsigned k = 0; k < 4; k++) begin
      longint unsigned t0 = cycle();
      wr_word(DcBase + 32'h400 + 4 * k, 32'hd2a0_0000 | k, "sync2 uncached");
      note_pending(1, DcBase + 32'h400 + 4 * k, t0);
      rd_word(DcBase + 32'h400 + 4 * k, "sync2 uncached, same word");
    end
    wr_word(DcBase + 32'h420, 32'hd2c0_0420, "sync2 before the resume");
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit                 ok;
    bit          [31:0] ctl = ib_dbg_ops::EbreakM;
    reset_dut();
    img = load_dc_program("dbg_absord");
    if (errors.size() != 0) return;
    init_axi(32'h8100);
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
      watch_bus();
    join_none
    dbg.wr_ok(ib_dbg_ops::Dctrl, ctl);
    start_fetch();
    dbg.wait_sync(img, "dbg_sync1", ok, 20000);
    if (!ok) return;
    sync1();
    dbg.resume_past(img.sym("dbg_sync1"), 1'b0, ctl);
    dbg.wait_sync(img, "dbg_sync2", ok, 40000);
    if (!ok) return;
    sync2();
    dbg.resume_past(img.sym("dbg_sync2"), 1'b0, ctl);
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    check(n_pending[0] >= MinPending && n_pending[1] >= MinPending, $sformatf(
          "writes that waited for the memory: %0d cached, %0d uncached, fewer than %0d",
          n_pending[0],
          n_pending[1],
          MinPending
          ));
    note($sformatf(
         "writes that waited for the memory: %0d cached (of 9), %0d uncached (of 4)",
         n_pending[0],
         n_pending[1]
         ));
    note($sformatf("%0d instructions in %0d cycles", env.sb.n_insn, cycle()));
  endtask

endclass : ib_test_dbg_absord
