// ib_trace_ops: the trace registers over the APB debug port, with the register map of the trace
// chapter typed in from the specification (offsets at 0x100 of the debug map, TRCTRL and
// TRSTATUS fields, TRINFO), the addresses of the same registers in the core-local page
// LPAGE_TRACE, and the read-out of the buffer (TRRADDR, then TRRDATAI per word). Every access
// goes through ib_dbg_ops (PREADY within the driver's bound, PSLVERR low for the ok-variants).
// Configuration writes are mirrored into the filter model of the trace checks
// (ib_trace_dpi_pkg).
class ib_trace_ops;

  // Register offsets (trace chapter, "Registers"), APB at ApbBase + offset
  localparam bit [11:0] ApbBase = 12'h100;
  localparam bit [11:0] Trctrl = 12'h000;
  localparam bit [11:0] Trstatus = 12'h004;
  localparam bit [11:0] Trwptr = 12'h008;
  localparam bit [11:0] Trraddr = 12'h00C;
  localparam bit [11:0] Trrdata = 12'h010;
  localparam bit [11:0] Trrdatai = 12'h014;
  localparam bit [11:0] Trsync = 12'h018;
  localparam bit [11:0] Trinfo = 12'h01C;
  localparam bit [11:0] Trr0lo = 12'h020;
  localparam bit [11:0] Trr0hi = 12'h024;
  localparam bit [11:0] Trr1lo = 12'h028;
  localparam bit [11:0] Trr1hi = 12'h02C;
  localparam int unsigned LocalPage = 4;  // LPAGE_TRACE
  // TRCTRL fields
  localparam bit [31:0] En = 32'h1 << 0;
  localparam bit [31:0] ModeStop = 32'h1 << 1;
  localparam bit [31:0] TrigStart = 32'h1 << 2;
  localparam bit [31:0] PrivM = 32'h1 << 3;
  localparam bit [31:0] PrivU = 32'h1 << 4;
  localparam int unsigned R0ModeLsb = 5;
  localparam int unsigned R1ModeLsb = 7;
  localparam bit [31:0] Flush = 32'h1 << 16;
  localparam bit [31:0] Clear = 32'h1 << 17;
  localparam bit [31:0] TrctrlReset = 32'h18;
  // TRSTATUS fields
  localparam int unsigned StStarted = 0;
  localparam int unsigned StWrap = 1;
  localparam int unsigned StStopped = 2;
  localparam int unsigned StOvf = 3;
  localparam int unsigned StBusy = 4;
  localparam int unsigned StOpen = 5;
  // TRSYNC reset value, TRINFO version, TCTRL.TRACE (debug trigger field)
  localparam bit [15:0] TrsyncReset = 16'd64;
  localparam bit [7:0] FormatVersion = 8'd1;
  localparam int unsigned TctrlTraceLsb = 10;

  // Configuration (TRCTRL fields other than EN, TRSYNC, ranges)
  typedef struct {
    bit          stop_when_full;
    bit          trigstart;
    bit          privm;
    bit          privu;
    bit [1:0]    r0mode;
    bit [1:0]    r1mode;
    bit [31:0]   r0lo;
    bit [31:0]   r0hi;
    bit [31:0]   r1lo;
    bit [31:0]   r1hi;
    int unsigned period;
  } cfg_t;

  ib_test_base     t;
  ib_dbg_ops       dbg;
  cfg_t            cfg;
  int unsigned     size_words;  // TRINFO.SIZE
  longint unsigned n_reads;  // buffer words read over APB

  function new(ib_test_base t, ib_dbg_ops dbg);
    this.t     = t;
    this.dbg   = dbg;
    cfg.privm  = 1'b1;
    cfg.privu  = 1'b1;
    cfg.period = TrsyncReset;
    // TRINFO.SIZE by the chapter: Cfg.TraceBufBytes / 4, 8 KiB in ftl, 1 KiB in channel
    size_words = t.env.cfg_id == 1 ? 256 : 2048;
  endfunction

  // Core-local address of a trace register.
  function bit [31:0] local_addr(bit [11:0] off);
    return t.env.cfg.LocalBase + (LocalPage << ib_pkg::IbLocalPageLog2) + 32'(off);
  endfunction

  function bit [31:0] ctrl_value(bit en);
    return (en ? En : 32'h0) | (cfg.stop_when_full ? ModeStop : 32'h0) |
        (cfg.trigstart ? TrigStart : 32'h0) | (cfg.privm ? PrivM : 32'h0) |
        (cfg.privu ? PrivU : 32'h0) | (32'(cfg.r0mode) << R0ModeLsb) |
        (32'(cfg.r1mode) << R1ModeLsb);
  endfunction

  task wr(bit [11:0] off, bit [31:0] v);
    dbg.wr_ok(ApbBase + off, v);
  endtask

  task rd(bit [11:0] off, output bit [31:0] v);
    dbg.rd_ok(ApbBase + off, v);
  endtask

  task status(output bit [31:0] st);
    rd(Trstatus, st);
  endtask

  // Writes the configuration with EN = 0 (the chapter's rule) and gives it to the filter model.
  task configure();
    wr(Trctrl, ctrl_value(1'b0));
    wr(Trsync, 32'(cfg.period));
    wr(Trr0lo, cfg.r0lo);
    wr(Trr0hi, cfg.r0hi);
    wr(Trr1lo, cfg.r1lo);
    wr(Trr1hi, cfg.r1hi);
    ib_trace_dpi_pkg::ib_trace_cfg(cfg.privm, cfg.privu, cfg.trigstart, cfg.r0mode, cfg.r1mode,
                                   cfg.r0lo, cfg.r0hi, cfg.r1lo, cfg.r1hi);
  endtask

  // A trace trigger: TCTRLn with TRACE = start (1) or stop (2), written over APB, to the
  // reference model (which ignores trace chains) and to the filter model.
  task trigger(int unsigned n, bit [31:0] tctrl, bit [31:0] taddr);
    dbg.trig_set(n, tctrl, taddr);
    ib_trace_dpi_pkg::ib_trace_cfg_trigger(n, tctrl, taddr);
  endtask

  // TRCTRL.EN = 1. The filter model is enabled when the write starts: records that retire
  // before the write takes effect are not traced by the unit, and the comparison of the window
  // aligns past them (its alignment cycle is returned).
  task enable(output longint unsigned t_en);
    t_en = t.cycle();
    ib_trace_dpi_pkg::ib_trace_set_enable(1);
    wr(Trctrl, ctrl_value(1'b1));
  endtask

  // TRCTRL.EN = 0, then BUSY polled to 0. The filter model is disabled after the write
  // completed: records that retire before then may still be traced; the stream ends with a
  // GAP (disable) and the next window aligns again.
  task disable_and_drain();
    wr(Trctrl, ctrl_value(1'b0));
    t.clks(4);
    ib_trace_dpi_pkg::ib_trace_set_enable(0);
    wait_idle();
  endtask

  task flush();
    wr(Trctrl, ctrl_value(1'b1) | Flush);
  endtask

  // Polls TRSTATUS until BUSY = 0 (fails after max_polls reads).
  task wait_idle(int unsigned max_polls = 200);
    bit [31:0] st;
    for (int unsigned i = 0; i < max_polls; i++) begin
      status(st);
      if (!st[StBusy]) return;
    end
    t.fail($sformatf("TRSTATUS.BUSY still 1 after %0d reads", max_polls));
  endtask

  // TRCTRL.CLEAR (EN = 0, not busy): pointer, WRAP, STOPPED, OVF and TRRADDR cleared.
  task clear();
    bit [31:0] v;
    wr(Trctrl, ctrl_value(1'b0) | Clear);
    rd(Trwptr, v);
    t.check(v == 0, $sformatf("TRWPTR %h after CLEAR", v));
    status(v);
    t.check(v[StWrap] == 0 && v[StStopped] == 0 && v[StOvf] == 0, $sformatf(
            "TRSTATUS %h after CLEAR", v));
  endtask

  // Reads n words from word index first on (TRRADDR, then TRRDATAI; the index wraps at SIZE)
  // into words.
  task read_words(int unsigned first, int unsigned n, ref bit [31:0] words[$]);
    bit [31:0] v;
    wr(Trraddr, 32'(first));
    for (int unsigned i = 0; i < n; i++) begin
      rd(Trrdatai, v);
      words.push_back(v);
      n_reads++;
    end
  endtask

  // The buffer in stream order: words 0 .. TRWPTR - 1, or with WRAP from TRWPTR round to
  // TRWPTR - 1 (wrapped = 1). TRSTATUS and TRWPTR are read first.
  task read_buffer(ref bit [31:0] words[$], output bit wrapped, output bit [31:0] st);
    bit [31:0] wp;
    status(st);
    rd(Trwptr, wp);
    wrapped = st[StWrap];
    t.check(wp < size_words, $sformatf("TRWPTR %0d beyond SIZE %0d", wp, size_words));
    if (wrapped) read_words(wp, size_words, words);
    else read_words(0, wp, words);
  endtask

endclass : ib_trace_ops
