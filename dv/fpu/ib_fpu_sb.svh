// ib_fpu_sb: scoreboard of the FP unit bench, with the commit, kill and completion model of the
// FP unit chapter. Called once per cycle with the inputs driven and the outputs sampled before
// the rising edge. Checks:
//  - every response (matched by tag) against the reference model: result, fflags, dst_int, rd;
//    only for an accepted, committed, not killed operation, once (no duplicate, no response for
//    a killed or unknown operation), in completion order (the earliest-completing live
//    operation first), never before its completion cycle t + L or its commit;
//  - exact latency: a response is first presented in max(t + L, commit cycle) when every
//    earlier-completing operation was answered before that cycle and no queue entry of a killed
//    operation can be ahead of it;
//  - rsp_valid_o holds with a stable rsp_o until taken;
//  - acceptance: a request is never taken when its completion cycle is reserved, when it is an
//    FDIV or FSQRT and the divider is busy (14 cycles after the last one, or until the cycle
//    after the flush that killed it), or when 8 operations are in the unit; and is always taken
//    when none of these can hold (counting possible queue entries of killed operations);
//  - idle_o low while an operation is outstanding, high when none can be.
class ib_fpu_sb;
  ib_fpu_op live[$];  // accepted, not answered, not killed (acceptance order)
  ib_fpu_op dead[$];  // killed at or after completion (its queue entry may be present)
  bit reserved[longint];  // completion cycles reserved (killed operations included)
  bit tag_busy[64];
  longint tag_free_at[64];  // quarantine of a killed operation's tag
  longint last_div_acc;
  longint div_free_from;
  longint last_take;
  longint last_kill;
  bit prev_valid;
  bit prev_taken;
  ib_fpu_rsp_t prev_rsp;
  ib_fpu_cov cov;
  int errors;
  longint n_checked;
  longint n_accepted;
  longint n_killed;
  longint n_exact;
  longint n_refused;
  longint n_tie;  // checked results the model rounded from a tie
  longint n_full;  // requests refused with eight live operations in the unit

  function new();
    cov = new();
    reset(0);
  endfunction

  function void error(string s);
    errors++;
    if (errors <= 20) $display("FAIL fpu: %s", s);
  endfunction

  // Reset of the unit: every operation in flight is gone.
  function void reset(longint now);
    live.delete();
    dead.delete();
    reserved.delete();
    foreach (tag_busy[i]) begin
      tag_busy[i]    = 1'b0;
      tag_free_at[i] = 0;
    end
    last_div_acc  = now - 100;
    div_free_from = now - 100;
    last_take     = now - 100;
    last_kill     = now - 100;
    prev_valid    = 1'b0;
    prev_taken    = 1'b0;
  endfunction

  function bit tag_free(int t, longint now);
    return !tag_busy[t] && tag_free_at[t] <= now;
  endfunction

  // The oldest operation commit_i may commit in cycle now (accepted in an earlier cycle).
  function ib_fpu_op next_commit(longint now);
    foreach (live[i]) if (!live[i].committed) return (live[i].t_acc < now) ? live[i] : null;
    return null;
  endfunction

  function bit div_free(longint now);
    return now >= last_div_acc + 14 || (div_free_from > last_div_acc && now >= div_free_from);
  endfunction

  function int dead_possible(longint now);
    int n = 0;
    foreach (dead[i]) if (dead[i].t_clear < 0 || dead[i].t_clear > now) n++;
    return n;
  endfunction

  function void cycle(longint now, bit req_valid, ib_fpu_op req_op, bit req_ready, bit commit,
                      bit flush, bit rsp_valid, bit rsp_ready, ib_fpu_rsp_t rsp, bit idle);
    // Acceptance rules, from the state at the start of this cycle
    if (req_valid) begin
      int lat = ib_fpu_op::latency(req_op.req.op);
      bit slot = reserved.exists(now + longint'(lat));
      bit divb = fpu_datapath(req_op.req.op) == FPU_DP_DIV && !div_free(now);
      int lower = live.size();
      int upper = lower + dead_possible(now);
      if (req_ready && (slot || divb || lower >= FpuMaxOut)) begin
        error($sformatf(
              "cycle %0d: took %s (slot reserved %0d, divider busy %0d, %0d in the unit)",
              now,
              req_op.str(),
              slot,
              divb,
              lower
              ));
      end
      if (!req_ready && !slot && !divb && upper < FpuMaxOut) begin
        error($sformatf(
              "cycle %0d: refused %s with its slot and the divider free, %0d in the unit",
              now,
              req_op.str(),
              upper
              ));
      end
      if (!req_ready) n_refused++;
      if (!req_ready && lower >= FpuMaxOut) n_full++;
    end
    // idle_o (registered): outstanding operations at the start of the cycle
    if (live.size() != 0 && idle) begin
      error($sformatf("cycle %0d: idle_o high with %0d operations outstanding", now, live.size()));
    end
    if (live.size() == 0 && dead_possible(now) == 0 && last_kill < now - 1 && !idle) begin
      error($sformatf("cycle %0d: idle_o low with no operation outstanding", now));
    end
    // Commit of the oldest uncommitted operation
    if (commit) begin
      ib_fpu_op o = next_commit(now);
      if (o == null) begin
        error($sformatf("cycle %0d: bench gave commit_i with nothing to commit", now));
      end else begin
        o.committed = 1'b1;
        o.t_cmt     = now;
      end
    end
    // Response
    if (prev_valid && !prev_taken) begin
      if (!rsp_valid) error($sformatf("cycle %0d: rsp_valid_o dropped before rsp_ready_i", now));
      else if (rsp != prev_rsp) error($sformatf("cycle %0d: rsp_o changed while waiting", now));
    end
    if (rsp_valid) check_rsp(now, rsp, rsp_ready, !(prev_valid && !prev_taken));
    prev_valid = rsp_valid;
    prev_taken = rsp_ready;
    prev_rsp   = rsp;
    // Acceptance
    if (req_valid && req_ready) begin
      req_op.t_acc            = now;
      req_op.t_done           = now + longint'(ib_fpu_op::latency(req_op.req.op));
      reserved[req_op.t_done] = 1'b1;
      if (fpu_datapath(req_op.req.op) == FPU_DP_DIV) last_div_acc = now;
      tag_busy[req_op.req.tag] = 1'b1;
      live.push_back(req_op);
      n_accepted++;
    end
    // Flush: every uncommitted operation dies, the one taken in this cycle too
    if (flush) begin
      ib_fpu_op keep[$];
      foreach (live[i]) begin
        ib_fpu_op o = live[i];
        if (o.committed) begin
          keep.push_back(o);
          continue;
        end
        o.killed = 1'b1;
        o.t_kill = now;
        n_killed++;
        last_kill              = now;
        tag_busy[o.req.tag]    = 1'b0;
        tag_free_at[o.req.tag] = now + 200;
        if (fpu_datapath(o.req.op) == FPU_DP_DIV && o.t_acc == last_div_acc)
          div_free_from = now + 1;
        if (now >= o.t_done) dead.push_back(o);
      end
      live = keep;
    end
    // Queue entries of killed operations: gone some cycles after everything ahead has left
    foreach (dead[i]) begin
      if (dead[i].t_clear < 0) begin
        bit ahead = 1'b0;
        foreach (live[j]) if (live[j].t_done < dead[i].t_done) ahead = 1'b1;
        if (!ahead) dead[i].t_clear = now + 10;
      end
    end
    while (dead.size() != 0 && dead[0].t_clear >= 0 && dead[0].t_clear < now - 400) begin
      void'(dead.pop_front());
    end
    if (reserved.size() > 64) begin
      longint k;
      if (reserved.first(k) != 0)
        while (k < now) begin
          reserved.delete(k);
          if (reserved.first(k) == 0) break;
        end
    end
  endfunction

  function void check_rsp(longint now, ib_fpu_rsp_t rsp, bit taken, bit first);
    ib_fpu_op o = null;
    int       idx = -1;
    foreach (live[i]) begin
      if (live[i].req.tag == rsp.tag) begin
        o   = live[i];
        idx = i;
      end
    end
    if (o == null) begin
      error($sformatf(
            "cycle %0d: response with tag %0d: no outstanding operation (killed, %s)",
            now,
            rsp.tag,
            "answered twice or never accepted"
            ));
      return;
    end
    if (first) begin
      longint p = (o.t_cmt > o.t_done) ? o.t_cmt : o.t_done;
      bit     exact = (last_take < p);
      o.t_pres = now;
      foreach (live[i]) begin
        if (live[i] != o && live[i].t_done < o.t_done) begin
          error($sformatf(
                "cycle %0d: %s presented before %s (completion order)", now, o.str(), live[i].str()
                ));
        end
      end
      if (!o.committed) error($sformatf("cycle %0d: %s presented before its commit", now, o.str()));
      if (now < p) error($sformatf("cycle %0d: %s presented before cycle %0d", now, o.str(), p));
      foreach (dead[i]) begin
        if (dead[i].t_done < o.t_done && (dead[i].t_clear < 0 || dead[i].t_clear > p)) exact = 0;
      end
      if (exact) begin
        n_exact++;
        if (now != p) begin
          error($sformatf(
                "cycle %0d: %s presented %0d cycles late (taken %0d, done %0d, %s %0d)",
                now,
                o.str(),
                now - p,
                o.t_acc,
                o.t_done,
                "commit",
                o.t_cmt
                ));
        end
      end
    end
    if (!taken) return;
    if (rsp.result != o.exp_result || rsp.fflags != o.exp_flags ||
        rsp.dst_int != o.exp_dst_int || rsp.rd != o.req.rd) begin
      error($sformatf(
            "%s: expected result %08x flags %05b dst_int %0d rd %0d, got %08x %05b %0d %0d",
            o.str(),
            o.exp_result,
            o.exp_flags,
            o.exp_dst_int,
            o.req.rd,
            rsp.result,
            rsp.fflags,
            rsp.dst_int,
            rsp.rd
            ));
    end
    o.answered = 1'b1;
    live.delete(idx);
    tag_busy[o.req.tag] = 1'b0;
    last_take           = now;
    n_checked++;
    if (o.exp_tie) n_tie++;
    cov.sample(o);
  endfunction
endclass : ib_fpu_sb
