// ib_probe_if: signals the testbench observes inside ib_top or drives as static inputs.
// Observed (assigned by the top through the paths of ib_tb_paths.svh): the core's retirement
// port, its DTCM data port handshake, its interrupt input and the fault outputs. Driven by the
// test: hart id, boot address and fetch enable.
interface ib_probe_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Static inputs of ib_top (driven by the test)
  logic               [31:0] hart_id;
  logic               [31:0] boot_addr;
  logic                      fetch_enable;
  // Core retirement port, slot 0 older
  ib_pkg::ib_retire_t [ 1:0] retire;
  logic                      retire_present;  // the core's retirement port is connected
  // Core DTCM data port handshake (request valid, grant)
  logic                      dtcm_valid;
  logic                      dtcm_gnt;
  // Interrupt request as the core sees it
  ib_pkg::ib_irq_t           core_irq;
  // Fault outputs
  logic                      fault;
  logic                      safe_state;
  logic                      reset_req;

endinterface : ib_probe_if
