// ib_periph_monitor: passive monitor of the peripheral port. Pairs each request with its
// response; completed accesses go to done_q (the scoreboard takes device read values from
// there, never from the core) and are counted. max_latency is the largest request-to-response
// distance seen.
class ib_periph_monitor;

  virtual ib_periph_if   vif;
  string                 name;
  ib_periph_txn          done_q                                           [$];
  int unsigned           n_reads;
  int unsigned           n_writes;
  int unsigned           n_errors;
  longint unsigned       max_latency;

  bit                    verbose;  // print every access (+PERIPH_VERBOSE)

  local ib_periph_txn    cur;
  local longint unsigned cycle;

  function new(string name, virtual ib_periph_if vif);
    this.name = name;
    this.vif  = vif;
    verbose   = $test$plusargs("PERIPH_VERBOSE");
  endfunction

  task run();
    forever begin
      if (cur == null && vif.req !== 1'b1 && vif.rst_n === 1'b1) @(vif.req or vif.rst_n);
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        cur = null;
        continue;
      end
      if (vif.rvalid === 1'b1 && cur != null) begin
        cur.rdata = vif.rdata;
        cur.err   = vif.err;
        cur.t_rsp = cycle;
        if (cycle - cur.t_req > max_latency) max_latency = cycle - cur.t_req;
        if (cur.we) n_writes++;
        else n_reads++;
        if (cur.err) n_errors++;
        if (verbose) $display("[%0d] %s: %s", cycle, name, cur.sprint());
        done_q.push_back(cur);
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
