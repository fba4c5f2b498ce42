// ib_test_trace_tput: no trace record is dropped while the words written average less than one a
// cycle (trace chapter, Overflow). Two runs from the ITCM, circular mode, both privileges:
//  - trace_call at the reset settings (TRSYNC.PERIOD 64): a loop of six ADDI and a JAL to a
//    function that returns with RET, 200 times;
//  - trace_addi with TRSYNC.PERIOD 1: a loop of 20 ADDI and a BNEZ, 200 times.
// Tracing is enabled before fetch, so the stream starts with the first retired record. While
// the program runs TRWPTR is read over APB about every 50 cycles (the buffer of SIZE words
// cannot wrap twice between two reads below 4 words a cycle), so the words written are the
// wraps times SIZE plus the final TRWPTR; their average per cycle from the enable to the
// program's tohost store is printed with the peak over one read interval. After the program
// the buffer is decoded and compared record by record with the retirement stream
// (ib_trace_checker, the decoder and checks of the trace model). Checks: the average below
// one word a cycle (else the run does not test the rule); TRSTATUS.OVF clear at the end (it
// is sticky since CLEAR, so no entry was dropped in the whole run); no OVERFLOW packet in the
// buffer; the stream complete to the last traced record; with no wrap, no record skipped from
// the first on (every record traced and matched); WRAP set exactly when the reads saw a wrap;
// TRSYNC reads back the period written.
// A buffer that wrapped (trace_call in channel: 1 KiB) is decoded from TRWPTR on, so only
// its tail is compared record by record; the drops of the earlier part show in TRSTATUS.OVF.
class ib_test_trace_tput extends ib_test_trace_base;

  localparam int unsigned PollCycles = 50;

  function new(ib_tb_vifs vifs);
    super.new("trace_tput", vifs);
    max_cycles = 1_000_000;
  endfunction

  local task run_one(string prog, int unsigned period);
    ib_mem_image            img;
    int                     code = -1;
    bit                     done = 1'b0;
    longint unsigned        t0;
    longint unsigned        t1 = 0;
    longint unsigned        wraps = 0;
    longint unsigned        words;
    bit              [31:0] wp;
    bit              [31:0] last = 0;
    bit              [31:0] st;
    real                    peak = 0.0;
    real                    avg;
    longint unsigned        ovf0 = tr.n_ovf_status;
    longint unsigned        pk0 = tr.n_ovf_packets;
    longint unsigned        sk0 = tr.n_skipped;
    longint unsigned        ins0 = tr.n_insns;
    longint unsigned        lost0 = tr.n_lost_at_end;
    string                  what = $sformatf("%s, TRSYNC.PERIOD %0d", prog, period);
    int unsigned            n_err = errors.size();
    reset_dut();
    img = load_program(prog);
    if (errors.size() != n_err) return;
    trace_objects();
    tr.live_read              = 1'b0;
    tr.ops.cfg.stop_when_full = 1'b0;
    tr.ops.cfg.privm          = 1'b1;
    tr.ops.cfg.privu          = 1'b1;
    tr.ops.cfg.trigstart      = 1'b0;
    tr.ops.cfg.r0mode         = 0;
    tr.ops.cfg.r1mode         = 0;
    tr.ops.cfg.period         = period;
    // The steps of trace_prepare (image already loaded), also after a failed first run.
    dbg.settle();
    tr.setup(img);
    if (errors.size() != n_err) return;
    tr.ops.rd(ib_trace_ops::Trsync, wp);
    check(wp[15:0] == 16'(period), $sformatf(
          "%s: TRSYNC reads %h after the write of %0d", what, wp, period));
    tr.stop_req  = 1'b0;
    tr.end_index = 0;
    tr.start();
    t0 = cycle();
    fork
      begin
        run_program(200_000, code);
        t1 = cycle();
        tr.end_index =
            ib_trace_dpi_pkg::ib_trace_exp_traced_end(ib_trace_dpi_pkg::ib_trace_exp_size());
        done = 1'b1;
      end
      begin
        longint unsigned tp = t0;
        longint unsigned wprev = 0;
        while (!done && env.failure() == "") begin
          longint unsigned tw;
          longint unsigned now;
          clks(PollCycles);
          tr.ops.rd(ib_trace_ops::Trwptr, wp);
          if (wp < last) wraps++;
          last = wp;
          now  = cycle();
          tw   = wraps * tr.ops.size_words + wp;
          if (now > tp && real'(tw - wprev) / real'(now - tp) > peak) begin
            peak = real'(tw - wprev) / real'(now - tp);
          end
          tp    = now;
          wprev = tw;
        end
      end
    join
    if (code != 0) begin
      fail($sformatf("%s: exit code %0d", what, code));
      return;
    end
    tr.finish();
    tr.ops.rd(ib_trace_ops::Trwptr, wp);
    tr.ops.status(st);
    if (wp < last) wraps++;
    words = wraps * tr.ops.size_words + wp;
    avg   = real'(words) / real'(t1 - t0);
    note($sformatf(
         "%s: %0d words in %0d cycles (%0d wraps of %0d words): %.4f words a cycle, peak %.3f %s",
         what,
         words,
         t1 - t0,
         wraps,
         tr.ops.size_words,
         avg,
         peak,
         $sformatf(
             "over %0d cycles; %0d instructions decoded", PollCycles, tr.n_insns - ins0
         )
         ));
    note($sformatf(
         "%s: TRSTATUS %h, %0d OVERFLOW packets, %0d records skipped at the alignment",
         what,
         st,
         tr.n_ovf_packets - pk0,
         tr.n_skipped - sk0
         ));
    check(avg < 1.0, $sformatf(
          "%s: %.4f words a cycle, not below one: the run does not test the rule", what, avg));
    check(st[ib_trace_ops::StWrap] == (wraps != 0), $sformatf(
          "%s: TRSTATUS.WRAP %0d, %0d wraps seen in TRWPTR", what, st[ib_trace_ops::StWrap], wraps
          ));
    check(!st[ib_trace_ops::StOvf] && tr.n_ovf_status == ovf0, $sformatf(
          "%s: TRSTATUS.OVF set: the input FIFO dropped records at %.4f words a cycle", what, avg));
    check(tr.n_ovf_packets == pk0, $sformatf(
          "%s: %0d OVERFLOW packets in the buffer", what, tr.n_ovf_packets - pk0));
    check(tr.n_lost_at_end == lost0, $sformatf(
          "%s: the last traced records were lost in an overflow", what));
    if (wraps == 0) begin
      check(tr.n_skipped == sk0, $sformatf(
            "%s: %0d records not traced (skipped at the alignment)", what, tr.n_skipped - sk0));
    end
  endtask

  task body();
    trace_objects();
    tr.min_events = 20;
    run_one("trace_call", ib_trace_ops::TrsyncReset);
    if (env.failure() == "") run_one("trace_addi", 1);
    note(tr.report());
  endtask

endclass : ib_test_trace_tput
