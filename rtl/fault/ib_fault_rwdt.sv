// ib_fault_rwdt: retire watchdog of the fault collector.
// Function: counts the cycles in which the core is running (fetch enabled, not halted, not in
//   WFI) and retires no instruction. After limit_i such cycles with no retirement between them
//   it expires: a first expiry, and a second (and every further) one while no instruction has
//   retired since the previous expiry. A retirement restarts the count and makes the next
//   expiry a first one. The count holds while the core is not running and is restarted while
//   the watchdog is disabled. A down counter loaded with limit_i keeps the expiry test to a
//   compare with one.
// Latency: the expiry event (err_valid_o, registered) follows the limit_i-th counted cycle.
// Handshakes: none; err_valid_o is a one-cycle pulse per expiry.
module ib_fault_rwdt
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Configuration
    input  logic                 en_i,            // watchdog enabled
    input  logic          [31:0] limit_i,         // cycles without retirement (>= 1)
    // Core state
    input  logic          [ 1:0] retire_valid_i,  // an instruction retired in this slot
    input  logic          [31:0] retire_pc_i,     // pc of the youngest instruction retired
    input  logic                 fetch_enable_i,  // the core may run
    input  logic                 halted_i,        // debug halt
    input  logic                 wfi_i,           // waiting in WFI
    // Expiry event
    output logic                 err_valid_o,
    output ib_err_event_t        err_o
);

  logic        running;
  logic        retired;
  logic        expire;
  logic [31:0] left_q;  // counted cycles left before the expiry
  logic        expired_q;  // expired with no retirement since
  logic [31:0] last_pc_q;
  logic        err_valid_q;
  logic [ 1:0] num_q;  // expiry number of the event

  assign running = fetch_enable_i && !halted_i && !wfi_i;
  assign retired = |retire_valid_i;
  assign expire  = en_i && running && !retired && (left_q <= 32'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q    <= Cfg.RetireWdtReset;
      expired_q <= 1'b0;
    end else begin
      if (!en_i || retired || expire) begin
        left_q <= limit_i;
      end else if (running) begin
        left_q <= left_q - 32'd1;
      end
      if (retired || !en_i) begin
        expired_q <= 1'b0;
      end else if (expire) begin
        expired_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      num_q       <= 2'd0;
    end else begin
      err_valid_q <= expire;
      if (expire) begin
        num_q <= expired_q ? 2'd2 : 2'd1;
      end
    end
  end

  // The pc is reset so that an expiry before the first retirement reports address 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_pc_q <= '0;
    end else if (retired) begin
      last_pc_q <= retire_pc_i;
    end
  end

  always_comb begin
    err_o           = '0;
    err_o.src       = ESRC_RETIRE_WDT;
    err_o.kind      = EKIND_WATCHDOG;
    err_o.cls       = ECLS_FATAL;
    err_o.requester = EREQ_CORE_A;
    err_o.addr      = last_pc_q;
    err_o.syndrome  = IbSyndW'(num_q);
  end

  assign err_valid_o = err_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // No expiry in a cycle with a retirement or while not running.
  a_no_expire_when_retiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expire |-> running && !retired)
  else $error("ib_fault_rwdt: expiry while retiring or not running");
  a_limit_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) limit_i != 32'd0)
  else $error("ib_fault_rwdt: limit 0");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {en_i, retire_valid_i, fetch_enable_i, halted_i, wfi_i}
  ))
  else $error("ib_fault_rwdt: control input unknown");
`endif

endmodule : ib_fault_rwdt
