// ib_ic_req: one fetch request granted by the I-cache and not yet answered or abandoned.
class ib_ic_req;
  bit              [31:0] addr;  // block address (bits [2:0] zero)
  bit                     user;
  longint unsigned        gnt_cycle;
  bit                     ic_en;  // ic_en at the grant
  bit                     dbl;  // used double grant: the following block is owed too
  bit                     nonspec_seen;  // nonspec_i was high while this request was oldest

  function new(bit [31:0] addr, bit user, longint unsigned gnt_cycle, bit ic_en);
    this.addr      = addr;
    this.user      = user;
    this.gnt_cycle = gnt_cycle;
    this.ic_en     = ic_en;
  endfunction
endclass : ib_ic_req
