// ib_periph_monitor: passive monitor of the peripheral port. Pairs each request with its
// response; completed accesses go to done_q (the scoreboard takes device read values from
// there, never from the core) and are counted. max_latency is the largest request-to-response
// distance seen.
// Response timeout (timeout > 0, ib_top's peripheral timeout in cycles): a request without a
// response in the timeout cycles that follow it is completed at the expiry with err and
// timed_out set (ib_top answers the core with an error then); a response in the expiry cycle
// itself is a normal response. The late response, when it comes, is counted in n_late and
// dropped. From the expiry until the late response the port is quarantined: ib_top answers new
// accesses with an error and no bus cycle; quarantined_near() tells the scoreboard so.
class ib_periph_monitor;

  virtual ib_periph_if vif;
  string name;
  ib_periph_txn done_q[$];
  ib_periph_txn log_q[$];  // when keep_log
  bit keep_log;
  int unsigned timeout;  // response timeout in cycles (0: none)
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned n_errors;
  int unsigned n_timeouts;
  int unsigned n_late;  // late responses after a timeout (dropped)
  longint unsigned max_latency;

  bit verbose;  // print every access (+PERIPH_VERBOSE)

  local ib_periph_txn cur;
  local longint unsigned cycle;
  local bit late_pending;  // a timed-out access's response has not come yet
  local longint unsigned quar_from;  // last quarantine: expiry cycle
  local longint unsigned quar_to;  // last quarantine: late response cycle
  local bit quar_seen;

  function new(string name, virtual ib_periph_if vif);
    this.name = name;
    this.vif  = vif;
    verbose   = $test$plusargs("PERIPH_VERBOSE");
  endfunction

  // True while the port is quarantined, or if cycle c lies in the last quarantine or up to slack
  // cycles after it.
  function bit quarantined_near(longint unsigned c, int unsigned slack);
    if (late_pending) return 1'b1;
    return quar_seen && c >= quar_from && c <= quar_to + slack;
  endfunction

  local function void complete(ib_periph_txn t);
    if (cycle - t.t_req > max_latency) max_latency = cycle - t.t_req;
    if (t.we) n_writes++;
    else n_reads++;
    if (t.err) n_errors++;
    if (verbose) $display("[%0d] %s: %s", cycle, name, t.sprint());
    done_q.push_back(t);
    if (keep_log) log_q.push_back(t);
  endfunction

  task run();
    forever begin
      if (cur == null && !late_pending && vif.req !== 1'b1 && vif.rst_n === 1'b1) begin
        @(vif.req or vif.rst_n);
      end
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        cur          = null;
        late_pending = 1'b0;
        continue;
      end
      if (vif.rvalid === 1'b1 && cur != null) begin
        cur.rdata = vif.rdata;
        cur.err   = vif.err;
        cur.t_rsp = cycle;
        complete(cur);
        cur = null;
      end else if (vif.rvalid === 1'b1 && late_pending) begin
        n_late++;
        late_pending = 1'b0;
        quar_to      = cycle;
        if (verbose) $display("[%0d] %s: late response dropped", cycle, name);
      end
      // No response in the cycle the counter expires: the access is completed with an error.
      if (cur != null && timeout != 0 && cycle - cur.t_req >= timeout) begin
        cur.err       = 1'b1;
        cur.timed_out = 1'b1;
        cur.t_rsp     = cycle;
        n_timeouts++;
        late_pending = 1'b1;
        quar_seen    = 1'b1;
        quar_from    = cycle;
        quar_to      = cycle;
        complete(cur);
        cur = null;
      end
      if (vif.req === 1'b1) begin
        cur       = new();
        cur.we    = vif.we;
        cur.addr  = vif.addr;
        cur.be    = vif.be;
        cur.wdata = vif.wdata;
        cur.t_req = cycle;
        if (verbose) $display("[%0d] %s: request %s", cycle, name, cur.sprint());
      end
    end
  endtask

endclass : ib_periph_monitor
