// ib_apb_monitor: passive monitor of the APB4 debug port: completed transfers go to done_q.
class ib_apb_monitor;

  virtual ib_apb_if  vif;
  string             name;
  ib_apb_txn         done_q[$];

  local int unsigned waits;

  function new(string name, virtual ib_apb_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task run();
    forever begin
      if (vif.psel !== 1'b1) @(vif.psel);
      @(posedge vif.pclk);
      if (vif.presetn !== 1'b1) continue;
      if (vif.psel === 1'b1 && vif.penable === 1'b1) begin
        if (vif.pready === 1'b1) begin
          ib_apb_txn t = new();
          t.write       = vif.pwrite;
          t.addr        = vif.paddr;
          t.wdata       = vif.pwdata;
          t.strb        = vif.pstrb;
          t.rdata       = vif.prdata;
          t.slverr      = (vif.pslverr === 1'b1);
          t.wait_states = waits;
          done_q.push_back(t);
          waits = 0;
        end else begin
          waits++;
        end
      end
    end
  endtask

endclass : ib_apb_monitor
