// ib_dbg_apb: APB4 slave of the debug port (debug clock domain) and the crossing into the core
//   clock domain.
// Function: a transfer is answered at once with PSLVERR (PRDATA 0) while the core domain is in
//   reset (the register block's core-up flag synchronized into the debug domain); otherwise it
//   is sent to the register block in the core clock domain through an ib_cdc_handshake and
//   answered when the register block's answer has come back through a second one. PPROT is not
//   checked. A crossed transfer without an answer within TimeoutCycles debug cycles (the core
//   clock stopped) completes with PSLVERR; while its late answer is outstanding every access
//   answers PSLVERR without crossing, and the late answer is dropped when it arrives.
// Latency: error in reset or with a late answer outstanding: PREADY in the second access-phase
//   cycle; timeout: PREADY TimeoutCycles + 1 cycles after the first. Crossed transfer: the
//   request reaches the register block 2 to 3 core cycles after it is sent, the register block
//   answers in that cycle, the answer arrives 2 to 3 debug cycles later and PREADY rises in the
//   next debug cycle.
// Handshakes: APB4 PSEL/PENABLE/PREADY; req_valid_o/req_ready_i and rsp_valid_i/rsp_ready_o on
//   the core side as ib_cdc_handshake gives them. Both crossings are reset by the debug reset
//   only, so a crossed transfer always completes.
module ib_dbg_apb
  import ib_pkg::*;
  import ib_dbg_pkg::*;
#(
    parameter ib_cfg_t Cfg   = IbCfgDefault,
    parameter type     req_t = ib_dbg_req_t,
    parameter type     rsp_t = ib_dbg_rsp_t
) (
    // APB4 slave (debug clock domain)
    input  logic        pclk_i,
    input  logic        presetn_i,        // debug reset, released synchronously to pclk_i
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic [11:0] paddr_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,
    // Core domain
    input  logic        clk_i,            // free-running core clock
    input  logic        core_dbg_rst_ni,  // debug reset, released synchronously to clk_i
    input  logic        core_up_i,        // core domain out of reset (core clock register)
    output logic        req_valid_o,      // register access (core domain)
    output req_t        req_o,
    input  logic        req_ready_i,      // the register block takes it
    input  logic        rsp_valid_i,      // its answer (core domain)
    input  rsp_t        rsp_i,
    output logic        rsp_ready_o
);

  if (Cfg.IrqSources < 1) begin : g_chk_cfg
    $error("ib_dbg_apb: IrqSources must be at least 1");
  end

  // Debug cycles a transfer waits for the crossing and its answer before it times out
  localparam int unsigned TimeoutCycles = 256;
  localparam int unsigned TimeoutW = $clog2(TimeoutCycles);

  typedef enum logic [1:0] {
    APB_IDLE,  // waiting for an access phase
    APB_SEND,  // sending the request into the crossing
    APB_WAIT,  // waiting for the answer
    APB_RESP   // PREADY high
  } apb_state_e;

  apb_state_e        state_q;
  apb_state_e        state_d;
  logic              core_up;  // core domain out of reset (synchronized)
  logic              access;
  logic              src_req_valid;
  logic              src_req_ready;
  req_t              src_req;
  logic              dst_rsp_valid;
  rsp_t              dst_rsp;
  logic              dst_rsp_ready;
  logic       [31:0] prdata_q;
  logic              pslverr_q;
  logic              rsp_load;
  logic              timeout;  // the transfer has waited TimeoutCycles
  logic              late_q;  // a timed-out transfer's answer is still to come
  logic              refuse;  // answer PSLVERR without crossing

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (1)
  ) u_sync_core_rst (
      .clk_i (pclk_i),
      .rst_ni(presetn_i),
      .d_i   (core_up_i),
      .q_o   (core_up)
  );

  assign access = psel_i && penable_i;

  // Registers are word aligned: the byte offset within a word is not decoded.
  logic unused_paddr;
  assign unused_paddr = ^paddr_i[1:0];

  // ---------------------------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      APB_IDLE: begin
        if (access) begin
          state_d = refuse ? APB_RESP : APB_SEND;
        end
      end
      APB_SEND: begin
        if (src_req_ready) begin
          state_d = APB_WAIT;
        end else if (timeout) begin
          state_d = APB_RESP;
        end
      end
      APB_WAIT: begin
        if (dst_rsp_valid || timeout) begin
          state_d = APB_RESP;
        end
      end
      default: state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      state_q <= APB_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Request fields are held by the APB master through the access phase.
  assign src_req_valid = state_q == APB_SEND;
  always_comb begin
    src_req        = '0;
    src_req.write  = pwrite_i;
    src_req.offset = paddr_i[11:2];
    src_req.strb   = pwrite_i ? pstrb_i : 4'h0;
    src_req.wdata  = pwdata_i;
  end

  // A late answer is taken (and dropped) as soon as it arrives.
  assign dst_rsp_ready = (state_q == APB_WAIT) || late_q;

  // ---------------------------------------------------------------------------------------------
  // Timeout
  // ---------------------------------------------------------------------------------------------
  logic [TimeoutW-1:0] wait_cnt_q;
  logic                crossed;  // the answer is taken this cycle

  assign refuse  = !core_up || late_q;
  assign crossed = (state_q == APB_WAIT) && dst_rsp_valid;
  assign timeout = (&wait_cnt_q) && (state_q inside {APB_SEND, APB_WAIT});

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      wait_cnt_q <= '0;
    end else if (state_q inside {APB_SEND, APB_WAIT}) begin
      wait_cnt_q <= wait_cnt_q + 1'b1;
    end else begin
      wait_cnt_q <= '0;
    end
  end

  // Only a request that has entered the crossing has an answer to come.
  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      late_q <= 1'b0;
    end else if ((state_q == APB_WAIT) && timeout && !dst_rsp_valid) begin
      late_q <= 1'b1;
    end else if (late_q && dst_rsp_valid) begin
      late_q <= 1'b0;
    end
  end

  // Answer: the crossed answer, or the error (core in reset, late answer outstanding, timeout).
  assign rsp_load = (state_q != APB_RESP) && (state_d == APB_RESP);

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) begin
      pslverr_q <= 1'b0;
    end else if (rsp_load) begin
      pslverr_q <= crossed ? dst_rsp.err : 1'b1;
    end
  end

  always_ff @(posedge pclk_i) begin
    if (rsp_load) begin
      prdata_q <= crossed ? dst_rsp.rdata : 32'h0;
    end
  end

  assign pready_o  = state_q == APB_RESP;
  assign prdata_o  = pready_o ? prdata_q : 32'h0;
  assign pslverr_o = pready_o && pslverr_q;

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  ib_cdc_handshake #(
      .T(req_t)
  ) u_cdc_req (
      .src_clk_i  (pclk_i),
      .src_rst_ni (presetn_i),
      .src_valid_i(src_req_valid),
      .src_ready_o(src_req_ready),
      .src_data_i (src_req),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (core_dbg_rst_ni),
      .dst_valid_o(req_valid_o),
      .dst_ready_i(req_ready_i),
      .dst_data_o (req_o)
  );

  ib_cdc_handshake #(
      .T(rsp_t)
  ) u_cdc_rsp (
      .src_clk_i  (clk_i),
      .src_rst_ni (core_dbg_rst_ni),
      .src_valid_i(rsp_valid_i),
      .src_ready_o(rsp_ready_o),
      .src_data_i (rsp_i),
      .dst_clk_i  (pclk_i),
      .dst_rst_ni (presetn_i),
      .dst_valid_o(dst_rsp_valid),
      .dst_ready_i(dst_rsp_ready),
      .dst_data_o (dst_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The master holds the access phase until PREADY: no state but IDLE sees an idle bus.
  a_access_held :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) (state_q != APB_IDLE) |-> access)
  else $error("ib_dbg_apb: access phase dropped before PREADY");
  // Only one request in flight: the response crossing is idle when a request is sent.
  a_one_in_flight :
  assert property (@(posedge pclk_i) disable iff (!presetn_i)
                   (state_q == APB_SEND) |-> !dst_rsp_valid && !late_q)
  else $error("ib_dbg_apb: answer present before the request was sent");
  // No access crosses while a late answer is outstanding.
  a_no_cross_late :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) late_q |-> !src_req_valid);
  a_known :
  assert property (@(posedge pclk_i) disable iff (!presetn_i) !$isunknown(
      {state_q, pready_o, pslverr_o}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dbg_apb
