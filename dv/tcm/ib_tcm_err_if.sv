// ib_tcm_err_if: error event output of one ib_tcm_ctrl, and the DMA write notification of the
// AXI slave, the error-injection port and the data port's dropped-read and stale flags of the
// controller, and a
// probe of the write data and byte enables at the inputs of its banks, as seen by the TCM
// testbench.
interface ib_tcm_err_if (
    input logic clk  // core clock
);
  logic rst_n;  // reset of the TCMs and the AXI slave
  logic [3:0] err_valid;  // error event per bank and half (bank * 2 + half)
  ib_pkg::ib_err_event_t [3:0] err;  // their payloads
  logic dma_wr_valid;  // AXI slave wrote a TCM word
  ib_pkg::ib_dma_wr_t dma_wr;  // its word address
  logic inject_arm;  // error injection armed (driven by the test)
  logic [38:0] inject_mask;  // bits flipped in the carrier's code word
  logic inject_done;  // the controller applied the injection
  logic data_stale;  // the data port's last read word was written since
  logic data_drop;  // the data port's read of the last cycle is dropped (driven by the test)
  logic [1:0][63:0] bank_wdata;  // write data at each bank's input (probe)
  logic [1:0][7:0] bank_be;  // byte enables at each bank's input (probe)
endinterface : ib_tcm_err_if
