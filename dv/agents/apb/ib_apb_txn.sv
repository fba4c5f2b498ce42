// ib_apb_txn: one APB4 transfer of the debug port.
class ib_apb_txn;

  bit                 write;
  bit          [11:0] addr;
  bit          [31:0] wdata;
  bit          [ 3:0] strb;
  bit          [31:0] rdata;
  bit                 slverr;
  int unsigned        wait_states;  // access-phase cycles with pready low
  bit                 timed_out;  // pready never came within the driver's limit

  function string sprint();
    return $sformatf(
        "%s addr %h wdata %h rdata %h slverr %0b waits %0d",
        write ? "WR" : "RD",
        addr,
        wdata,
        rdata,
        slverr,
        wait_states
    );
  endfunction

endclass : ib_apb_txn
