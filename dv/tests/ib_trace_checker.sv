// ib_trace_checker: instruction-trace checks of a running program. setup() gives the program
// image to the decoder and the trace configuration to the unit (over APB) and to the filter
// model; start() enables tracing (before fetch is enabled: the first window must start with
// the first record). run_windows() then follows the program: in stop-when-full mode, each time
// TRSTATUS.STOPPED is set the buffer is read over APB, decoded and compared with the
// retirement stream (ib_trace_monitor), cleared and tracing enabled again; optionally the
// buffer is read once while tracing (its complete packets must decode and match). finish()
// disables tracing, waits for BUSY = 0 and checks the last window (in circular mode the
// wrapped buffer from TRWPTR). Every window must decode without error, match instruction by
// instruction and contain at least min_events events; the first window starts at the first
// retired record (strict), later ones align at their first SYNC. Coverage (cg_trace) after each
// window; totals of words and decoded instructions for the bandwidth figure.
class ib_trace_checker;

  ib_test_base t;
  ib_dbg_ops dbg;
  ib_trace_ops ops;
  ib_trace_monitor mon;
  ib_trace_cov cov;
  int unsigned min_events = 20;  // per window
  // Cycles after the first record an ending OVERFLOW dropped within which the later missing
  // records must have retired: a bound on one dropped stretch (the input FIFO, at most eight
  // entries, drains within it).
  localparam int unsigned OvfDropCycles = 64;
  longint unsigned n_lost_at_end;  // last windows whose final records an overflow dropped
  bit live_read = 1'b1;  // read the buffer once while tracing
  bit stop_req;  // set by the test: the program ended
  // Expected events up to the last one that the filter model traces before the program's end
  // (set by the test when the tohost store retired, 0: no check): the last window, closed by
  // the disable and neither stopped full nor wrapped, must have matched up to there, so a trace
  // that stops early fails.
  longint unsigned end_index;
  // Set by a test while the core domain is in reset (the APB port answers PSLVERR then): the
  // windows loop does not poll.
  bit pause;
  // A stop-when-full window is being read (EN cleared until it ends): a test's own TRCTRL writes
  // wait for its end, so that they do not enable tracing under it.
  bit in_window;
  // Totals
  int unsigned n_windows;
  longint unsigned n_words;
  longint unsigned n_insns;
  longint unsigned n_matched;
  longint unsigned n_skipped;
  longint unsigned n_gaps;
  longint unsigned n_live_reads;
  longint unsigned n_stopped;
  longint unsigned n_ovf_status;  // windows read with TRSTATUS.OVF set
  longint unsigned n_ovf_packets;  // OVERFLOW packets decoded
  longint unsigned n_resync;  // windows that aligned again after an OVERFLOW and matched

  local longint unsigned t_en;
  local int unsigned n_dumps;
  local longint unsigned exp_first;
  local bit strict_next;

  function new(ib_test_base t, ib_dbg_ops dbg, ib_trace_monitor mon, ib_trace_cov cov);
    this.t   = t;
    this.dbg = dbg;
    this.mon = mon;
    this.cov = cov;
    ops      = new(t, dbg);
  endfunction

  // Program image for the decoder; clears the expected stream and the filter model.
  function void set_image(ib_mem_image img);
    ib_trace_dpi_pkg::ib_trace_init();
    foreach (img.bytes[a]) ib_trace_dpi_pkg::ib_trace_mem_write8(a, img.bytes[a]);
    exp_first   = 0;
    strict_next = 1'b1;
  endfunction

  // TRINFO (SIZE, version), then the configuration with EN = 0 and CLEAR.
  task setup(ib_mem_image img);
    bit [31:0] v;
    set_image(img);
    ops.rd(ib_trace_ops::Trinfo, v);
    t.check(v[15:0] == ops.size_words && v[23:16] == ib_trace_ops::FormatVersion, $sformatf(
            "TRINFO %h: SIZE %0d and version 1 expected", v, ops.size_words));
    ops.configure();
    ops.wait_idle();
    ops.clear();
    mon.enable = 1'b1;
  endtask

  // EN = 1; when fetch is not yet enabled the window starts at the first record (strict).
  task start();
    strict_next = vifs_fetch_off();
    ops.enable(t_en);
  endtask

  local function bit vifs_fetch_off();
    return t.vifs.probe.fetch_enable !== 1'b1;
  endfunction

  // Decodes words and compares them with the expected stream from exp_first on. what names the
  // window in messages. Returns 0 after a failure (reported).
  function bit check_words(bit [31:0] words[$], bit wrapped, bit strict_start, bit final_win,
                           string what, int unsigned min_ev = 0);
    import ib_trace_dpi_pkg::*;
    longint unsigned matched;
    string where = $sformatf("%s (%0d words%s)", what, words.size(), wrapped ? ", wrapped" : "");
    string dump;
    bit ok = 1'b1;
    ib_trace_words_clear();
    foreach (words[i]) ib_trace_words_push(words[i]);
    if (ib_trace_decode(wrapped, ops.cfg.period) != 0) begin
      t.fail($sformatf("trace %s: %s", where, ib_trace_error()));
      ok = 1'b0;
    end
    if (ok) cov.sample_decode();
    if (ok && ib_trace_compare(exp_first, strict_start ? 0 : t_en, strict_start, 1'b0) != 0) begin
      t.fail($sformatf("trace %s: %s", where, ib_trace_error()));
      ok = 1'b0;
    end
    // +TRACE_DUMP=<prefix>: words, decoded and expected events of every window to files.
    if ($value$plusargs("TRACE_DUMP=%s", dump)) begin
      void'(ib_trace_dump($sformatf("%s.%0d.txt", dump, n_dumps++)));
    end
    t.note($sformatf(
           {
             "trace %s: packets SYNC %0d/%0d BMAP %0d JUMP %0d RET %0d TRAP %0d PRIV %0d ",
             "HALT %0d RESUME %0d OVERFLOW %0d GAP %0d/%0d/%0d/%0d/%0d"
           },
           where,
           ib_trace_stat(
               StatSyncStart
           ),
           ib_trace_stat(
               StatSyncPeriodic
           ),
           ib_trace_stat(
               KindBmap
           ),
           ib_trace_stat(
               KindJump
           ),
           ib_trace_stat(
               KindRet
           ),
           ib_trace_stat(
               KindTrap
           ),
           ib_trace_stat(
               KindPriv
           ),
           ib_trace_stat(
               KindHalt
           ),
           ib_trace_stat(
               KindResume
           ),
           ib_trace_stat(
               KindOverflow
           ),
           ib_trace_stat(
               StatGapReason0
           ),
           ib_trace_stat(
               StatGapReason0 + 1
           ),
           ib_trace_stat(
               StatGapReason0 + 2
           ),
           ib_trace_stat(
               StatGapReason0 + 3
           ),
           ib_trace_stat(
               StatGapReason0 + 4
           )
           ));
    if (!ok) return 1'b0;
    matched = ib_trace_stat(StatMatched);
    if (ib_trace_stat(KindOverflow) != 0 && ib_trace_stat(StatAfterGap) != 0) begin
      cov.hit(ib_trace_cov::TR_OVF_RESYNC);
      if (final_win) n_resync++;
    end
    if (final_win) n_ovf_packets += ib_trace_stat(KindOverflow);
    if (wrapped) cov.hit(ib_trace_cov::TR_BUF_WRAPPED);
    t.note($sformatf(
           {
             "trace %s: %0d packets, %0d instructions decoded, %0d events matched, ",
             "%0d skipped at alignments, %0d gaps"
           },
           where,
           ib_trace_stat(
               StatPackets
           ),
           ib_trace_stat(
               StatInsns
           ),
           matched,
           ib_trace_stat(
               StatSkipped
           ),
           ib_trace_stat(
               StatGaps
           )
           ));
    if (min_ev == 0) min_ev = min_events;
    t.check(matched >= min_ev, $sformatf(
            "trace %s: %0d events matched, at least %0d expected", where, matched, min_ev));
    if (final_win) begin
      n_windows++;
      n_words += words.size();
      n_insns += ib_trace_stat(StatInsns);
      n_matched += matched;
      n_skipped += ib_trace_stat(StatSkipped);
      n_gaps += ib_trace_stat(StatGaps);
    end
    return 1'b1;
  endfunction

  // A complete window: read, check, then continue after it.
  local task window(bit last);
    bit [31:0] words   [$];
    bit        wrapped;
    bit [31:0] st;
    in_window = 1'b1;
    if (!last) begin
      // STOPPED: nothing more is written; EN = 0 so that CLEAR is taken.
      ops.disable_and_drain();
    end
    ops.read_buffer(words, wrapped, st);
    // In stop-when-full mode WRAP marks an exactly full buffer whose oldest word is word 0 (the
    // start of the window, after CLEAR): only a wrapped circular buffer starts inside a packet.
    if (ops.cfg.stop_when_full) wrapped = 1'b0;
    cov.hit(ib_trace_cov::TR_READ_APB);
    if (st[ib_trace_ops::StOvf]) n_ovf_status++;
    if (st[ib_trace_ops::StStopped]) begin
      n_stopped++;
      cov.hit(ib_trace_cov::TR_BUF_STOPPED);
    end
    if (check_words(
            words,
            wrapped,
            strict_next && !wrapped,
            1'b1,
            $sformatf(
                "window %0d", n_windows
            ),
            last ? 1 : 0
        )) begin
      exp_first = ib_trace_dpi_pkg::ib_trace_stat(ib_trace_dpi_pkg::StatLastIndex);
      // Records dropped by an overflow are lost (trace chapter, Overflow): a stream that ends
      // with an OVERFLOW may miss the traced records retired in its dropped cycles.
      if (last && end_index != 0 && !st[ib_trace_ops::StStopped] && !wrapped
          && exp_first < end_index
          && ib_trace_dpi_pkg::ib_trace_lost_at_end(
              end_index, OvfDropCycles
          ) != 0) begin
        n_lost_at_end++;
        t.note($sformatf(
               "trace window %0d: expected events %0d to %0d lost in the overflow that ends it",
               n_windows - 1,
               exp_first,
               end_index - 1
               ));
      end else if (last && end_index != 0 && !st[ib_trace_ops::StStopped] && !wrapped) begin
        t.check(exp_first >= end_index, $sformatf(
                "trace window %0d ends at expected event %0d, before the last traced one at %0d",
                n_windows - 1,
                exp_first,
                end_index
                ));
      end
    end
    strict_next = 1'b0;
    cov.sample_filter();
    if (!last) begin
      ops.clear();
      ops.enable(t_en);
    end
    in_window = 1'b0;
  endtask

  // The buffer read while tracing (stop-when-full mode): the words before TRWPTR as read (wp);
  // they must decode as complete packets and match. (TRWPTR read again could be 0 already: a
  // packet that ends at the last word wraps it.)
  local task live_window(bit [31:0] wp);
    bit [31:0] words[$];
    ops.read_words(0, wp, words);
    cov.hit(ib_trace_cov::TR_READ_APB_LIVE);
    n_live_reads++;
    void'(check_words(words, 1'b0, strict_next, 1'b0, "read while tracing"));
  endtask

  // Follows the program until stop_req (stop-when-full mode: a window per STOPPED).
  task run_windows();
    bit [31:0] st;
    bit [31:0] wp;
    bit        live_done = !live_read;
    while (!stop_req && t.errors.size() == 0 && t.env.failure() == "") begin
      t.clks(200);
      if (stop_req) break;
      if (pause) continue;
      ops.status(st);
      if (ops.cfg.stop_when_full && st[ib_trace_ops::StStopped]) begin
        window(1'b0);
      end else if (!live_done && ops.cfg.stop_when_full) begin
        ops.rd(ib_trace_ops::Trwptr, wp);
        if (wp > ops.size_words / 2) begin
          live_window(wp);
          live_done = 1'b1;
        end
      end
    end
  endtask

  // Last window: EN = 0, BUSY = 0, the buffer checked.
  task finish();
    ops.disable_and_drain();
    window(1'b1);
    mon.enable = 1'b0;
    t.check(n_windows > 0, "no trace window checked");
  endtask

  function string report();
    return $sformatf(
        {
          "trace: %0d windows, %0d words, %0d instructions decoded (%.3f bits per instruction), ",
          "%0d events matched, %0d skipped between windows, %0d live reads"
        },
        n_windows,
        n_words,
        n_insns,
        n_insns == 0 ? 0.0 : 32.0 * real'(n_words) / real'(n_insns),
        n_matched,
        n_skipped,
        n_live_reads
    );
  endfunction

endclass : ib_trace_checker
