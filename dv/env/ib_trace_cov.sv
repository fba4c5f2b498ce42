// ib_trace_cov: functional coverage of the instruction trace (cg_trace), sampled by the trace
// checks from the decoder's statistics, the filter model and the read-out after every decoded
// window (Verilator --coverage-user; read by dv/scripts/ib_cov_report.py). One coverpoint over
// event codes, in the style of cg_sys:
//  - packet kinds: SYNC (start, periodic), BMAP, JUMP and RET (short, long), TRAP (exception,
//    interrupt, NMI), PRIV, HALT, RESUME, OVERFLOW, GAP per reason (filter, stop trigger,
//    flush, disable, core reset)
//  - filter hits: a record kept by an include range and removed by an exclude range (range 0
//    and 1), removed by the privilege filter (M, U), a start and a stop trace chain fired, a
//    record not traced before the start trigger
//  - overflow and buffer: the comparison aligned again after an OVERFLOW and matched events
//    after it, the buffer stopped full (stop-when-full), a wrapped circular buffer decoded
//  - read-out: through the APB debug port after tracing and while tracing, through the
//    core-local page after tracing and while tracing
class ib_trace_cov;

  typedef enum int {
    TR_SYNC_START      = 1,
    TR_SYNC_PERIODIC   = 2,
    TR_BMAP            = 3,
    TR_JUMP_SHORT      = 4,
    TR_JUMP_LONG       = 5,
    TR_RET_SHORT       = 6,
    TR_RET_LONG        = 7,
    TR_TRAP_EXC        = 8,
    TR_TRAP_INTR       = 9,
    TR_TRAP_NMI        = 10,
    TR_PRIV            = 11,
    TR_HALT            = 12,
    TR_RESUME          = 13,
    TR_OVERFLOW        = 14,
    TR_GAP_BASE        = 16,  // + REASON 0 .. 4
    TR_INCL0           = 32,
    TR_INCL1           = 33,
    TR_EXCL0           = 34,
    TR_EXCL1           = 35,
    TR_PRIV_OUT_M      = 36,
    TR_PRIV_OUT_U      = 37,
    TR_TRIG_START      = 38,
    TR_TRIG_STOP       = 39,
    TR_NOT_STARTED     = 40,
    TR_OVF_RESYNC      = 48,
    TR_BUF_STOPPED     = 49,
    TR_BUF_WRAPPED     = 50,
    TR_READ_APB        = 56,
    TR_READ_APB_LIVE   = 57,
    TR_READ_LOCAL      = 58,
    TR_READ_LOCAL_LIVE = 59
  } tr_e;

  int tr_code;

  covergroup cg_trace;
    cp_trace: coverpoint tr_code {
      bins sync_start = {TR_SYNC_START};
      bins sync_periodic = {TR_SYNC_PERIODIC};
      bins bmap = {TR_BMAP};
      bins jump_short = {TR_JUMP_SHORT};
      bins jump_long = {TR_JUMP_LONG};
      bins ret_short = {TR_RET_SHORT};
      bins ret_long = {TR_RET_LONG};
      bins trap_exc = {TR_TRAP_EXC};
      bins trap_intr = {TR_TRAP_INTR};
      bins trap_nmi = {TR_TRAP_NMI};
      bins priv = {TR_PRIV};
      bins halt = {TR_HALT};
      bins resume = {TR_RESUME};
      bins overflow = {TR_OVERFLOW};
      bins gap_flush = {TR_GAP_BASE + 2};
      bins gap_disable = {TR_GAP_BASE + 3};
      bins gap_reset = {TR_GAP_BASE + 4};
      bins ovf_resync = {TR_OVF_RESYNC};
      bins buf_stopped = {TR_BUF_STOPPED};
      bins buf_wrapped = {TR_BUF_WRAPPED};
      bins read_apb = {TR_READ_APB};
      bins read_apb_live = {TR_READ_APB_LIVE};
      bins read_local = {TR_READ_LOCAL};
      bins read_local_live = {TR_READ_LOCAL_LIVE};
      // Filters and trace triggers (trace_filter).
      bins gap_filter = {TR_GAP_BASE + 0};
      bins gap_trigger = {TR_GAP_BASE + 1};
      bins incl_r0 = {TR_INCL0};
      bins incl_r1 = {TR_INCL1};
      bins excl_r0 = {TR_EXCL0};
      bins excl_r1 = {TR_EXCL1};
      bins priv_out_m = {TR_PRIV_OUT_M};
      bins priv_out_u = {TR_PRIV_OUT_U};
      bins trig_start = {TR_TRIG_START};
      bins trig_stop = {TR_TRIG_STOP};
      bins not_started = {TR_NOT_STARTED};
    }
  endgroup

  function new();
    cg_trace = new();
  endfunction

  function void hit(int code);
    tr_code = code;
    cg_trace.sample();
  endfunction

  local function void hit_if(longint unsigned n, int code);
    if (n != 0) hit(code);
  endfunction

  // The packets of the last decode (ib_trace_dpi_pkg statistics).
  function void sample_decode();
    import ib_trace_dpi_pkg::*;
    longint unsigned n_jump = ib_trace_stat(KindJump);
    longint unsigned n_ret = ib_trace_stat(KindRet);
    hit_if(ib_trace_stat(StatSyncStart), TR_SYNC_START);
    hit_if(ib_trace_stat(StatSyncPeriodic), TR_SYNC_PERIODIC);
    hit_if(ib_trace_stat(KindBmap), TR_BMAP);
    hit_if(n_jump - ib_trace_stat(StatJumpLong), TR_JUMP_SHORT);
    hit_if(ib_trace_stat(StatJumpLong), TR_JUMP_LONG);
    hit_if(n_ret - ib_trace_stat(StatRetLong), TR_RET_SHORT);
    hit_if(ib_trace_stat(StatRetLong), TR_RET_LONG);
    hit_if(ib_trace_stat(StatTrapExc), TR_TRAP_EXC);
    hit_if(ib_trace_stat(StatTrapIntr), TR_TRAP_INTR);
    hit_if(ib_trace_stat(StatTrapNmi), TR_TRAP_NMI);
    hit_if(ib_trace_stat(KindPriv), TR_PRIV);
    hit_if(ib_trace_stat(KindHalt), TR_HALT);
    hit_if(ib_trace_stat(KindResume), TR_RESUME);
    hit_if(ib_trace_stat(KindOverflow), TR_OVERFLOW);
    for (int r = 0; r < 5; r++) hit_if(ib_trace_stat(StatGapReason0 + r), TR_GAP_BASE + r);
  endfunction

  // The filter model's counts since the last init (filter hits).
  function void sample_filter();
    import ib_trace_dpi_pkg::*;
    hit_if(ib_trace_stat(StatIncl0), TR_INCL0);
    hit_if(ib_trace_stat(StatIncl0 + 1), TR_INCL1);
    hit_if(ib_trace_stat(StatExcl0), TR_EXCL0);
    hit_if(ib_trace_stat(StatExcl0 + 1), TR_EXCL1);
    hit_if(ib_trace_stat(StatPrivOutM), TR_PRIV_OUT_M);
    hit_if(ib_trace_stat(StatPrivOutU), TR_PRIV_OUT_U);
    hit_if(ib_trace_stat(StatStart), TR_TRIG_START);
    hit_if(ib_trace_stat(StatStop), TR_TRIG_STOP);
    hit_if(ib_trace_stat(StatNotStarted), TR_NOT_STARTED);
  endfunction

endclass : ib_trace_cov
