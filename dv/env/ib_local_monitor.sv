// ib_local_monitor: accesses of the core-local register block as the device bridge makes them
// (one-cycle access, answer in the same cycle), in order, for the scoreboard: the read data of a
// device load from a core-local page, and whether an access was answered with an error. Device
// accesses are one at a time, so the queue order is the retirement order.
class ib_local_monitor;

  typedef struct {
    bit [31:0]       addr;
    bit              we;
    bit [3:0]        be;
    bit [31:0]       wdata;
    bit [31:0]       rdata;
    bit              err;
    longint unsigned cycle;
  } acc_t;

  virtual ib_fault_if vif;
  acc_t               done_q[$];
  longint unsigned    cycle;

  function new(virtual ib_fault_if vif);
    this.vif = vif;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rst_n !== 1'b1) begin
        done_q = {};
        continue;
      end
      if (vif.local_valid === 1'b1) begin
        acc_t a;
        a.addr  = vif.local_req.addr;
        a.we    = vif.local_req.we;
        a.be    = vif.local_req.be;
        a.wdata = vif.local_req.wdata;
        a.rdata = vif.local_rsp.rdata;
        a.err   = vif.local_rsp.err;
        a.cycle = cycle;
        done_q.push_back(a);
      end
    end
  endtask

endclass : ib_local_monitor
