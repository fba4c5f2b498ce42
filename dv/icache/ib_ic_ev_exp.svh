// ib_ic_ev_exp: error event the instruction master owes (sent by the AXI slave model to the
// event checker): a bus error with the transaction's first error RRESP, or a timeout (reported on
// the timeout port of the transaction's ID).
class ib_ic_ev_exp;
  ib_pkg::ib_err_kind_e        kind;  // EKIND_BUS or EKIND_TIMEOUT
  bit                   [31:0] addr;  // the transaction's ARADDR
  bit                   [ 1:0] resp;  // first error RRESP (bus error)
  int unsigned                 id;  // the transaction's ARID
  longint unsigned             cycle;  // when the slave decided it

  function new(ib_pkg::ib_err_kind_e kind, bit [31:0] addr, bit [1:0] resp, int unsigned id,
               longint unsigned cycle);
    this.kind  = kind;
    this.addr  = addr;
    this.resp  = resp;
    this.id    = id;
    this.cycle = cycle;
  endfunction
endclass : ib_ic_ev_exp
