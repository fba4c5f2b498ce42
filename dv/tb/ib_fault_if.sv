// ib_fault_if: signals of the fault collector that the fault tests observe (assigned by the top
// through the paths of ib_tb_paths.svh): the collector's event port after the watchdogs are
// merged in (the input of its log), its register page, the core-state inputs, its outputs, and
// the watchdog-domain side of the windowed watchdog's crossings; also the core-local block's
// access and answer at the device bridge (device data for the reference model).
interface ib_fault_if (
    input logic clk,     // core clock
    input logic rst_n,   // core reset
    input logic wdt_clk  // watchdog clock
);

  localparam int unsigned Ports = ib_fault_pkg::FltPorts;

  logic                                  core_rst_n;  // the collector's reset (synchronized)

  // Event ports of the log, one per detector (external sources and watchdogs)
  logic                      [Ports-1:0] ev_valid;
  ib_pkg::ib_err_event_t     [Ports-1:0] ev;
  // Register page
  logic                                  reg_valid;
  ib_pkg::ib_reg_req_t                   reg_req;
  ib_pkg::ib_reg_rsp_t                   reg_rsp;
  // Core state
  logic                      [      1:0] retire_insn;
  logic                      [     31:0] retire_pc;
  logic                                  fetch_enable;
  logic                                  halted;
  logic                                  wfi;
  logic                                  nmi_ack;
  // Outputs
  logic                                  nmi;
  logic                                  fault;
  logic                                  safe_state;
  logic                                  reset_req;
  logic                      [     31:0] axi_timeout_limit;
  logic                      [     31:0] periph_timeout_limit;
  ib_pkg::ib_inject_t                    inject;
  ib_pkg::ib_inject_ack_t                inject_ack;
  // Windowed watchdog, watchdog domain: synchronized reset, configuration copy, kick
  logic                                  w_rst_n;
  logic                                  w_cfg_valid;
  ib_fault_pkg::ib_wdt_cfg_t             w_cfg;
  logic                                  w_kick;
  // Core-local register block at the device bridge (one-cycle access, answer in the cycle)
  logic                                  local_valid;
  ib_pkg::ib_dev_req_t                   local_req;
  ib_pkg::ib_dev_rsp_t                   local_rsp;

endinterface : ib_fault_if
