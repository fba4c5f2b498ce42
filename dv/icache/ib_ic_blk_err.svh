// ib_ic_blk_err: notice from the AXI slave model to the fetch checker: the fetch block at addr
// may be answered with err up to cycle last_cycle (an error beat or a stalled transaction that
// times out covered it).
class ib_ic_blk_err;
  bit              [31:0] addr;
  longint unsigned        last_cycle;

  function new(bit [31:0] addr, longint unsigned last_cycle);
    this.addr       = addr;
    this.last_cycle = last_cycle;
  endfunction
endclass : ib_ic_blk_err
