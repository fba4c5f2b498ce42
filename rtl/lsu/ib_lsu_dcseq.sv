// ib_lsu_dcseq: ME-stage sequencer of the load-store unit for the D-cache's sequenced port.
// Function: AMO and SC on AXI memory, the Zicbom cache-block operations on AXI memory
//   and the D-cache clean of FENCE.I. Starts when the uop in ME is the oldest and the older
//   stores it waits for are done (stores_done_i); one request on the sequenced port, presented
//   (and presented again after an answer "again") only while the uop is the oldest, so never
//   while commit may take an interrupt; then the answer. The cache answers from the lookup:
//   performed, or "again" after it has started the refill, write-back or walk the operation
//   needs (flushable until asked again). An SC whose reservation check fails completes at once
//   without a request.
// Latency: done the cycle after the cache's answer; an SC without reservation one cycle after
//   the start.
// Handshakes: dcs_valid_o/dcs_gnt_i (the request is withdrawn only while the uop is not the
//   oldest or in a flush cycle), dcs_done_i one cycle.
module ib_lsu_dcseq
  import ib_pkg::*;
  import ib_lsu_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Uop in ME
    input  logic              live_i,         // valid memory uop in ME
    input  logic              dc_i,           // its action is a D-cache sequence
    input  ib_mem_op_e        op_i,
    input  logic              oldest_i,
    input  logic              stores_done_i,  // older stores done (see ib_lsu)
    input  logic              flush_i,
    input  logic              adv_i,
    input  logic       [31:0] addr_i,
    input  ib_amo_op_e        amo_op_i,
    input  logic       [31:0] src_i,          // rs2: AMO operand, SC data
    input  logic              sc_ok_i,        // reservation check of the SC
    // ... the same without this cycle's DMA write (registered terms), and that write hits the
    // reservation's granule (late: the DMA address compare)
    input  logic              sc_ok_early_i,
    input  logic              sc_dma_i,
    // Sequenced port of the D-cache
    output logic              dcs_valid_o,
    output dcs_req_t          dcs_req_o,
    input  logic              dcs_gnt_i,
    input  logic              dcs_done_i,
    input  dcs_rsp_t          dcs_rsp_i,
    // Results for the uop in ME
    output logic              done_o,
    output logic              busy_o,         // unflushable and not complete: hold ME
    output logic       [31:0] rdata_o,        // AMO old word
    output logic       [31:0] amo_new_o,      // AMO new word
    output logic              err_o,
    output logic              sc_fail_o,
    output logic              performed_o,    // AMO or SC write granted
    output logic              sc_clear_o,     // an SC started: clear the reservation
    // Effective privilege of the access (AxPROT[0] of refills and write-backs it causes)
    input  logic              user_i,
    // The request has been granted and not refused: no interrupt may be taken before the uop
    output logic              noint_o
);

  // The sequencer has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [1:0] {
    DQ_IDLE,
    DQ_REQ,   // request presented while oldest_i, not yet granted (flushable)
    DQ_WAIT,  // granted, waiting for the answer (never flushed, a few cycles)
    DQ_DONE   // result ready; ME completes
  } dq_state_e;

  dq_state_e        state_q;
  dq_state_e        state_d;
  logic             performed_q;
  logic             atomic_q;  // the running sequence is an AMO or SC
  logic             err_q;
  logic             sc_fail_q;
  logic      [31:0] rdata_q;
  dcs_op_e          op;
  logic             start;
  logic             sc_nores;  // SC without its reservation: fail without a request
  logic             req;
  logic             gnt;
  logic             again;  // the answer: not performed, request again

  always_comb begin
    unique case (op_i)
      MEM_AMO:       op = DCS_AMO;
      MEM_SC:        op = DCS_SC;
      MEM_CBO_CLEAN: op = DCS_CBO_CLEAN;
      MEM_CBO_FLUSH: op = DCS_CBO_FLUSH;
      MEM_CBO_INVAL: op = DCS_CBO_INVAL;
      default:       op = DCS_CLEAN_ALL;
    endcase
  end

  assign start    = (state_q == DQ_IDLE) && live_i && dc_i && oldest_i && stores_done_i && !flush_i;
  assign sc_nores = start && (op == DCS_SC) && !sc_ok_i;
  assign req      = (start && !sc_nores) || ((state_q == DQ_REQ) && oldest_i && !flush_i);
  assign gnt      = req && dcs_gnt_i;
  assign again    = dcs_done_i && dcs_rsp_i.again;

  // The request valid with the DMA write's hit (late) as its last gate (ib_lsu_late_or, kept
  // apart in synthesis): req, formed as the start of an operation other than an SC or the
  // request held in DQ_REQ, or the start of an SC whose reservation holds without that write.
  ib_lsu_late_or u_valid_or (
      .sel_i (!sc_dma_i),
      .term_i(start && (op == DCS_SC) && sc_ok_early_i),
      .base_i((start && (op != DCS_SC)) || ((state_q == DQ_REQ) && oldest_i && !flush_i)),
      .out_o (dcs_valid_o)
  );

  always_comb begin
    dcs_req_o        = '0;
    dcs_req_o.op     = op;
    dcs_req_o.addr   = addr_i;
    dcs_req_o.amo_op = amo_op_i;
    dcs_req_o.wdata  = src_i;
    dcs_req_o.user   = user_i;
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DQ_IDLE: begin
        if (sc_nores) state_d = DQ_DONE;
        else if (start) state_d = dcs_gnt_i ? DQ_WAIT : DQ_REQ;
      end
      DQ_REQ: begin
        if (flush_i) state_d = DQ_IDLE;
        else if (gnt) state_d = DQ_WAIT;
      end
      DQ_WAIT: begin
        if (dcs_done_i) state_d = again ? DQ_REQ : DQ_DONE;
      end
      DQ_DONE: if (adv_i || flush_i) state_d = DQ_IDLE;
      default: state_d = DQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= DQ_IDLE;
      performed_q <= 1'b0;
      atomic_q    <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start) performed_q <= 1'b0;
      if ((state_q == DQ_WAIT) && dcs_done_i && !again && atomic_q) performed_q <= 1'b1;
      if (start) atomic_q <= (op == DCS_AMO) || (op == DCS_SC);
    end
  end

  always_ff @(posedge clk_i) begin
    if (sc_nores) begin
      sc_fail_q <= 1'b1;
      err_q     <= 1'b0;
    end else if (state_q == DQ_WAIT && dcs_done_i && !again) begin
      rdata_q   <= dcs_rsp_i.rdata;
      err_q     <= dcs_rsp_i.err;
      sc_fail_q <= dcs_rsp_i.sc_fail;
    end
  end

  ib_amo_alu u_amo_alu (
      .op_i    (amo_op_i),
      .old_i   (rdata_q),
      .src_i   (src_i),
      .result_o(amo_new_o)
  );

  assign done_o      = (state_q == DQ_DONE);
  // A granted request is looked up and answered within a few cycles (an AMO hit in four, a
  // request the cache refuses with "again" in two; on non-cacheable memory an AMO's exclusive
  // read with "again" in one, an SC's or AMO's exclusive write at its B): ME holds until the
  // answer.
  assign busy_o      = (state_q == DQ_WAIT);
  assign rdata_o     = rdata_q;
  assign err_o       = err_q;
  assign sc_fail_o   = sc_fail_q;
  assign performed_o = performed_q;
  // An interrupt may be taken before the uop in ME except from the grant to the answer, and
  // after an AMO's or SC's answer until ME completes: a request is presented only while
  // me_oldest_i is high, so never in a cycle in which commit may take an interrupt, and the
  // flag is the registered state alone. A cache-block operation or FENCE.I clean that is done
  // (DQ_DONE, or a FENCE.I still waiting for posted B's) may be flushed and executed again: it
  // finds its work done.
  assign noint_o     = (state_q == DQ_WAIT) || ((state_q == DQ_DONE) && atomic_q);
  assign sc_clear_o  = start && (op == DCS_SC);

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The request is held while the sequence waits for its grant; it is withdrawn only while the
  // uop is not the oldest (an interrupt is requested) or in a flush cycle.
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dcs_valid_o && !dcs_gnt_i && !flush_i |=> $stable(
      dcs_req_o
  ) && (dcs_valid_o || !oldest_i || flush_i));
  a_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dcs_done_i |-> state_q == DQ_WAIT);
  // The core never flushes the uop while its request is granted and unanswered (it is the
  // oldest, and noint_o holds interrupts, NMI and halts off), so DQ_WAIT has no flush exit.
  a_no_flush_performed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == DQ_WAIT) |-> !flush_i);
  // No request is presented in a cycle in which commit may take an interrupt before the uop.
  a_req_noint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dcs_valid_o |-> oldest_i);
  // The valid equals the request; the SC check equals its parts.
  a_valid_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dcs_valid_o == req) && (sc_ok_i == (sc_ok_early_i && !sc_dma_i)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_dcseq
