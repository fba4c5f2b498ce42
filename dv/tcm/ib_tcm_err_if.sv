// ib_tcm_err_if: error event output of one ib_tcm_ctrl, and the DMA write notification of the
// AXI slave, and the error-injection port of the controller, as seen by the TCM testbench.
interface ib_tcm_err_if (
    input logic clk  // core clock
);
  logic                         rst_n;  // reset of the TCMs and the AXI slave
  logic                         err_valid;  // error event
  ib_pkg::ib_err_event_t        err;  // its payload
  logic                         err_lost;  // further events of the same cycle
  logic                         dma_wr_valid;  // AXI slave wrote a TCM word
  ib_pkg::ib_dma_wr_t           dma_wr;  // its word address
  logic                         inject_arm;  // error injection armed (driven by the test)
  logic                  [38:0] inject_mask;  // bits flipped in the carrier's code word
  logic                         inject_done;  // the controller applied the injection
endinterface : ib_tcm_err_if
