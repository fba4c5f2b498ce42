// ib_probe_if: signals the testbench observes inside ib_top or drives as static inputs.
// Observed (assigned by the top through the paths of ib_tb_paths.svh): the core's retirement
// port, its DTCM data port handshake, its interrupt input, the AXI slave port's TCM write
// notification and the fault outputs. Driven by the test: hart id, boot address and fetch enable.
interface ib_probe_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Static inputs of ib_top (driven by the test)
  logic                  [31:0]            hart_id;
  logic                  [31:0]            boot_addr;
  logic                                    fetch_enable;
  // Core retirement port, slot 0 older
  ib_pkg::ib_retire_t    [ 1:0]            retire;
  // Core DTCM data port handshake (request valid, grant)
  logic                                    dtcm_valid;
  logic                                    dtcm_gnt;
  // AXI slave port: a write beat reached a TCM word (the cycle after its grant), the byte
  // address of that 64-bit word, and the uncorrectable-merge flag of the beat
  logic                                    dma_wr_valid;
  logic                  [31:0]            dma_wr_addr;
  logic                                    dma_wr_err;
  // Interrupt request as the core sees it
  ib_pkg::ib_irq_t                         core_irq;
  // Core-local register block: device-bridge access (valid, address, write) and its answer
  logic                                    local_valid;
  logic                  [31:0]            local_addr;
  logic                                    local_we;
  logic                  [31:0]            local_rdata;
  logic                                    local_err;
  // What the pipeline waits on: {fence drain, AMO, device access, divide}
  logic                  [ 3:0]            core_wait;
  // TCM error events (ITCM, DTCM), scrubber pass pulses and scrub counters per TCM (index 0
  // ITCM, 1 DTCM; counters: words, corrected, uncorrectable, passes)
  logic                                    itcm_err_valid;
  ib_pkg::ib_err_event_t                   itcm_err;
  logic                                    dtcm_err_valid;
  ib_pkg::ib_err_event_t                   dtcm_err;
  logic                  [ 1:0]            scrub_pass;
  logic                  [ 1:0][3:0][31:0] scrub_cnt;
  // Run-control debug: halt request, resume request, core halted
  logic                                    dbg_halt_req;
  logic                                    dbg_resume_req;
  logic                                    dbg_halted;
  // Fault outputs
  logic                                    fault;
  logic                                    safe_state;
  logic                                    reset_req;

endinterface : ib_probe_if
