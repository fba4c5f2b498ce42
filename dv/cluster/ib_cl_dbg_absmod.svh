// ib_cl_dbg_absmod: abstract commands of core 0 while its D-side L1 refills a load miss that the
// halt flushed (debug chapter, Abstract commands: the Rules and the latency table; coherent
// interface chapter, Transactions), for a program with the symbols cl_absm_ready (the DTCM word
// each core stores 1 to once it loops), cl_absm_go (core 0's DTCM word that ends its loop),
// cl_absm_loop and cl_absm_loop_end (core 0's load loop), cl_absm_loop1 and cl_absm_loop1_end
// (core 1's store loop), the line cl_absm_mod (word 1 holds ValMod1; core 1 keeps the line
// Modified by its stores to word 0), the lines cl_absm_wr (NIter lines in no cache) and the
// buffer cl_absm_buf .. cl_absm_buf_end. With the memory behind the L2 answering R and B MemLat
// cycles late, NIter times: the address and data of the first memory command while core 0 runs,
// HALTREQ to core 0 right behind its next ReadShared for a line of the buffer, a delay of
// (i / 4) * DelayStep core cycles after HALTED reads 1, then four commands, first the kind i % 4
// and the others in turn: a read of x18 (the model's value), a read of mscratch (the
// model's value), a word write of ValWr + i to word 0 of line i of cl_absm_wr (ReadUnique, L2
// miss) and a word read of word 1 of cl_absm_mod (ValMod1); DPC in the loop and equal to the
// model's pc; RESUMEREQ. Each command: ERR 0 and
// an ABSSTATUS read with BUSY 0 ending at most Bound(kind) cycles after the ABSCMD write ended:
// the kind's latency of the debug chapter's table (a write: 17 plus its own line's refill,
// MemLat + RefillSlack), plus two refills still owed by the loop (2 * (MemLat + RefillSlack):
// the rules make a command wait for every store of the core, and a refill may hold that flag,
// see the D-cache chapter), plus ApbSlack for the ABSSTATUS poll. The write: no ABSSTATUS read
// with BUSY 0 before core 0's last response beat of the line and the L2's last R beat of it.
// Then HALTREQ to core 1 and its abstract read of every written word (the value written),
// cl_absm_go = 1 through core 0's command, RESUMEREQ to both. Reported: per first command kind,
// the sweep steps in which the last beat of a refill of the loop (a ReadShared made before the
// command) came between the ABSCMD write and the engine's answer (ib_cl_mon_if), and the grants
// of core 0's read responses (Modified counted). Scenario check: in every kind at least one such
// step. Written from the debug chapter and the coherent interface chapter.
class ib_cl_dbg_absmod;

  localparam bit [11:0] A_DCTRL = 12'h000, A_DSTATUS = 12'h004, A_DPC = 12'h008;
  localparam bit [11:0] A_ABSCMD = 12'h010, A_ABSDATA0 = 12'h014, A_ABSADDR = 12'h018;
  localparam bit [11:0] A_ABSSTATUS = 12'h01C;
  localparam bit [31:0] CmdMemWrWord = 32'h1005_0000;  // TYPE 1, SIZE 2, WRITE
  localparam bit [31:0] CmdMemRdWord = 32'h1004_0000;  // TYPE 1, SIZE 2
  localparam bit [31:0] CmdGprRd = 32'h0000_1012;  // TYPE 0, read, x18
  localparam bit [31:0] CmdCsrRd = 32'h0000_0340;  // TYPE 0, read, mscratch
  localparam int unsigned KGpr = 0, KCsr = 1, KWr = 2, KRd = 3;
  localparam bit [31:0] ValMod1 = 32'h1a5a_0002;
  localparam bit [31:0] ValWr = 32'hd0e0_0000;
  localparam int unsigned NIter = 128;
  localparam int unsigned DelayStep = 8;
  localparam int unsigned MemLat = 300;
  // Beyond the memory's latency: the L2's miss path, a snoop of the other core, eight beats.
  localparam int unsigned RefillSlack = 64;
  // An ABSSTATUS read: about 20 core cycles (debug chapter); two of them.
  localparam int unsigned ApbSlack = 100;
  localparam int unsigned MaxPolls = 400;
  localparam int unsigned LatTab[4] = '{8, 14, 17, 33};

  virtual ib_cl_if vif;
  virtual ib_cl_mon_if mon;
  ib_axi_pkg::ib_axi_vif l2;
  ib_axi_mem_pkg::ib_axi_mem_agent mem;
  ib_apb_pkg::ib_apb_driver drv;
  bit en;
  bit [31:0] ready_addr;
  bit [31:0] go_addr;
  bit [31:0] loop_pc[2];
  bit [31:0] loop_end[2];
  bit [31:0] mod_line;
  bit [31:0] wr_base;
  int unsigned ready[2];
  bit done;
  bit failed;
  string fail_msg;
  string errs[$];
  int unsigned n_xfer;
  // The write's line events (cycles; 0: not seen)
  bit [31:0] watch_line;
  longint unsigned req_cyc;
  bit [3:0] req_id;
  longint unsigned rsp_cyc;
  longint unsigned ar_cyc;
  bit [3:0] ar_id;
  longint unsigned rl_cyc;
  // Core 0's read responses: the last beat of the latest one, its grant; the engine's answer
  longint unsigned beat_cyc;
  longint unsigned done_cyc;
  int unsigned n_grant[4];
  bit [31:0] buf_base;
  bit [31:0] buf_end;
  bit rs_seen;
  bit in_cmd;
  bit [15:0] loop_ids;  // IDs of core 0's ReadShared requests made outside the first command
  longint unsigned win_beat;
  longint unsigned loop_beat;
  int unsigned outst_halt;
  bit halted_q;
  longint unsigned halt_cyc;
  int unsigned n_inflight_halt;
  int unsigned outst;
  int unsigned n_win[4];
  int unsigned n_first[4];
  int unsigned max_lat[4];

  function new(virtual ib_cl_if vif, virtual ib_apb_if apb_vif, virtual ib_cl_mon_if mon,
               ib_axi_pkg::ib_axi_vif l2);
    this.vif = vif;
    this.mon = mon;
    this.l2  = l2;
    drv      = new("cl_dbg_absmod", apb_vif);
  endfunction

  function void configure(ib_mem_image img, ib_axi_mem_pkg::ib_axi_mem_agent mem);
    if (!img.has_sym("cl_absm_ready")) return;
    en          = 1'b1;
    this.mem    = mem;
    ready_addr  = img.sym("cl_absm_ready");
    go_addr     = img.sym("cl_absm_go");
    loop_pc[0]  = img.sym("cl_absm_loop");
    loop_end[0] = img.sym("cl_absm_loop_end");
    loop_pc[1]  = img.sym("cl_absm_loop1");
    loop_end[1] = img.sym("cl_absm_loop1_end");
    mod_line    = img.sym("cl_absm_mod");
    wr_base     = img.sym("cl_absm_wr");
    buf_base    = img.sym("cl_absm_buf");
    buf_end     = img.sym("cl_absm_buf_end");
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[cl] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  local function void check(bit ok, string msg);
    if (ok) return;
    errs.push_back(msg);
    $display("[cl] cycle %0d error: %s", vif.cycle, msg);
  endfunction

  function void record(int c, ib_pkg::ib_retire_t r);
    if (en && r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we && r.mem_addr == ready_addr)
      ready[c] = r.mem_wdata;
  endfunction

  // Each cycle (the bench's negedge sample).
  function void sample ();
    if (!en || vif.rst_n !== 1'b1) return;
    if (mon.req_valid[0] === 1'b1 && mon.req_ready[0] === 1'b1 &&
        mon.req_op[0] == 4'(ib_coh_pkg::COH_READ_SHARED)) begin
      outst++;
      if (!in_cmd) loop_ids[mon.req_id[0]] = 1'b1;
      if (mon.req_addr[0] >= buf_base && mon.req_addr[0] < buf_end) rs_seen = 1'b1;
    end
    if (mon.rsp_valid[0] === 1'b1 && mon.rsp_last[0] === 1'b1 &&
        mon.rsp_kind[0] == 1'(ib_coh_pkg::COH_RSP_DATA)) begin
      beat_cyc = vif.cycle;
      if (loop_ids[mon.rsp_id[0]]) loop_beat = vif.cycle;
      if (in_cmd && loop_ids[mon.rsp_id[0]]) win_beat = vif.cycle;
      loop_ids[mon.rsp_id[0]] = 1'b0;
      n_grant[mon.rsp_grant[0]]++;
      if (outst != 0) outst--;
    end
    if (mon.abs_done[0] === 1'b1) begin
      done_cyc = vif.cycle;
      in_cmd   = 1'b0;
    end
    if (vif.halted[0] === 1'b1 && !halted_q) begin
      halt_cyc   = vif.cycle;
      outst_halt = outst;
      if (outst != 0) n_inflight_halt++;
    end
    halted_q = (vif.halted[0] === 1'b1);
    if (watch_line == 0) return;
    if (mon.req_valid[0] === 1'b1 && mon.req_ready[0] === 1'b1 && req_cyc == 0 &&
        (mon.req_addr[0] & ~32'h1f) == watch_line) begin
      req_cyc = vif.cycle;
      req_id  = mon.req_id[0];
    end
    if (mon.rsp_valid[0] === 1'b1 && req_cyc != 0 && rsp_cyc == 0 && mon.rsp_id[0] == req_id &&
        (mon.rsp_last[0] === 1'b1 || mon.rsp_kind[0] == 1'(ib_coh_pkg::COH_RSP_COMP)))
      rsp_cyc = vif.cycle;
    if (l2.arvalid === 1'b1 && l2.arready === 1'b1 && ar_cyc == 0 &&
        (l2.araddr & ~32'h1f) == watch_line) begin
      ar_cyc = vif.cycle;
      ar_id  = l2.arid;
    end
    if (l2.rvalid === 1'b1 && l2.rready === 1'b1 && l2.rlast === 1'b1 && ar_cyc != 0 &&
        rl_cyc == 0 && l2.rid == ar_id)
      rl_cyc = vif.cycle;
  endfunction

  local task xfer(int core, bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata);
    ib_apb_pkg::ib_apb_txn t = new();
    t.write = write;
    t.addr  = addr;
    t.wdata = wdata;
    t.strb  = 4'hF;
    @(posedge vif.clk);
    vif.dbg_core = core[0];
    drv.transfer(t);
    n_xfer++;
    rdata = t.rdata;
    if (t.slverr || t.timed_out) begin
      fail($sformatf(
           "APB core %0d %s: PSLVERR %0d, timed out %0d", core, t.sprint(), t.slverr, t.timed_out));
    end
  endtask

  local function int unsigned bound(int unsigned kind);
    int unsigned b = LatTab[kind] + 2 * (MemLat + RefillSlack) + ApbSlack;
    if (kind == KWr) b += MemLat + RefillSlack;
    return b;
  endfunction

  // Writes ABSCMD of core c and reads ABSSTATUS until BUSY is 0 (within the kind's bound).
  local task abs_run(int c, bit [31:0] cmd, int unsigned kind, string what,
                     output longint unsigned t_cmd, output longint unsigned t_rd0);
    bit          [31:0] st;
    int unsigned        n = 0;
    xfer(c, 1'b1, A_ABSCMD, cmd, st);
    t_cmd = vif.cycle;
    do begin
      xfer(c, 1'b0, A_ABSSTATUS, 0, st);
      n++;
    end while (st[0] && n < MaxPolls && !failed);
    t_rd0 = vif.cycle;
    check(!st[0], $sformatf("%s: core %0d command %h still busy after %0d reads", what, c, cmd, n));
    check(st[10:8] == 3'd0, $sformatf("%s: core %0d command %h: ERR %0d", what, c, cmd, st[10:8]));
    check(t_rd0 - t_cmd <= bound(kind), $sformatf(
          "%s: core %0d command %h: BUSY read 0 %0d cycles after the ABSCMD write, bound %0d",
          what,
          c,
          cmd,
          t_rd0 - t_cmd,
          bound(
              kind
          )
          ));
    if (c == 0 && t_rd0 - t_cmd > max_lat[kind]) max_lat[kind] = int'(t_rd0 - t_cmd);
  endtask

  // HALTREQ to core c and DSTATUS reads until HALTED.
  local task halt(int c);
    bit [31:0] v;
    xfer(c, 1'b1, A_DCTRL, 32'h1, v);
    for (int i = 0; i < 40; i++) begin
      xfer(c, 1'b0, A_DSTATUS, 0, v);
      if (v[0]) break;
    end
    if (!v[0]) fail($sformatf("core %0d: not halted after its halt request (DSTATUS %h)", c, v));
  endtask

  // Core c halted: DPC in its loop and equal to its model's pc.
  local task dpc_check(int c);
    bit [31:0] v;
    bit [31:0] pc;
    xfer(c, 1'b0, A_DPC, 0, v);
    void'(ib_ref_dpi_pkg::ib_ref_select(c));
    pc = ib_ref_dpi_pkg::ib_ref_get_pc();
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
    check(v == pc && v >= loop_pc[c] && v <= loop_end[c], $sformatf(
          "core %0d halted: DPC %h, model pc %h, the loop at %h to %h",
          c,
          v,
          pc,
          loop_pc[c],
          loop_end[c]
          ));
  endtask

  local task resume(int c);
    bit [31:0] v;
    xfer(c, 1'b1, A_DCTRL, 32'h2, v);
    xfer(c, 1'b0, A_DSTATUS, 0, v);
    check(!v[0] && v[3], $sformatf("core %0d after its resume: DSTATUS %h", c, v));
  endtask

  local function void watch(bit [31:0] line);
    watch_line = line;
    req_cyc    = 0;
    rsp_cyc    = 0;
    ar_cyc     = 0;
    rl_cyc     = 0;
  endfunction

  // One command of kind on core 0 (the addresses and data already set when setup); step i.
  local task command(int unsigned kind, int unsigned i, bit setup, bit first);
    bit [31:0] v, exp, ok;
    int        err;
    bit [31:0] line = wr_base + 32 * i;
    longint unsigned t_cmd, t_rd0;
    string what;
    if (first) begin
      in_cmd   = 1'b1;
      win_beat = 0;
    end
    case (kind)
      KGpr: begin
        what = $sformatf("step %0d, x18 read", i);
        abs_run(0, CmdGprRd, kind, what, t_cmd, t_rd0);
        xfer(0, 1'b0, A_ABSDATA0, 0, v);
        exp = ib_ref_dpi_pkg::ib_ref_get_reg(18);
        check(v == exp, $sformatf("%s: %h, model %h", what, v, exp));
      end
      KCsr: begin
        what = $sformatf("step %0d, mscratch read", i);
        abs_run(0, CmdCsrRd, kind, what, t_cmd, t_rd0);
        xfer(0, 1'b0, A_ABSDATA0, 0, v);
        err = ib_ref_dpi_pkg::ib_ref_dbg_csr_read(32'h340, v, exp, ok);
        check(err == 0 && v == exp && ok != 0, $sformatf("%s: %h, model %h", what, v, exp));
      end
      KWr: begin
        what = $sformatf("step %0d, word write", i);
        if (!setup) begin
          xfer(0, 1'b1, A_ABSADDR, line, v);
          xfer(0, 1'b1, A_ABSDATA0, ValWr + i, v);
        end
        watch(line);
        abs_run(0, CmdMemWrWord, kind, what, t_cmd, t_rd0);
        for (int n = 0; n < 3 * (MemLat + RefillSlack) && (rsp_cyc == 0 || rl_cyc == 0); n++)
        @(posedge vif.clk);
        check(
            req_cyc != 0 && rsp_cyc != 0 && rsp_cyc < t_rd0 && ar_cyc != 0 && rl_cyc != 0 &&
              rl_cyc < t_rd0,
            $sformatf(
            {
              "%s: ABSCMD at %0d, request at %0d, last beat at %0d, L2 AR at %0d, last R at %0d, ",
              "BUSY read 0 at %0d"
            },
            what,
            t_cmd,
            req_cyc,
            rsp_cyc,
            ar_cyc,
            rl_cyc,
            t_rd0
            ));
        watch(0);
      end
      default: begin
        what = $sformatf("step %0d, word read", i);
        if (!setup) xfer(0, 1'b1, A_ABSADDR, mod_line + 4, v);
        abs_run(0, CmdMemRdWord, kind, what, t_cmd, t_rd0);
        xfer(0, 1'b0, A_ABSDATA0, 0, v);
        check(v == ValMod1, $sformatf("%s: %h, %h expected", what, v, ValMod1));
      end
    endcase
    if (first) begin
      n_first[kind]++;
      // A refill's last beat after the ABSCMD write started and no later than the answer.
      if (win_beat != 0) n_win[kind]++;
      $display("%s",
               $sformatf(
                   {"[cl] step %0d kind %0d: halted at %0d (%0d read misses in flight), ABSCMD ",
                    "written by %0d, loop refill's last beat %0d (in the command: %0d), answer at ",
                    "%0d, BUSY read 0 at %0d"}, i, kind, halt_cyc, outst_halt, t_cmd, loop_beat,
                     win_beat, done_cyc, t_rd0));
    end
  endtask

  local function void summary();
    $display("%s",
             $sformatf(
                 {"[cl] abstract commands behind a load miss: %0d APB transfers, %0d halts with a ",
                  "core 0 read miss in flight"}, n_xfer, n_inflight_halt));
    for (int k = 0; k < 4; k++) begin
      $display("%s",
               $sformatf(
                   {"[cl]   first command kind %0d: %0d steps, %0d with a loop refill's last beat ",
                    "in the command, longest BUSY %0d cycles (bound %0d)"}, k, n_first[k],
                     n_win[k], max_lat[k], bound(k)));
    end
    $display("%s",
             $sformatf(
                 {"[cl]   core 0 read responses: grant Shared %0d, Exclusive %0d, Modified %0d, ",
                  "other %0d"}, n_grant[0], n_grant[1], n_grant[3], n_grant[2]));
  endfunction

  task run();
    bit [31:0] v;
    longint unsigned t_cmd, t_rd0;
    int unsigned lat_min, lat_max, b_min, b_max;
    if (!en) return;
    drv.drive_idle();
    wait (ready[0] == 1 && ready[1] == 1 || failed);
    if (failed) return;
    lat_min           = mem.cfg.lat_min;
    lat_max           = mem.cfg.lat_max;
    b_min             = mem.cfg.b_lat_min;
    b_max             = mem.cfg.b_lat_max;
    mem.cfg.lat_min   = MemLat;
    mem.cfg.lat_max   = MemLat;
    mem.cfg.b_lat_min = MemLat;
    mem.cfg.b_lat_max = MemLat;
    repeat (200) @(posedge vif.clk);
    for (int unsigned i = 0; i < NIter && !failed; i++) begin
      int unsigned first = i % 4;
      // The first command's address and data while the core runs (no command is busy).
      if (first == KWr) begin
        xfer(0, 1'b1, A_ABSADDR, wr_base + 32 * i, v);
        xfer(0, 1'b1, A_ABSDATA0, ValWr + i, v);
      end else if (first == KRd) begin
        xfer(0, 1'b1, A_ABSADDR, mod_line + 4, v);
      end
      // The halt request right behind a ReadShared of core 0 for a line of cl_absm_buf.
      rs_seen = 1'b0;
      for (int n = 0; n < 4 * MemLat && !rs_seen; n++) @(posedge vif.clk);
      check(rs_seen, $sformatf("step %0d: no ReadShared of core 0 for cl_absm_buf", i));
      halt(0);
      if (failed) break;
      repeat ((i / 4) * DelayStep) @(posedge vif.clk);
      for (int unsigned k = 0; k < 4; k++) command((first + k) % 4, i, k == 0, k == 0);
      dpc_check(0);
      resume(0);
      repeat (20 + 13 * (i % 7)) @(posedge vif.clk);
    end
    // Core 1's abstract read of every written word
    halt(1);
    dpc_check(1);
    for (int unsigned i = 0; i < NIter && !failed; i++) begin
      xfer(1, 1'b1, A_ABSADDR, wr_base + 32 * i, v);
      abs_run(1, CmdMemRdWord, KRd, "core 1 read-back", t_cmd, t_rd0);
      xfer(1, 1'b0, A_ABSDATA0, 0, v);
      check(v == ValWr + i, $sformatf(
            "core 1 read of line %0d of cl_absm_wr: %h, %h written", i, v, ValWr + i));
    end
    halt(0);
    dpc_check(0);
    v = 32'(ib_ref_dpi_pkg::ib_ref_dbg_mem_write(go_addr, 4, 32'h1));
    check(v == 0, "model of core 0 refuses the write of cl_absm_go");
    xfer(0, 1'b1, A_ABSADDR, go_addr, v);
    xfer(0, 1'b1, A_ABSDATA0, 32'h1, v);
    abs_run(0, CmdMemWrWord, KWr, "cl_absm_go", t_cmd, t_rd0);
    mem.cfg.lat_min   = lat_min;
    mem.cfg.lat_max   = lat_max;
    mem.cfg.b_lat_min = b_min;
    mem.cfg.b_lat_max = b_max;
    resume(0);
    resume(1);
    summary();
    for (int k = 0; k < 4; k++)
      check(n_win[k] != 0, $sformatf(
            {
              "kind %0d first: no step with a refill's last beat between the ABSCMD write and ",
              "the answer"
            },
            k
            ));
    done = 1'b1;
    if (errs.size() != 0) fail(errs[0]);
  endtask

  function void report();
    if (!en) return;
    if (errs.size() != 0) fail(errs[0]);
    if (!done) fail("the abstract-command sequence did not finish");
  endfunction

endclass : ib_cl_dbg_absmod
