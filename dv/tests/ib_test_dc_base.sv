// ib_test_dc_base: common frame of the D-cache tests that run a program from dv/tests/cases with
// steps synchronized with the test (ib_dc_asm.h): the AXI-memory area DC_BASE initialized in the
// AXI memory model and the reference model (word at DC_BASE + o = 0x50000000 + o), the program's
// SYNC(n) seen on the retirement port (its store to dc_sync), the answer written into dc_ack by
// the DMA master through the AXI slave port, and checks of AXI memory blocks against expected
// words and of the number of write bursts per line.
virtual class ib_test_dc_base extends ib_test_base;

  localparam bit [31:0] DcBase = 32'h8100_0000;
  localparam bit [31:0] InitWord = 32'h5000_0000;

  bit [31:0] sync_addr;
  bit [31:0] ack_addr;
  int unsigned sync_q[$];  // values stored to dc_sync, in retirement order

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
    bit        ok;
    bit [63:0] d  [$];
    d.push_back(64'(n));
    env.dma.drv.queue_write(env.dma.seq.write_words(ack_addr, d, 4'h1));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("DMA write of dc_ack (%0d) did not complete", n));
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

endclass : ib_test_dc_base
