// ib_ic_env: the I-cache unit testbench's components and their cycle loop. Every falling edge
// samples the fill monitor, the AXI slave, the event checker, the fetch checker and the fetcher
// in that order (the fill monitor reads the lookup stage before the fetch checker retires its
// response); every rising edge + 1 ps drives the AXI slave and the fetcher. A low reset clears
// every component's state (the memory image stays).
class ib_ic_env;

  virtual ib_ic_fetch_if vif;
  virtual ib_ic_fill_if fvif;
  virtual ib_axi_if avif;
  ib_ic_mem_model mem;
  mailbox #(ib_ic_blk_err) blk_mb;
  mailbox #(ib_ic_ev_exp) ev_mb;
  ib_ic_axi_slave slv;
  ib_ic_fetch_checker chk;
  ib_ic_event_checker evc;
  ib_ic_fill_monitor mon;
  ib_ic_fetcher fet;
  bit rst_seen;
  int unsigned n_resets;

  function new(virtual ib_ic_fetch_if vif, virtual ib_ic_fill_if fvif, virtual ib_axi_if avif);
    this.vif  = vif;
    this.fvif = fvif;
    this.avif = avif;
    mem       = new();
    blk_mb    = new();
    ev_mb     = new();
    slv       = new(avif, mem, blk_mb, ev_mb);
    chk       = new(vif, mem, blk_mb);
    evc       = new(vif, ev_mb);
    mon       = new(fvif, vif, avif, chk);
    fet       = new(vif, chk, mem);
    mon.slv   = slv;
    fet.slv   = slv;
  endfunction

  function void reset();
    slv.reset();
    chk.reset();
    evc.reset();
    mon.reset();
    fet.reset();
    mem.inval_all();  // the walk after reset invalidates every line
    avif.arready = 1'b0;
    avif.rvalid  = 1'b0;
  endfunction

  task run();
    fork
      forever begin
        @(negedge vif.clk);
        if (!vif.rst_n) begin
          if (!rst_seen) begin
            reset();
            n_resets++;
          end
          rst_seen = 1'b1;
        end else begin
          rst_seen = 1'b0;
          mon.sample();
          slv.sample();
          evc.sample();
          chk.sample();
          fet.sample();
        end
      end
      forever begin
        @(posedge vif.clk);
        #1;
        if (vif.rst_n) slv.drive();
        else begin
          avif.arready = 1'b0;
          avif.rvalid  = 1'b0;
        end
        fet.drive();
      end
    join_none
  endtask

  // All traffic answered and the bus idle.
  function bit quiet();
    return chk.live.size() == 0 && slv.idle() && !vif.busy && vif.idle;
  endfunction

endclass : ib_ic_env
