// ib_test_dbg_trig_halt: debug triggers with the halt action under a running program (+PROG)
// with the reference-model scoreboard checking every retired instruction. The trigger register
// map (TCTRLn at 0x040 + 8n, TADDRn at 0x044 + 8n, fields) is typed in from the run-control
// debug chapter. Each setup arms one or two triggers and resumes; at every halt it checks
// DSTATUS (cause trigger, PRV M), DPC, that the instruction at DPC has not retired (the last
// record's next PC is DPC: nothing at or after it executed), the HIT bits (set exactly for the
// armed triggers, then cleared by the disarming write); then it steps the instruction with the
// triggers disarmed and checks its record against the setup: the PC for an execute trigger,
// the kind of access and the effective address within the armed range for a load or store
// trigger. Trigger 3 stays armed throughout as an execute trigger on every address enabled in
// U-mode only: it must never fire in these M-mode programs. The first execute halt is resumed
// with the trigger still armed: the core must halt again at once without a record.
//   c_mix: a store range on arr (GE chained to LT), a load range on buf_a (the same), an exact
//     execute trigger on fib, a store mask over the 4 KiB below the stack top; each three
//     times.
//   periph: a load/store mask over the peripheral window at every device access of the
//     program (its error-window faults too), so that no device access may be made before the
//     halt (the scoreboard rejects a peripheral access without a retired instruction).
// Then all triggers are cleared and the program must end with exit code 0.
class ib_test_dbg_trig_halt extends ib_test_base;

  // Trigger registers and TCTRL fields (run-control debug chapter, triggers)
  localparam bit [11:0] Tctrl0 = 12'h040;
  localparam bit [11:0] Taddr0 = 12'h044;
  localparam bit [31:0] TExec = 32'h1 << 0;
  localparam bit [31:0] TLoad = 32'h1 << 1;
  localparam bit [31:0] TStore = 32'h1 << 2;
  localparam bit [31:0] TM = 32'h1 << 3;
  localparam bit [31:0] TU = 32'h1 << 4;
  localparam bit [31:0] TMask = 32'd1 << 5;
  localparam bit [31:0] TGe = 32'd2 << 5;
  localparam bit [31:0] TLt = 32'd3 << 5;
  localparam bit [31:0] TChain = 32'h1 << 7;
  localparam bit [31:0] THalt = 32'h1 << 8;
  localparam bit [31:0] THit = 32'h1 << 9;
  localparam bit [2:0] CauseTrigger = 3'd2;
  localparam bit [31:0] PeriphBase = 32'h4000_0000;
  localparam bit [31:0] PeriphMask = 32'h0fff_ffff;  // with the zero above: 512 MiB

  typedef enum int {
    K_EXEC,
    K_LOAD,
    K_STORE,
    K_DEV
  } kind_e;

  // One setup: the triggers it arms (TCTRL, TADDR per trigger 0 to 2; 0 = unused), the kind of
  // instruction it stops, the address range its record must fall in, and how often it runs.
  typedef struct {
    string          name;
    bit [2:0][31:0] ctrl;
    bit [2:0][31:0] addr;
    kind_e          kind;
    bit [31:0]      lo;
    bit [31:0]      hi;     // exclusive
    int unsigned    times;
  } setup_t;

  string prog;
  ib_dbg_ops dbg;
  bit rearm_checked;

  function new(ib_tb_vifs vifs);
    super.new("dbg_trig_halt", vifs);
    if (!$value$plusargs("PROG=%s", prog)) prog = "";
    name       = {"dbg_trig_halt_", prog};
    max_cycles = 3_000_000;
  endfunction

  // A setup with no trigger armed yet.
  function setup_t new_setup(string name, kind_e kind, bit [31:0] lo, bit [31:0] hi,
                             int unsigned times);
    setup_t s;
    s.name  = name;
    s.ctrl  = '0;
    s.addr  = '0;
    s.kind  = kind;
    s.lo    = lo;
    s.hi    = hi;
    s.times = times;
    return s;
  endfunction

  // [lo, hi): trigger 1 (>=) chained to trigger 2 (<), which halts.
  function setup_t range_setup(string name, kind_e kind, bit [31:0] lo, bit [31:0] hi,
                               int unsigned times);
    setup_t        s = new_setup(name, kind, lo, hi, times);
    bit     [31:0] k = (kind == K_LOAD) ? TLoad : TStore;
    s.ctrl[1] = k | TM | TGe | TChain;
    s.addr[1] = lo;
    s.ctrl[2] = k | TM | TLt | THalt;
    s.addr[2] = hi;
    return s;
  endfunction

  // Trigger 0 alone.
  function setup_t single_setup(string name, kind_e kind, bit [31:0] ctrl, bit [31:0] addr,
                                bit [31:0] lo, bit [31:0] hi, int unsigned times);
    setup_t s = new_setup(name, kind, lo, hi, times);
    s.ctrl[0] = ctrl;
    s.addr[0] = addr;
    return s;
  endfunction

  task arm(setup_t s);
    for (int unsigned n = 0; n < 3; n++) begin
      dbg.wr_ok(Taddr0 + 12'(8 * n), s.addr[n]);
      dbg.wr_ok(Tctrl0 + 12'(8 * n), s.ctrl[n]);
    end
  endtask

  // Checks the HIT bits (set for the armed triggers only) and disarms triggers 0 to 2.
  task check_hits_disarm(setup_t s, int unsigned i);
    bit [31:0] v;
    for (int unsigned n = 0; n < 4; n++) begin
      dbg.rd_ok(Tctrl0 + 12'(8 * n), v);
      if (n < 3) begin
        check(v == (s.ctrl[n] | ((s.ctrl[n] != 0) ? THit : 32'h0)), $sformatf(
              "%s %0d: TCTRL%0d %h, armed %h", s.name, i, n, v, s.ctrl[n]));
      end else begin
        check(v == (TExec | TU | TGe | THalt), $sformatf(
              "%s %0d: TCTRL3 %h: the U-mode trigger changed or fired", s.name, i, v));
      end
    end
    for (int unsigned n = 0; n < 3; n++) dbg.wr_ok(Tctrl0 + 12'(8 * n), 32'h0);
    dbg.rd_ok(Tctrl0, v);
    check(v == 32'h0, $sformatf("%s %0d: TCTRL0 %h after writing 0", s.name, i, v));
  endtask

  // The halt of a setup: cause, privilege, DPC, nothing at DPC retired.
  task check_halt(setup_t s, int unsigned i, bit [31:0] st, output bit [31:0] dpc);
    check(ib_dbg_ops::cause(st) == CauseTrigger, $sformatf(
          "%s %0d: DSTATUS %h: cause %0d, trigger expected", s.name, i, st, ib_dbg_ops::cause(st)));
    check(st[ib_dbg_ops::StPrvLsb+:2] == 2'b11, $sformatf(
          "%s %0d: DSTATUS %h: PRV not M", s.name, i, st));
    dbg.rd_ok(ib_dbg_ops::Dpc, dpc);
    check(dbg.last_next_pc == dpc, $sformatf(
          "%s %0d: DPC %h, next PC of the last record %h", s.name, i, dpc, dbg.last_next_pc));
    if (s.kind == K_EXEC) begin
      check(dpc == s.addr[0], $sformatf("%s %0d: DPC %h, trigger at %h", s.name, i, dpc, s.addr[0]
            ));
    end
  endtask

  // The stepped record of the stopped instruction.
  task check_record(setup_t s, int unsigned i, bit [31:0] dpc);
    ib_pkg::ib_retire_t r = dbg.last_rec;
    bit                 in_range;
    check(r.pc == dpc, $sformatf("%s %0d: stepped record at %h, DPC %h", s.name, i, r.pc, dpc));
    unique case (s.kind)
      K_EXEC: begin
        check(r.kind != ib_pkg::RET_INTR, $sformatf("%s %0d: interrupt record", s.name, i));
      end
      K_LOAD, K_STORE: begin
        in_range = (r.mem_addr >= s.lo) && (r.mem_addr < s.hi);
        check(
            r.kind == ib_pkg::RET_INSN && r.mem_valid && (r.mem_we == (s.kind == K_STORE)) &&
                  in_range,
            $sformatf(
            "%s %0d: record kind %0d mem %0d we %0d addr %h, outside [%h, %h)",
            s.name,
            i,
            r.kind,
            r.mem_valid,
            r.mem_we,
            r.mem_addr,
            s.lo,
            s.hi
            ));
      end
      default: begin
        // A device access, or the access fault of the error window (mtval = the address).
        if (r.kind == ib_pkg::RET_EXC) begin
          in_range = (r.cause == 32'd5 || r.cause == 32'd7) && (r.tval >= s.lo) && (r.tval < s.hi);
        end else begin
          in_range = r.kind == ib_pkg::RET_INSN && r.mem_valid && (r.mem_addr >= s.lo) &&
              (r.mem_addr < s.hi);
        end
        check(in_range, $sformatf(
              "%s %0d: record kind %0d cause %0d addr %h tval %h",
              s.name,
              i,
              r.kind,
              r.cause,
              r.mem_addr,
              r.tval
              ));
      end
    endcase
  endtask

  // Runs a setup: times halts (0: until the program ends, at least 8).
  task run_setup(setup_t s, ref int unsigned total);
    bit              [31:0] st;
    bit              [31:0] dpc;
    bit                     ok;
    longint unsigned        n0;
    int unsigned            i = 0;
    while (errors.size() == 0 && env.failure() == "" && (s.times == 0 || i < s.times)) begin
      arm(s);
      dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
      dbg.wait_halted(6000, 1'b1, st, ok);
      if (!ok) begin
        if (s.times == 0 && env.sb.tohost_seen) break;
        fail($sformatf("%s %0d: no halt (program ended: %0d)", s.name, i, env.sb.tohost_seen));
        return;
      end
      check_halt(s, i, st, dpc);
      // Resumed with the trigger still armed, the instruction stops again at once.
      if (s.kind == K_EXEC && !rearm_checked) begin
        rearm_checked = 1'b1;
        n0            = dbg.n_rec;
        dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
        dbg.wait_halted(64, 1'b1, st, ok);
        check(ok, $sformatf("%s: no halt after resuming with the trigger armed", s.name));
        check_halt(s, i, st, dpc);
        check(dbg.n_rec == n0, $sformatf("%s: %0d records between the halts", s.name, dbg.n_rec - n0
              ));
      end
      check_hits_disarm(s, i);
      n0 = dbg.n_rec;
      dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::Step | ib_dbg_ops::ResumeReq);
      dbg.wait_halted(64, 1'b1, st, ok);
      check(ok && ib_dbg_ops::cause(st) == ib_dbg_ops::CauseStep, $sformatf(
            "%s %0d: step: DSTATUS %h", s.name, i, st));
      check(dbg.n_rec == n0 + 1, $sformatf("%s %0d: step: %0d records", s.name, i, dbg.n_rec - n0));
      check_record(s, i, dpc);
      i++;
      total++;
    end
    if (s.times == 0) check(i >= 8, $sformatf("%s: %0d halts, at least 8 expected", s.name, i));
  endtask

  task body();
    ib_mem_image        img;
    setup_t             setups    [$];
    int                 code;
    int unsigned        total = 0;
    bit          [31:0] st;
    bit                 ok;
    bit          [31:0] stack;
    if (prog == "") begin
      fail("no +PROG given");
      return;
    end
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    stack = img.sym("__stack_top");
    check(stack[11:0] == 12'h0, $sformatf("stack top %h not 4 KiB aligned", stack));
    if (prog == "c_mix") begin
      setups.push_back(range_setup(
                       "store range arr", K_STORE, img.sym("arr"), img.sym("arr") + 32'd256, 3));
      setups.push_back(range_setup(
                       "load range buf_a", K_LOAD, img.sym("buf_a"), img.sym("buf_a") + 32'd96, 3));
      setups.push_back(single_setup("exec fib", K_EXEC, TExec | TM | THalt, img.sym("fib"), 0, 0, 3
                       ));
      // Mask: the 4 KiB block below the stack top (TADDR's trailing ones and the zero above
      // them are don't-care bits).
      setups.push_back(single_setup(
                       "store mask stack",
                       K_STORE,
                       TStore | TM | TMask | THalt,
                       stack - 32'h1000 + 32'h7ff,
                       stack - 32'h1000,
                       stack,
                       3
                       ));
    end else if (prog == "periph") begin
      setups.push_back(single_setup(
                       "device mask",
                       K_DEV,
                       TLoad | TStore | TM | TMask | THalt,
                       PeriphBase | PeriphMask,
                       PeriphBase,
                       PeriphBase + 32'h2000_0000,
                       0
                       ));
    end else begin
      fail($sformatf("no trigger setups for program %s", prog));
      return;
    end
    dbg = new(this, env.apb, vifs.probe);
    dbg.settle();
    fork
      dbg.monitor();
    join_none
    // Halt on reset is not used: the first setup is armed in a first halt.
    dbg.wr_ok(Taddr0 + 12'(8 * 3), 32'h0);
    dbg.wr_ok(Tctrl0 + 12'(8 * 3), TExec | TU | TGe | THalt);
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
    start_fetch();
    dbg.wait_halted(64, 1'b0, st, ok);
    if (!ok) begin
      fail("no first halt");
      return;
    end
    foreach (setups[k]) run_setup(setups[k], total);
    if (errors.size() != 0) return;
    dbg.wr_ok(Tctrl0 + 12'(8 * 3), 32'h0);
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    run_program(max_cycles - 10_000, code);
    if (code > 0) fail($sformatf("exit code %0d", code));
    note($sformatf(
         "%0d trigger halts, %0d instructions, %0d exceptions in %0d cycles",
         total,
         env.sb.n_insn,
         env.sb.n_exc,
         cycle()
         ));
  endtask

endclass : ib_test_dbg_trig_halt
