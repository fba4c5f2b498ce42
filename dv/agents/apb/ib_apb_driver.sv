// ib_apb_driver: APB4 master on the debug port of ib_top (debug clock). A transfer is a setup
// phase, then the access phase held until pready; a transfer without pready after max_wait
// cycles is abandoned and marked timed out (the checker then flags the protocol). Random idle
// cycles between transfers.
class ib_apb_driver;

  virtual ib_apb_if vif;
  string            name;
  int unsigned      max_wait = 64;
  int unsigned      idle_max = 3;

  function new(string name, virtual ib_apb_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task drive_idle();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.paddr   <= '0;
    vif.pwrite  <= 1'b0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= '0;
  endtask

  task transfer(ib_apb_txn t);
    repeat ($urandom % (idle_max + 1)) @(posedge vif.pclk);
    @(posedge vif.pclk);
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.paddr   <= t.addr;
    vif.pwrite  <= t.write;
    vif.pwdata  <= t.write ? t.wdata : 32'h0;
    vif.pstrb   <= t.write ? t.strb : 4'h0;
    vif.pprot   <= 3'b000;
    @(posedge vif.pclk);
    vif.penable <= 1'b1;
    t.wait_states = 0;
    t.timed_out   = 1'b0;
    forever begin
      @(posedge vif.pclk);
      if (vif.pready === 1'b1) break;
      t.wait_states++;
      if (t.wait_states >= max_wait) begin
        t.timed_out = 1'b1;
        break;
      end
    end
    t.rdata  = vif.prdata;
    t.slverr = (vif.pslverr === 1'b1);
    drive_idle();
  endtask

endclass : ib_apb_driver
