// ib_tcm_grant: one access granted to the AXI slave's requester port of a TCM, as predicted by
// the TCM reference (ib_tcm_ref) at its grant: the request and, for a read, the response the
// TCM contract gives; for a write, whether a partial half was dropped (axi_wr_err_o). The AXI
// master pairs these with its beats.
class ib_tcm_grant;
  int unsigned        tcm;  // 0: ITCM, 1: DTCM
  time                at;  // grant time
  bit          [31:0] addr;  // request address
  bit                 we;
  bit          [ 7:0] be;
  bit          [63:0] wdata;
  bit                 known;  // read: contents known
  bit          [63:0] rdata;  // read: expected data
  bit          [ 1:0] uncorr;  // read: expected uncorrectable halves
  bit                 wr_err;  // write: a partial half was dropped
endclass : ib_tcm_grant
