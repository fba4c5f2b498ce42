// ib_dev_bridge: device accesses of the core to the peripheral port, the core-local register
//   block and the AXI device path.
// Function: takes one device access at a time from the core's device port and routes it by
//   region. Peripheral port: a one-cycle request, non-posted, response with read data and error
//   one or more cycles later; a response missing for timeout_i cycles completes the access with
//   an error and pulses timeout_o; the late response is then dropped when it arrives, and until
//   then new peripheral accesses answer an error without a bus cycle. A response in the cycle the
//   counter expires is a normal response. Core-local registers: a one-cycle access to
//   ib_local_regs (combinational answer). AXI device region: valid/ready request to the data
//   master's uncached path, whose timeout is the master's per-ID timeout. Any other address
//   answers an error.
// Latency: peripheral request one cycle after acceptance, response to the core one cycle after
//   periph_rvalid_i; local and error answers two cycles after acceptance; AXI device response
//   one cycle after axidev_rsp_valid_i.
// Handshakes: dev_valid_i/dev_ready_o (ready only when idle), dev_rsp_valid_o one cycle.
module ib_dev_bridge
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     dev_req_t = ib_dev_req_t,
    parameter type     dev_rsp_t = ib_dev_rsp_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Device port from the core
    input  logic            dev_valid_i,
    input  dev_req_t        dev_req_i,
    output logic            dev_ready_o,
    output logic            dev_rsp_valid_o,
    output dev_rsp_t        dev_rsp_o,
    // Peripheral response timeout (cycles after the request) and its event
    input  logic     [31:0] timeout_i,
    output logic            timeout_o,
    // Peripheral port
    output logic            periph_req_o,
    output logic            periph_we_o,
    output logic     [31:0] periph_addr_o,
    output logic     [ 3:0] periph_be_o,
    output logic     [31:0] periph_wdata_o,
    input  logic            periph_rvalid_i,
    input  logic     [31:0] periph_rdata_i,
    input  logic            periph_err_i,
    // Core-local register block (ib_local_regs): one-cycle access, answer in the same cycle
    output logic            local_valid_o,
    output dev_req_t        local_req_o,
    input  dev_rsp_t        local_rsp_i,
    // AXI device path (uncached single transfers on the data master)
    output logic            axidev_valid_o,
    output dev_req_t        axidev_req_o,
    input  logic            axidev_ready_i,
    input  logic            axidev_rsp_valid_i,
    input  dev_rsp_t        axidev_rsp_i
);

  typedef enum logic [2:0] {
    ST_IDLE,    // ready for an access
    ST_PERIPH,  // waiting for the peripheral-port response
    ST_LOCAL,   // core-local register access (one cycle)
    ST_AXIDEV,  // AXI device access: request, then response
    ST_ERROR,   // answering an error: unmapped, or a timed-out response pending
    ST_RESPOND  // response registered, presented to the core
  } state_e;

  state_e          state_q;
  state_e          state_d;
  logic            accept;
  logic            to_periph;
  logic            to_local;
  logic            to_axidev;
  logic            axidev_req_q;  // the AXI device request is still to be accepted
  logic            axidev_done;
  logic            quarantine_q;  // a timed-out response is still to come: drop it
  logic            quarantine_d;
  logic     [31:0] wait_cnt_q;  // cycles since the peripheral request
  logic            expired;  // no response within timeout_i cycles
  logic            rsp_arrives;
  logic            req_q;
  dev_req_t        req_data_q;
  dev_rsp_t        rsp_q;
  dev_rsp_t        rsp_d;
  logic            rsp_en;

  assign accept = dev_valid_i && (state_q == ST_IDLE);
  assign to_periph = ib_in_pow2(dev_req_i.addr, Cfg.PeriphBase, IbPeriphSizeLog2);
  assign to_local = ib_in_pow2(dev_req_i.addr, Cfg.LocalBase, IbLocalSizeLog2);
  assign to_axidev = ib_in_pow2(dev_req_i.addr, Cfg.AxiDevBase, IbAxiDevSizeLog2);
  assign axidev_done = (state_q == ST_AXIDEV) && !axidev_req_q && axidev_rsp_valid_i;
  assign dev_ready_o = (state_q == ST_IDLE);
  assign rsp_arrives = (state_q == ST_PERIPH) && periph_rvalid_i && !req_q;
  // The response wins over the timeout in the cycle the counter expires.
  assign expired     = (state_q == ST_PERIPH) && !req_q && !periph_rvalid_i
                    && (wait_cnt_q >= timeout_i);
  assign timeout_o = expired;

  // Next state.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (accept) begin
          if (to_periph && !quarantine_q) state_d = ST_PERIPH;
          else if (to_local) state_d = ST_LOCAL;
          else if (to_axidev) state_d = ST_AXIDEV;
          else state_d = ST_ERROR;
        end
      end
      ST_PERIPH:  if (rsp_arrives || expired) state_d = ST_RESPOND;
      ST_LOCAL:   state_d = ST_RESPOND;
      ST_AXIDEV:  if (axidev_done) state_d = ST_RESPOND;
      ST_ERROR:   state_d = ST_RESPOND;
      ST_RESPOND: state_d = ST_IDLE;
      default:    state_d = ST_IDLE;
    endcase
  end

  // Quarantine: set by a timeout, cleared by the late response (dropped).
  always_comb begin
    quarantine_d = quarantine_q;
    if (expired) begin
      quarantine_d = 1'b1;
    end else if (quarantine_q && periph_rvalid_i) begin
      quarantine_d = 1'b0;
    end
  end

  // Response capture.
  always_comb begin
    rsp_en = 1'b0;
    rsp_d  = rsp_q;
    if (rsp_arrives) begin
      rsp_en      = 1'b1;
      rsp_d.rdata = periph_rdata_i;
      rsp_d.err   = periph_err_i;
    end else if (state_q == ST_LOCAL) begin
      rsp_en = 1'b1;
      rsp_d  = local_rsp_i;
    end else if (axidev_done) begin
      rsp_en = 1'b1;
      rsp_d  = axidev_rsp_i;
    end else if (state_q == ST_ERROR || expired) begin
      rsp_en      = 1'b1;
      rsp_d.rdata = '0;
      rsp_d.err   = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      req_q        <= 1'b0;
      axidev_req_q <= 1'b0;
      quarantine_q <= 1'b0;
      wait_cnt_q   <= '0;
    end else begin
      state_q <= state_d;
      // The request strobes follow the routing decision of the next-state logic.
      req_q   <= accept && (state_d == ST_PERIPH);
      if (accept) begin
        axidev_req_q <= (state_d == ST_AXIDEV);
      end else if (axidev_ready_i) begin
        axidev_req_q <= 1'b0;
      end
      quarantine_q <= quarantine_d;
      wait_cnt_q   <= (state_q == ST_PERIPH) ? wait_cnt_q + 32'd1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      req_data_q <= dev_req_i;
    end
    if (rsp_en) begin
      rsp_q <= rsp_d;
    end
  end

  assign periph_req_o    = req_q;
  assign periph_we_o     = req_data_q.we;
  assign periph_addr_o   = req_data_q.addr;
  assign periph_be_o     = req_data_q.be;
  assign periph_wdata_o  = req_data_q.wdata;
  assign local_valid_o   = (state_q == ST_LOCAL);
  assign local_req_o     = req_data_q;
  assign axidev_valid_o  = axidev_req_q;
  assign axidev_req_o    = req_data_q;
  assign dev_rsp_valid_o = (state_q == ST_RESPOND);
  assign dev_rsp_o       = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The peripheral request is a single-cycle pulse.
  a_periph_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) periph_req_o |=> !periph_req_o);
  // A peripheral response only answers an outstanding or a timed-out request.
  a_periph_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_rvalid_i |-> ((state_q == ST_PERIPH && !req_q) || quarantine_q));
  // No peripheral request while a timed-out response is outstanding.
  a_no_req_in_quarantine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) periph_req_o |-> !quarantine_q);
  // The AXI device request is held until accepted, and only in its state.
  a_axidev_req_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axidev_valid_o |-> state_q == ST_AXIDEV);
  // An AXI device response only answers an accepted request.
  a_axidev_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axidev_rsp_valid_i |-> (state_q == ST_AXIDEV && !axidev_req_q));
  // The core holds its request stable until accepted.
  a_dev_req_stable :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    dev_valid_i && !dev_ready_o |=> dev_valid_i && $stable(
      dev_req_i
  ));
`endif

endmodule : ib_dev_bridge
