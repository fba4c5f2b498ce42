// ib_test_tcm_edge: loads and stores whose base register lies in a TCM and whose address leaves
// it (LSU chapter, region decode: legal input, the read issued on the base's port is not used,
// "never a wrong result"), with program tcm_edge (cases in its header) under the reference-model
// scoreboard: every access takes the trap the model predicts (or is performed on the AXI memory
// line at the top of the address space, which the test initializes), and no assertion fires. Once the
// program signals `ready`, the test flips two bits of each 32-bit word of every TCM row that such
// a read would address if it were issued with the address's low bits (bank addr[3], row
// addr[log2(size)-1:4] of the base's TCM: rows 0 and the last row of both TCMs), by backdoor,
// then writes `go` through the AXI slave port. An uncorrectable error in a row that no legal
// access reads must not become an error event: checked are no event at the fault collector's
// input over the whole run (the fault-collector model's event count), and the program's reads
// of STATUS and the four event counters (result words 1..5) all zero. At the end the flipped
// words (but the tohost word, which the program's end rewrites) must still decode as
// uncorrectable (the injection was in place while the program ran).
class ib_test_tcm_edge extends ib_test_base;

  bit [31:0] ready_addr;
  bit        ready_seen;

  function new(ib_tb_vifs vifs);
    super.new("tcm_edge", vifs);
    max_cycles = 200_000;
  endfunction

  task watch();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we && r.mem_addr == ready_addr)
          ready_seen = 1'b1;
      end
    end
  endtask

  // The word addresses (inside the base's TCM) of the row an out-of-window access at addr with
  // its base in TCM t would address by the address's low bits.
  function void row_words(int t, bit [31:0] addr, ref bit [31:0] words[$]);
    bit [31:0] base = env.loader.tcm_base(t);
    bit [31:0] size = env.loader.tcm_bytes(t);
    bit [31:0] row = base + ((addr - base) & (size - 1) & ~32'h7);
    foreach (words[i]) if (words[i] == row) return;
    words.push_back(row);
    words.push_back(row + 4);
  endfunction

  task body();
    ib_mem_image            img;
    int                     code;
    bit                     ok;
    bit              [31:0] ib = env.cfg.ItcmBase;
    bit              [31:0] ie = env.cfg.ItcmBase + env.cfg.ItcmBytes;
    bit              [31:0] db = env.cfg.DtcmBase;
    bit              [31:0] de = env.cfg.DtcmBase + env.cfg.DtcmBytes;
    bit              [31:0] words                                     [$];
    bit              [38:0] saved                                     [$];
    bit              [63:0] d                                         [$];
    longint unsigned        t0;
    reset_dut();
    img = load_program("tcm_edge");
    if (errors.size() != 0) return;
    ready_addr = img.sym("ready");
    // Cases 1 and 5 read the last line of AXI memory: known words in both memory models.
    for (bit [31:0] a = 32'hffff_ffe0; a != 0; a += 4) begin
      bit [31:0] w = 32'ha500_0000 | a[15:0];
      env.ext_mem.write32(a, w);
      for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(a + b, w[8*b+:8]);
    end
    // The addresses of the program's out-of-window accesses and their bases' TCMs.
    row_words(0, ib + 8 - 16, words);
    row_words(0, ie - 8 + 16, words);
    row_words(1, de - 8 + 16, words);
    row_words(1, db + 8 - 16, words);
    row_words(0, ib + 4 - 8, words);
    row_words(1, de - 4 + 4, words);
    row_words(0, ie - 4 + 4, words);
    fork
      watch();
    join_none
    start_fetch();
    t0 = cycle();
    while (!ready_seen && cycle() - t0 < 20_000 && env.failure() == "") clks(1);
    check(ready_seen, "the program did not reach its ready store");
    if (errors.size() != 0 || env.failure() != "") return;
    foreach (words[i]) begin
      bit [38:0] c = env.loader.read_raw(words[i]);
      saved.push_back(c);
      env.loader.write_raw(words[i], c ^ (39'h1 << 3) ^ (39'h1 << 20));
    end
    d.push_back(64'h1);
    env.dma.drv.queue_write(env.dma.seq.write_words(img.sym("go"), d, 4'h1));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, "DMA write of the go flag did not complete");
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d (trap count %0d)", code, result(0)));
    for (int k = 1; k <= 5; k++) begin
      check(result(k) == 0, $sformatf(
            "fault collector register read %0d (STATUS, CNT_CORRECTED .. CNT_LATENT) = %h",
            k,
            result(
                k
            )
            ));
    end
    check(
        env.fault_chk.model.n_events == 0, $sformatf(
        "%0d error events reached the fault collector (none expected)", env.fault_chk.model.n_events
        ));
    foreach (words[i]) begin
      int unsigned st;
      // The program's last store (tohost: the DTCM's row 0 in channel) rewrites its word.
      if (words[i] >= env.sb.tohost_addr && words[i] < env.sb.tohost_addr + 8) continue;
      void'(env.loader.read_word(words[i], st));
      check(st == 2, $sformatf("injected word %h no longer uncorrectable (status %0d)", words[i], st
            ));
    end
    note($sformatf(
         "%0d traps; %0d words with double-bit errors; %0d error events",
         result(
             0
         ),
         words.size(),
         env.fault_chk.model.n_events
         ));
  endtask

endclass : ib_test_tcm_edge
