// ib_trace_dpi_pkg: DPI-C imports of the instruction-trace checks (dv/model/ib_trace_*.cpp):
// the program image the decoder walks, the expected stream (retirement records, halts and
// resumes, each decided by the model of the trace unit's filters and trace triggers), the
// buffer words, the decoder of the trace chapter and the comparison of the decoded stream with
// the expected one. Statistics by number (the Stat* constants).
package ib_trace_dpi_pkg;

  // Clears the image, the expected stream, the filter model and the words.
  import "DPI-C" function void ib_trace_init();
  // Program image (the bytes the test loaded).
  import "DPI-C" function void ib_trace_mem_write8(
    input int unsigned  addr,
    input byte unsigned data
  );
  // Expected stream: kind 1 instruction, 2 exception, 3 interrupt or NMI (ib_ret_kind_e),
  // 4 halt (pc = DPC, cause = DSTATUS.CAUSE), 5 resume; mem_* for the trace triggers.
  import "DPI-C" function void ib_trace_exp_clear();
  import "DPI-C" function longint unsigned ib_trace_exp_size();
  // One past the last expected event before limit that the filter model traces (0: none).
  import "DPI-C" function longint unsigned ib_trace_exp_traced_end(input longint unsigned limit);
  // After a compare: 1 when the traced expected events from the last one matched up to limit
  // are missing only because they retired in the cycles of the OVERFLOW that ends the decoded
  // stream (its PC is the first of them; all retired within max_cycles of it), or none is
  // missing; 0 otherwise.
  import "DPI-C" function int unsigned ib_trace_lost_at_end(
    input longint unsigned limit,
    input longint unsigned max_cycles
  );
  import "DPI-C" function void ib_trace_exp_push(
    input int unsigned     kind,
    input int unsigned     pc,
    input int unsigned     priv,
    input int unsigned     cause,
    input int unsigned     tval,
    input int unsigned     nmi,
    input int unsigned     mem_valid,
    input int unsigned     mem_we,
    input int unsigned     mem_addr,
    input longint unsigned cycle
  );
  // Filter model: TRCTRL fields and range bounds as written, the trigger registers, TRCTRL.EN.
  import "DPI-C" function void ib_trace_cfg(
    input int unsigned privm,
    input int unsigned privu,
    input int unsigned trigstart,
    input int unsigned r0mode,
    input int unsigned r1mode,
    input int unsigned r0lo,
    input int unsigned r0hi,
    input int unsigned r1lo,
    input int unsigned r1hi
  );
  import "DPI-C" function void ib_trace_cfg_trigger(
    input int unsigned n,
    input int unsigned tctrl,
    input int unsigned taddr
  );
  import "DPI-C" function void ib_trace_set_enable(input int unsigned en);
  // Triggers of the trace chains that fired (the HIT bits the trace unit sets).
  import "DPI-C" function int unsigned ib_trace_trigger_hits();
  // Buffer words in stream order.
  import "DPI-C" function void ib_trace_words_clear();
  import "DPI-C" function void ib_trace_words_push(input int unsigned w);
  import "DPI-C" function longint unsigned ib_trace_words_size();
  // Decodes the words (from_any_word: a wrapped buffer); 0 on success, else ib_trace_error().
  import "DPI-C" function int ib_trace_decode(
    input int unsigned from_any_word,
    input int unsigned period
  );
  // Compares the decoded stream with the expected one from expected event `first`, aligning
  // only with events retired at or after align_min_cycle; 0 on success.
  import "DPI-C" function int ib_trace_compare(
    input longint unsigned first,
    input longint unsigned align_min_cycle,
    input int unsigned     strict_start,
    input int unsigned     strict_end
  );
  import "DPI-C" function string ib_trace_error();
  // Words, decoded and expected events of the last window to a text file (debugging).
  import "DPI-C" function int ib_trace_dump(input string path);
  import "DPI-C" function longint unsigned ib_trace_stat(input int unsigned id);

  // Statistics: packets per KIND are ids 0 .. 15 (ib_trace_stat(KIND)).
  localparam int unsigned StatWords = 16;
  localparam int unsigned StatPackets = 17;
  localparam int unsigned StatSyncStart = 18;
  localparam int unsigned StatSyncPeriodic = 19;
  localparam int unsigned StatJumpLong = 20;
  localparam int unsigned StatRetLong = 21;
  localparam int unsigned StatTrapExc = 22;
  localparam int unsigned StatTrapIntr = 23;
  localparam int unsigned StatTrapNmi = 24;
  localparam int unsigned StatBranchBits = 25;
  localparam int unsigned StatInsns = 26;
  localparam int unsigned StatSkippedWords = 27;
  localparam int unsigned StatSkippedPackets = 28;
  localparam int unsigned StatGapReason0 = 29;  // + REASON (0 .. 4)
  localparam int unsigned StatMatched = 40;
  localparam int unsigned StatSkipped = 41;
  localparam int unsigned StatGaps = 42;
  localparam int unsigned StatAmbiguous = 43;
  localparam int unsigned StatStops = 44;
  localparam int unsigned StatLastIndex = 45;
  localparam int unsigned StatAfterGap = 46;
  localparam int unsigned StatIncl0 = 50;  // + range
  localparam int unsigned StatExcl0 = 52;  // + range
  localparam int unsigned StatPrivOutM = 54;
  localparam int unsigned StatPrivOutU = 55;
  localparam int unsigned StatStart = 56;
  localparam int unsigned StatStop = 57;
  localparam int unsigned StatNotStarted = 58;
  localparam int unsigned StatTraced = 59;
  // Packet kinds
  localparam int unsigned KindSync = 1;
  localparam int unsigned KindBmap = 2;
  localparam int unsigned KindJump = 3;
  localparam int unsigned KindRet = 4;
  localparam int unsigned KindTrap = 5;
  localparam int unsigned KindPriv = 6;
  localparam int unsigned KindHalt = 7;
  localparam int unsigned KindResume = 8;
  localparam int unsigned KindOverflow = 9;
  localparam int unsigned KindGap = 10;

endpackage : ib_trace_dpi_pkg
