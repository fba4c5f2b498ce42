// ib_periph_txn: one peripheral-port access: request fields, response and cycle stamps.
class ib_periph_txn;

  bit                     we;
  bit              [31:0] addr;
  bit              [ 3:0] be;
  bit              [31:0] wdata;
  bit              [31:0] rdata;
  bit                     err;
  bit                     timed_out;  // no response within the port's timeout
  longint unsigned        t_req;
  longint unsigned        t_rsp;

  function string sprint();
    return $sformatf(
        "%s addr %h be %b wdata %h rdata %h err %0b%s",
        we ? "WR" : "RD",
        addr,
        be,
        wdata,
        rdata,
        err,
        timed_out ? " (timed out)" : ""
    );
  endfunction

endclass : ib_periph_txn
