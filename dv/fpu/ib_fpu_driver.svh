// ib_fpu_driver: drives ib_fpu cycle by cycle and feeds the scoreboard. Phases, changed every
// 5,000 checked operations:
//   stream  a request every cycle (held until taken), commit as soon as allowed, no stall, no
//           flush; every other stream phase issues the FMA group only (one per cycle expected);
//   mixed   random gaps, random commit delays, rsp_ready_i low one cycle in six, flushes;
//   single  one operation at a time (the unit idle before each), committed at once: the
//           latency of every operation is checked exactly;
//   stall   rsp_ready_i low in bursts of up to 15 cycles, late commits, more flushes.
// A request that is not taken is kept, replaced by another or withdrawn at random (the unit
// must allow it). Resets (asynchronous, in the middle of a cycle) come at random under traffic.
class ib_fpu_driver;
  typedef enum int {
    PH_STREAM = 0,
    PH_MIXED  = 1,
    PH_SINGLE = 2,
    PH_STALL  = 3
  } phase_e;

  virtual ib_fpu_if vif;
  ib_fpu_opgen      gen;
  ib_fpu_sb         sb;
  longint           now;
  phase_e           phase;
  int               phase_idx;
  bit               fma_only;
  ib_fpu_op         pending;
  int               stall_left;
  longint           next_reset;
  int               n_resets;
  // Stream figures (FMA-only stream phases): cycles and accepted operations
  longint           stream_cycles;
  longint           stream_acc;

  function new(virtual ib_fpu_if v);
    vif = v;
    gen = new();
    sb  = new();
  endfunction

  function int alloc_tag();
    int t = int'($urandom_range(63, 0));
    for (int i = 0; i < 64; i++) begin
      int c = (t + i) % 64;
      if (sb.tag_free(c, now) && !(pending != null && int'(pending.req.tag) == c)) return c;
    end
    return -1;
  endfunction

  function ib_fpu_op new_op();
    ib_fpu_op_e  op;
    int          t = alloc_tag();
    ib_fpu_req_t r;
    ib_fpu_op    o;
    if (t < 0) return null;
    op = fma_only ? ib_fpu_op_e'($urandom_range(6, 0)) : gen.pick_op();
    r  = gen.request(op, 6'(t));
    o  = new(r, gen.kind);
    return o;
  endfunction

  function void idle_inputs();
    vif.req_valid = 1'b0;
    vif.req       = '0;
    vif.commit    = 1'b0;
    vif.flush     = 1'b0;
    vif.rsp_ready = 1'b1;
  endfunction

  task do_reset(bit mid_cycle);
    if (mid_cycle) #2;
    vif.rst_n = 1'b0;
    idle_inputs();
    pending = null;
    repeat ($urandom_range(3, 1)) @(negedge vif.clk);
    now += 1;
    #1;
    if (vif.rsp_valid) sb.error("rsp_valid_o high in reset");
    vif.rst_n = 1'b1;
    sb.reset(now);
    n_resets++;
  endtask

  task run(longint n_ops);
    vif.rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    now       = 0;
    sb.reset(now);
    next_reset = 20_000 + longint'($urandom_range(20_000, 0));
    while (sb.n_checked < n_ops && sb.errors < 20) begin
      int idx = int'(sb.n_checked / 5000);
      if (idx != phase_idx || now == 0) begin
        phase_idx = idx;
        phase     = phase_e'(idx % 4);
        fma_only  = (phase == PH_STREAM) && ((idx / 4) % 2 == 0);
      end
      one_cycle();
      if (now >= next_reset && sb.live.size() != 0) begin
        do_reset(1'b1);
        next_reset = now + 150_000 + longint'($urandom_range(150_000, 0));
      end
    end
    drain();
  endtask

  // Ends the run: no new request, everything committed, every response taken
  task drain();
    int left = 3000;
    pending = null;
    while (sb.live.size() != 0 &&
    left--
    > 0) begin
      @(negedge vif.clk);
      now++;
      vif.req_valid = 1'b0;
      vif.flush     = 1'b0;
      vif.rsp_ready = 1'b1;
      vif.commit    = sb.next_commit(now) != null;
      #1;
      sb.cycle(now, 1'b0, null, vif.req_ready, vif.commit, 1'b0, vif.rsp_valid, 1'b1, vif.rsp,
               vif.idle);
    end
    if (sb.live.size() != 0) begin
      sb.error($sformatf(
               "%0d operations never answered, the first %s", sb.live.size(), sb.live[0].str()));
    end
  endtask

  function bit chance(int unsigned percent_x10);
    return $urandom_range(999, 0) < percent_x10;
  endfunction

  task one_cycle();
    bit commit;
    bit flush;
    bit ready;
    bit issue;
    @(negedge vif.clk);
    now++;
    // Request
    unique case (phase)
      PH_STREAM: issue = 1'b1;
      PH_MIXED:  issue = chance(700);
      PH_SINGLE: issue = sb.live.size() == 0 && pending == null && chance(500);
      default:   issue = chance(900);
    endcase
    if (pending != null && phase != PH_STREAM && phase != PH_SINGLE && chance(150)) begin
      pending = chance(500) ? null : new_op();  // withdrawn or replaced
    end
    if (pending == null && issue) pending = new_op();
    if (phase == PH_SINGLE && pending != null && sb.live.size() != 0) pending = null;
    // Commit, flush, response back-pressure
    commit = sb.next_commit(now) != null;
    unique case (phase)
      PH_STREAM, PH_SINGLE: flush = 1'b0;
      PH_MIXED: begin
        commit &= chance(600);
        flush = chance(4);
      end
      default: begin
        commit &= chance(300);
        flush = chance(10);
      end
    endcase
    if (stall_left > 0) begin
      ready = 1'b0;
      stall_left--;
    end else begin
      ready = 1'b1;
      if (phase == PH_MIXED && chance(160)) ready = 1'b0;
      if (phase == PH_STALL && chance(60)) stall_left = int'($urandom_range(15, 1));
    end
    vif.req_valid = pending != null;
    vif.req       = (pending != null) ? pending.req : ib_fpu_req_t'('0);
    vif.commit    = commit;
    vif.flush     = flush;
    vif.rsp_ready = ready;
    #1;
    if (fma_only) begin
      stream_cycles++;
      if (vif.req_valid && vif.req_ready) stream_acc++;
    end
    sb.cycle(now, vif.req_valid, pending, vif.req_ready, commit, flush, vif.rsp_valid, ready,
             vif.rsp, vif.idle);
    if (vif.req_valid && vif.req_ready) pending = null;
  endtask
endclass : ib_fpu_driver
