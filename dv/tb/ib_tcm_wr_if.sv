// ib_tcm_wr_if: the core's writes into the TCMs as the TCM subsystem grants them, observed at its
// ports (paths in ib_tb_paths.svh): per port (0 the DTCM data port, 1 the ITCM data port, 2 the
// store-buffer drain into either TCM) a grant of a write in this cycle and its byte address. The
// reference exclusive monitor of the AXI slave port orders these against the slave's bursts.
`include "ib_tb_paths.svh"

interface ib_tcm_wr_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  localparam int unsigned Ports = 3;

  logic [Ports-1:0]       wr_valid;  // a core write was granted into a TCM
  logic [Ports-1:0][31:0] wr_addr;  // its byte address

  assign wr_valid[0] = `IB_TB_CWR_DTCM_VALID && `IB_TB_CWR_DTCM_GNT && `IB_TB_CWR_DTCM_REQ.we;
  assign wr_addr[0]  = 32'(`IB_TB_CWR_DTCM_REQ.addr);
  assign wr_valid[1] = `IB_TB_CWR_ITCM_VALID && `IB_TB_CWR_ITCM_GNT && `IB_TB_CWR_ITCM_REQ.we;
  assign wr_addr[1]  = 32'(`IB_TB_CWR_ITCM_REQ.addr);
  assign wr_valid[2] = `IB_TB_CWR_DRAIN_VALID;
  assign wr_addr[2]  = 32'(`IB_TB_CWR_DRAIN_REQ.addr);

endinterface : ib_tcm_wr_if
