// ib_test_dc_base: common frame of the D-cache tests that run a program from dv/tests/cases with
// steps synchronized with the test (ib_dc_asm.h): the AXI-memory area DC_BASE initialized in the
// AXI memory model and the reference model (word at DC_BASE + o = 0x50000000 + o), the program's
// SYNC(n) seen on the retirement port (its store to dc_sync), the answer written into dc_ack by
// the DMA master through the AXI slave port, and checks of AXI memory blocks against expected
// words and of the number of write bursts per line; the error events of the D-cache and the data
// master (ib_dc_probe_if) against the expected ones; bit flips in the D-cache RAM models
// (ib_dc_bd_if).
virtual class ib_test_dc_base extends ib_test_base;

  // An expected error event: at least one event at the line with this source, kind and class.
  typedef struct {
    bit [31:0]             line;
    ib_pkg::ib_err_src_e   src;
    ib_pkg::ib_err_kind_e  kind;
    ib_pkg::ib_err_class_e cls;
    int unsigned           hits;
  } exp_event_t;

  localparam bit [31:0] DcBase = 32'h8100_0000;
  localparam bit [31:0] InitWord = 32'h5000_0000;

  bit [31:0] sync_addr;
  bit [31:0] ack_addr;
  int unsigned sync_q[$];  // values stored to dc_sync, in retirement order
  ib_pkg::ib_err_event_t events[$];  // error events seen by watch_events, in order
  longint unsigned n_multi;  // cycles with two or more events of one source

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
  endfunction

  // The AXI-memory area of the programs, in both memory models.
  function void init_axi(int unsigned bytes);
    for (bit [31:0] o = 0; o < bytes; o += 4) begin
      bit [31:0] w = InitWord + o;
      env.ext_mem.write32(DcBase + o, w);
      for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(DcBase + o + b, w[8*b+:8]);
    end
  endfunction

  // A word written behind the cache (a DMA input), in both memory models.
  function void write_behind(bit [31:0] addr, bit [31:0] w);
    env.ext_mem.write32(addr, w);
    for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(addr + b, w[8*b+:8]);
  endfunction

  task watch_sync();
    forever begin
      @(posedge vifs.probe.clk);
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (vifs.probe.rst_n === 1'b1 && r.kind == ib_pkg::RET_INSN && r.mem_valid &&
            r.mem_we && r.mem_addr == sync_addr)
          sync_q.push_back(r.mem_wdata);
      end
    end
  endtask

  // Loads the program, finds its synchronization words and starts it.
  function ib_mem_image start_program(string prog, int unsigned axi_bytes);
    ib_mem_image img = load_dc_program(prog);
    if (errors.size() != 0) return img;
    sync_addr = img.sym("dc_sync");
    ack_addr  = img.sym("dc_ack");
    init_axi(axi_bytes);
    fork
      watch_sync();
    join_none
    return img;
  endfunction

  // Waits for SYNC(n); 0 on time-out or failure.
  task wait_sync(int unsigned n, output bit ok, input longint unsigned limit = 200_000);
    longint unsigned t0 = cycle();
    ok = 1'b0;
    if (!vifs.probe.fetch_enable) start_fetch();
    while (cycle() - t0 < limit && env.failure() == "" && errors.size() == 0) begin
      if (env.sb.tohost_seen) begin
        fail($sformatf(
             "the program ended (exit code %0d) before SYNC(%0d)", env.sb.tohost_val >> 1, n));
        return;
      end
      if (sync_q.size() != 0) begin
        int unsigned v = sync_q.pop_front();
        if (v != n) begin
          fail($sformatf("SYNC(%0d) expected, the program stored %0d", n, v));
          return;
        end
        ok = 1'b1;
        return;
      end
      clks(1);
    end
    if (env.failure() == "" && errors.size() == 0) fail($sformatf("SYNC(%0d) not reached", n));
  endtask

  // Lets the program continue after SYNC(n).
  task ack(int unsigned n);
    ack_arg(n, 32'h0);
  endtask

  // The 32-byte block at addr in the AXI memory model holds tag + k in word k (initial: tag 0
  // means the initial words).
  function void check_block(string what, bit [31:0] addr, bit [31:0] tag);
    for (int unsigned k = 0; k < 8; k++) begin
      bit [31:0] exp = (tag == 0) ? InitWord + (addr - DcBase) + 4 * k : tag + k;
      bit [31:0] got = env.ext_mem.read32(addr + 4 * k);
      if (got != exp) begin
        fail($sformatf("%s: AXI memory word %h holds %h, expected %h", what, addr + 4 * k, got, exp
             ));
        return;
      end
    end
  endfunction

  function int unsigned writes_of(bit [31:0] addr);
    bit [31:0] line = addr & ~32'h1f;
    return env.axi_d.drv.line_writes.exists(line) ? env.axi_d.drv.line_writes[line] : 0;
  endfunction

  function void check_writes(string what, bit [31:0] addr, int unsigned n);
    int unsigned got = writes_of(addr);
    check(got == n, $sformatf("%s: line %h written %0d times, expected %0d", what, addr, got, n));
  endfunction

  // Write bursts of the line, in the order their address was accepted (memory model's log,
  // keep_log set).
  function void writes_to(bit [31:0] line, ref ib_axi_pkg::ib_axi_txn q[$]);
    foreach (env.axi_d.drv.log_q[i]) begin
      if (env.axi_d.drv.log_q[i].is_write && (env.axi_d.drv.log_q[i].addr & ~32'h1f) == line)
        q.push_back(env.axi_d.drv.log_q[i]);
    end
  endfunction

  // Every D-cache line of the area written back: each block matches the reference model.
  function void compare_area(string what, int unsigned bytes);
    for (bit [31:0] a = DcBase; a < DcBase + bytes; a++) begin
      if (ib_ref_dpi_pkg::ib_ref_axi_unknown(
              a
          ) == 0 && env.ext_mem.read8(
              a
          ) != ib_ref_dpi_pkg::ib_ref_mem_read8(
              a
          )) begin
        fail($sformatf(
             "%s: AXI memory byte %h holds %h, the model %h",
             what,
             a,
             env.ext_mem.read8(
                 a
             ),
             ib_ref_dpi_pkg::ib_ref_mem_read8(
                 a
             )
             ));
        return;
      end
    end
  endfunction

  // load_program with the retirement trace of +TRACE=<file>.
  function ib_mem_image load_dc_program(string prog);
    string trace;
    if ($value$plusargs("TRACE=%s", trace)) env.sb.open_trace(trace);
    return load_program(prog);
  endfunction

  // Runs to the end; the exit code must be 0.
  task finish_program(longint unsigned limit = 200_000);
    int code;
    run_program(limit, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
  endtask

  // Lets the program continue after SYNC(n) and passes it a word (dc_ack + 4, read by the
  // program after SYNC returns).
  task ack_arg(int unsigned n, bit [31:0] arg);
    bit        ok;
    bit [63:0] d  [$];
    if (env.dma.seq.bus_bytes == 8) begin
      d.push_back({arg, 32'(n)});
    end else begin
      // 32-bit slave port: the argument first, so that the program sees it with n.
      d.push_back(64'(arg));
      env.dma.drv.queue_write(env.dma.seq.write_words(ack_addr + 4, d, 4'h1));
      env.dma.drv.wait_idle(10_000, ok);
      d.delete();
      d.push_back(64'(n));
    end
    env.dma.drv.queue_write(env.dma.seq.write_words(ack_addr, d, 4'h1));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("DMA write of dc_ack (%0d, %h) did not complete", n, arg));
  endtask

  // Collects the error events of the D-cache and of the data master.
  task watch_events();
    forever begin
      @(posedge vifs.dc.clk);
      if (vifs.dc.rst_n !== 1'b1) continue;
      for (int unsigned p = 0; p < ib_pkg::IbErrDcDets; p++) begin
        if (vifs.dc.dc_err_valid[p] === 1'b1) note_event(vifs.dc.dc_err[p]);
      end
      for (int unsigned p = 0; p < ib_pkg::IbErrAxiDDets; p++) begin
        if (vifs.dc.axi_err_valid[p] === 1'b1) note_event(vifs.dc.axi_err[p]);
      end
      // Two events of one source in a cycle (each detector has its own port).
      if ($countones(vifs.dc.dc_err_valid) > 1 || $countones(vifs.dc.axi_err_valid) > 1) begin
        n_multi++;
      end
    end
  endtask

  local function void note_event(ib_pkg::ib_err_event_t ev);
    events.push_back(ev);
    note($sformatf(
         "error event: %s %s %s at %h", ev.src.name(), ev.kind.name(), ev.cls.name(), ev.addr));
  endfunction

  function void expect_event(ref exp_event_t q[$], input bit [31:0] addr,
                             input ib_pkg::ib_err_src_e src, input ib_pkg::ib_err_kind_e kind,
                             input ib_pkg::ib_err_class_e cls);
    exp_event_t e;
    e.line = addr & ~32'h1f;
    e.src  = src;
    e.kind = kind;
    e.cls  = cls;
    e.hits = 0;
    q.push_back(e);
  endfunction

  // Every event collected is one of exp (the first entry of its line; a tag parity event may
  // carry the address rebuilt from the flipped tag, so it matches a parity entry of the same
  // set) with that entry's source, kind and class, and every entry has one event or more.
  function void check_events(exp_event_t exp[$]);
    bit [31:0] set_mask = (env.cfg.DcacheBytes / env.cfg.DcacheWays - 1) & ~32'h1f;
    if (!vifs.dc.connected) begin
      fail("the D-cache error-event ports are not connected (IB_TB_DC_EVENTS)");
      return;
    end
    foreach (events[i]) begin
      ib_pkg::ib_err_event_t ev = events[i];
      int                    k = -1;
      foreach (exp[j]) begin
        if (k < 0 && (exp[j].line == (ev.addr & ~32'h1f) ||
                      (ev.kind == ib_pkg::EKIND_PARITY && exp[j].kind == ib_pkg::EKIND_PARITY &&
                       ((exp[j].line ^ ev.addr) & set_mask) == 0)))
          k = j;
      end
      if (k < 0 || ev.src != exp[k].src || ev.kind != exp[k].kind || ev.cls != exp[k].cls) begin
        fail($sformatf(
             "unexpected error event: source %s kind %s class %s address %h",
             ev.src.name(),
             ev.kind.name(),
             ev.cls.name(),
             ev.addr
             ));
        return;
      end
      exp[k].hits++;
    end
    foreach (exp[j]) begin
      if (exp[j].hits == 0) begin
        fail($sformatf(
             "no error event for line %h (%s, %s, %s)",
             exp[j].line,
             exp[j].src.name(),
             exp[j].kind.name(),
             exp[j].cls.name()
             ));
        return;
      end
    end
  endfunction

  // After the program: the events (all ports of both sources) are the expected ones.
  function void events_done(exp_event_t exp[$]);
    check_events(exp);
    if (n_multi != 0) note($sformatf("%0d cycles with two or more events of one source", n_multi));
    if (errors.size() == 0)
      note($sformatf("%0d error events as expected; %s", events.size(), env.dc_chk.summary()));
  endfunction

  // Runs prog with the error rules of the data master's memory model installed: the program
  // ends with exit code 0, every rule was used by a burst and the events are the expected ones.
  task run_err_rules(string prog, int unsigned axi_bytes, exp_event_t exp[$]);
    reset_dut();
    void'(load_dc_program(prog));
    if (errors.size() != 0) return;
    init_axi(axi_bytes);
    fork
      watch_events();
    join_none
    finish_program();
    clks(100);
    check(env.axi_d.cfg.rules_left() == 0, $sformatf(
          "%0d error rules not hit by a burst", env.axi_d.cfg.rules_left()));
    events_done(exp);
  endtask

  // Way of the line at addr in the tag RAMs, or -1 with a failure.
  function int way_of(bit [31:0] addr);
    int w = vifs.dc_bd.find_way(addr);
    if (w < 0) begin
      string t = "";
      for (int unsigned k = 0; k < env.cfg.DcacheWays; k++) begin
        t = {t, $sformatf(" %h", vifs.dc_bd.read_tag(k, vifs.dc_bd.set_of(addr)))};
      end
      fail($sformatf(
           "line %h (set %0d) not found in the tag RAMs (%0d): entries%s",
           addr,
           vifs.dc_bd.set_of(
               addr
           ),
           w,
           t
           ));
    end
    return w;
  endfunction

  // The code word of the 32-bit word at addr in its way (X when the line is not cached).
  function bit [38:0] code_word(bit [31:0] addr);
    int w = way_of(addr);
    if (w < 0) return 'x;
    return vifs.dc_bd.read_data(w, vifs.dc_bd.half_of(addr), vifs.dc_bd.data_idx(addr));
  endfunction

  function void flip_data(bit [31:0] addr, bit [38:0] mask);
    int          w = way_of(addr);
    int unsigned idx = vifs.dc_bd.data_idx(addr);
    int unsigned h = vifs.dc_bd.half_of(addr);
    if (w < 0) return;
    vifs.dc_bd.write_data(w, h, idx, vifs.dc_bd.read_data(w, h, idx) ^ mask);
  endfunction

  function void flip_tag(bit [31:0] addr, int unsigned bitn);
    int          w = way_of(addr);
    int unsigned set = vifs.dc_bd.set_of(addr);
    if (w < 0) return;
    vifs.dc_bd.write_tag(w, set, vifs.dc_bd.read_tag(w, set) ^ (32'h1 << bitn));
  endfunction

  // The refills of the line the program just read are written: the data master is idle.
  task settle();
    int unsigned n = 0;
    while (env.axi_d.drv.outstanding() != 0 && n < 2000) begin
      clks(1);
      n++;
    end
    clks(20);
  endtask

endclass : ib_test_dc_base
