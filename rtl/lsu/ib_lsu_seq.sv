// ib_lsu_seq: ME-stage sequencer of the load-store unit for device accesses, AMOs and SC.
// Function: starts when the uop in ME is the oldest and the older stores it waits for are done
//   (stores_done_i). Device access: one request on the device port (valid/ready), then the
//   response. AMO: locked DTCM read, compute, DTCM write (lock released); an uncorrectable read
//   releases the lock with a plain read and reports an error. SC: DTCM write while the
//   reservation check holds, else failure. After the device request or the locked read, the
//   sequence is not flushable (a flushed one completes, an AMO unlocks instead of writing,
//   busy_o high) and noint_o is high.
// Latency: device: done in the cycle of dev_rsp_valid_i; AMO: done four cycles after the start
//   without waits; SC: done one cycle after the grant or the failed check.
// Handshakes: DTCM valid/gnt, responses one cycle after a granted read; the grant is registered
//   (one flop) and the sequence takes its step in the next cycle, in which the request is
//   already withdrawn; device valid/ready (valid and payload held until ready), response later.
module ib_lsu_seq
  import ib_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Uop in ME
    input  logic                        live_i,            // valid memory uop in ME
    input  ib_lsu_kind_e                kind_i,
    input  logic                        oldest_i,          // oldest uncommitted instruction
    input  logic                        stores_done_i,     // older stores done (see ib_lsu)
    input  logic                        flush_i,
    input  logic                        adv_i,             // ME advances
    input  logic                        half_i,            // address bit 2
    input  ib_amo_op_e                  amo_op_i,
    input  logic         [        31:0] src_i,             // rs2: AMO operand, SC data
    input  logic                        sc_ok_i,           // reservation check of the SC
    // DTCM port (the caller adds the address)
    output logic                        dtcm_valid_o,
    output logic                        dtcm_we_o,
    output logic                        dtcm_lock_o,
    output logic         [IbTcmBeW-1:0] dtcm_be_o,
    output logic         [  IbTcmW-1:0] dtcm_wdata_o,
    input  logic                        dtcm_gnt_i,
    input  logic                        dtcm_rsp_valid_i,
    input  logic         [  IbTcmW-1:0] dtcm_rdata_i,
    input  logic         [         1:0] dtcm_uncorr_i,
    output logic                        dtcm_own_o,        // registered: a sequence owns DTCM
    // Device port (the caller adds the payload)
    output logic                        dev_valid_o,
    input  logic                        dev_ready_i,
    input  logic                        dev_rsp_valid_i,
    input  logic         [        31:0] dev_rdata_i,
    input  logic                        dev_err_i,
    // Results for the uop in ME
    output logic                        done_o,            // the ME uop's sequence is complete
    output logic                        busy_o,            // unflushable and not complete: hold ME
    output logic         [        31:0] rdata_o,           // device read data, AMO old word
    output logic         [        31:0] amo_new_o,         // AMO new word
    output logic                        err_o,             // device error, AMO uncorrectable read
    output logic                        sc_fail_o,
    output logic                        performed_o,       // device access, AMO or SC write done
    output logic                        sc_clear_o,        // an SC completed: clear the reservation
    output logic                        dev_wait_o,        // a device access is waiting
    output logic                        noint_o            // an access is under way or done
);

  // The sequencer has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [3:0] WordLanes = 4'hf;  // AMO and SC write the whole 32-bit word

  typedef enum logic [3:0] {
    SEQ_IDLE,        // no sequence; a start is decided here
    SEQ_DEV_REQ,     // device request presented, waiting for ready (unflushable)
    SEQ_DEV_RSP,     // device request taken, waiting for the response (unflushable)
    SEQ_AMO_RD,      // locked read requested again while oldest_i (flushable)
    SEQ_AMO_RSP,     // response of the locked read (unflushable)
    SEQ_AMO_CALC,    // new word computed into a register (unflushable)
    SEQ_AMO_WR,      // write of the new word, releases the lock (unflushable)
    SEQ_AMO_UNLOCK,  // plain read that releases the lock, nothing written (unflushable)
    SEQ_SC_WR,       // SC write requested again while oldest_i (flushable)
    SEQ_DONE         // result ready; ME completes
  } seq_state_e;

  seq_state_e        state_q;  // the state without the grant of the last cycle
  seq_state_e        state;  // the state, with that grant
  seq_state_e        state_d;
  logic              orphan_q;
  logic              orphan;  // the uop of the running sequence was flushed
  logic              performed_q;
  logic              performed;
  logic              gnt_q;  // the DTCM granted the request of the last cycle
  logic              sc_fail_q;
  logic              err_q;
  logic       [31:0] rdata_q;
  logic       [31:0] new_q;
  logic       [31:0] amo_result;
  logic              start;
  logic              start_dev;
  logic              start_amo;
  logic              start_sc;
  logic              killed;
  logic              unflushable;
  logic              dev_take;
  logic              sc_decide;
  logic              sc_granted;
  logic       [31:0] rsp_half;
  logic              orphan_d;
  logic              performed_d;
  logic              sc_fail_en;
  logic              dev_rsp_en;
  logic              amo_rsp_en;
  logic              rdata_en;
  logic       [31:0] rdata_d;
  logic              err_en;
  logic              err_d;
  logic              new_en;

  // The DTCM grant arrives late in the cycle (bank arbitration behind the core's EX request), so
  // it only sets one flop (gnt_q): the state register holds the state the sequence has without
  // the grant, and in the next cycle the registered grant selects the step the grant takes (the
  // locked read to its response, a write to done, the unlock to done or, orphaned, to idle), as
  // the store buffer's drain grant does. In that cycle the sequence is already in the state after
  // the grant, so the granted request is not presented again: every state, request and result
  // is the one of a sequence that took the grant in its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_q <= 1'b0;
    end else begin
      gnt_q <= dtcm_valid_o && dtcm_gnt_i;
    end
  end

  always_comb begin
    state = state_q;
    if (gnt_q) begin
      unique case (state_q)
        SEQ_AMO_RD:     state = SEQ_AMO_RSP;
        SEQ_AMO_WR:     state = SEQ_DONE;
        SEQ_AMO_UNLOCK: state = orphan_q ? SEQ_IDLE : SEQ_DONE;
        SEQ_SC_WR:      state = SEQ_DONE;
        default:        state = state_q;
      endcase
    end
  end

  // An orphaned unlock that was granted ends the sequence (idle); so does a granted one that is
  // not orphaned (done): the flag is clear in both.
  assign orphan = orphan_q && !(gnt_q && (state_q == SEQ_AMO_UNLOCK));
  // The locked read or the SC write granted in the last cycle is performed.
  assign performed = performed_q || (gnt_q && ((state_q == SEQ_AMO_RD) || (state_q == SEQ_SC_WR)));

  assign start = (state == SEQ_IDLE) && live_i && oldest_i && stores_done_i && !flush_i;
  assign start_dev = start && (kind_i == LSK_DEV);
  assign start_amo = start && (kind_i == LSK_AMO);
  assign start_sc = start && (kind_i == LSK_SC);
  assign killed = flush_i || orphan;
  assign rsp_half = half_i ? dtcm_rdata_i[63:32] : dtcm_rdata_i[31:0];

  assign unflushable = (state == SEQ_DEV_REQ) || (state == SEQ_DEV_RSP)
                    || (state == SEQ_AMO_RSP) || (state == SEQ_AMO_CALC)
                    || (state == SEQ_AMO_WR) || (state == SEQ_AMO_UNLOCK);

  // Device port: valid from the start cycle until ready. The flush comes late (the redirect
  // of commit): it selects between the valid with and without the start, both from registered
  // terms, in the last gate (ib_late_mux, kept apart in synthesis).
  logic dev_start_ok;  // a device access would start without a flush

  assign dev_start_ok = (state == SEQ_IDLE) && live_i && oldest_i && stores_done_i
                     && (kind_i == LSK_DEV);

  ib_late_mux u_dev_valid_mux (
      .sel_i(flush_i),
      .d1_i (state == SEQ_DEV_REQ),
      .d0_i (dev_start_ok || (state == SEQ_DEV_REQ)),
      .out_o(dev_valid_o)
  );
  assign dev_take = dev_valid_o && dev_ready_i;

  // A refused locked read or SC write is presented again only while the uop is the oldest, as
  // at the start: me_oldest_i is low while an interrupt, NMI or halt request is registered, so
  // no access is granted in a cycle in which commit may take one (noint_o is low in these two
  // states), and the request is withdrawn until the interrupt's flush.
  logic retry_amo;
  logic retry_sc;

  assign retry_amo = (state == SEQ_AMO_RD) && oldest_i && !flush_i;
  assign retry_sc  = (state == SEQ_SC_WR) && oldest_i && !flush_i;

  // DTCM port requests of the sequences.
  always_comb begin
    dtcm_valid_o = 1'b0;
    dtcm_we_o    = 1'b0;
    dtcm_lock_o  = 1'b0;
    dtcm_be_o    = '0;
    dtcm_wdata_o = {new_q, new_q};
    if (start_amo || retry_amo) begin
      dtcm_valid_o = 1'b1;
      dtcm_lock_o  = 1'b1;
    end else if ((start_sc || retry_sc) && sc_ok_i) begin
      dtcm_valid_o = 1'b1;
      dtcm_we_o    = 1'b1;
      dtcm_be_o    = ib_lsu_lanes64(half_i, WordLanes);
      dtcm_wdata_o = {src_i, src_i};
    end else if (state == SEQ_AMO_WR && !killed) begin
      dtcm_valid_o = 1'b1;
      dtcm_we_o    = 1'b1;
      dtcm_be_o    = ib_lsu_lanes64(half_i, WordLanes);
    end else if (state == SEQ_AMO_UNLOCK) begin
      dtcm_valid_o = 1'b1;
    end
  end

  assign dtcm_own_o = (state == SEQ_AMO_RD) || (state == SEQ_AMO_RSP)
                   || (state == SEQ_AMO_CALC) || (state == SEQ_AMO_WR)
                   || (state == SEQ_AMO_UNLOCK) || (state == SEQ_SC_WR);

  // SC: decided in the start cycle or while it waits for the grant. A failed check clears the
  // reservation at once; a granted write in the next cycle (the registered grant), in which the
  // SC is done and no reservation check or LR commit can fall.
  assign sc_decide = start_sc || retry_sc;
  assign sc_granted = gnt_q && (state_q == SEQ_SC_WR);
  assign sc_clear_o = (sc_decide && !sc_ok_i) || sc_granted;

  ib_amo_alu u_amo_alu (
      .op_i    (amo_op_i),
      .old_i   (rdata_q),
      .src_i   (src_i),
      .result_o(amo_result)
  );

  // Next state.
  always_comb begin
    state_d = state;
    unique case (state)
      SEQ_IDLE: begin
        if (start_dev) begin
          state_d = dev_ready_i ? SEQ_DEV_RSP : SEQ_DEV_REQ;
        end else if (start_amo) begin
          state_d = SEQ_AMO_RD;
        end else if (start_sc) begin
          state_d = !sc_ok_i ? SEQ_DONE : SEQ_SC_WR;
        end
      end
      SEQ_DEV_REQ:    if (dev_ready_i) state_d = SEQ_DEV_RSP;
      SEQ_DEV_RSP: begin
        if (dev_rsp_valid_i) state_d = (killed || adv_i) ? SEQ_IDLE : SEQ_DONE;
      end
      SEQ_AMO_RD: begin
        if (flush_i) state_d = SEQ_IDLE;
      end
      SEQ_AMO_RSP:    state_d = (killed || dtcm_uncorr_i[half_i]) ? SEQ_AMO_UNLOCK : SEQ_AMO_CALC;
      SEQ_AMO_CALC:   state_d = killed ? SEQ_AMO_UNLOCK : SEQ_AMO_WR;
      SEQ_AMO_WR: begin
        if (killed) state_d = SEQ_AMO_UNLOCK;
      end
      SEQ_AMO_UNLOCK: state_d = SEQ_AMO_UNLOCK;
      SEQ_SC_WR: begin
        if (flush_i) state_d = SEQ_IDLE;
        else if (retry_sc && !sc_ok_i) state_d = SEQ_DONE;
      end
      SEQ_DONE:       if (adv_i || flush_i) state_d = SEQ_IDLE;
      default:        state_d = SEQ_IDLE;
    endcase
  end

  // Orphan: an unflushable sequence whose uop was flushed runs to its end without a result.
  always_comb begin
    orphan_d = orphan;
    if (state_d == SEQ_IDLE) orphan_d = 1'b0;
    else if (unflushable && flush_i) orphan_d = 1'b1;
  end

  // Performed: the device request was taken (here), the locked read or the SC write was granted
  // (in the next cycle, from the registered grant: performed above).
  always_comb begin
    performed_d = performed;
    if (state == SEQ_IDLE) performed_d = 1'b0;
    if (dev_take) performed_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= SEQ_IDLE;
      orphan_q    <= 1'b0;
      performed_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      orphan_q    <= orphan_d;
      performed_q <= performed_d;
    end
  end

  // Result registers (datapath): enables and next values.
  assign sc_fail_en = sc_decide;
  assign dev_rsp_en = (state == SEQ_DEV_RSP) && dev_rsp_valid_i;
  assign amo_rsp_en = (state == SEQ_AMO_RSP);
  assign rdata_en   = dev_rsp_en || amo_rsp_en;
  assign rdata_d    = dev_rsp_en ? dev_rdata_i : rsp_half;
  assign err_en     = rdata_en || start;
  assign err_d      = dev_rsp_en ? dev_err_i : (amo_rsp_en && dtcm_uncorr_i[half_i]);
  assign new_en     = (state == SEQ_AMO_CALC);

  always_ff @(posedge clk_i) begin
    if (sc_fail_en) sc_fail_q <= !sc_ok_i;
    if (rdata_en) rdata_q <= rdata_d;
    if (err_en) err_q <= err_d;
    if (new_en) new_q <= amo_result;
  end

  assign done_o = (state == SEQ_DONE) || (state == SEQ_DEV_RSP && dev_rsp_valid_i && !killed);
  assign busy_o = unflushable && !(state == SEQ_DEV_RSP && dev_rsp_valid_i);
  assign rdata_o = (state == SEQ_DEV_RSP) ? dev_rdata_i : rdata_q;
  assign err_o = (state == SEQ_DEV_RSP) ? dev_err_i : err_q;
  assign amo_new_o = new_q;
  assign sc_fail_o = sc_fail_q;
  assign performed_o = performed;

  // An interrupt may be taken before the ME uop only while its sequence has issued nothing that
  // could be performed. A request is presented only while me_oldest_i is high, so never in a
  // cycle in which commit may take an interrupt (the start and the two retry states); from the
  // cycle after a device take or a DTCM grant the state is one of the others. So the flag is
  // the registered state alone: high in every state after a grant, low in idle and the retry
  // states.
  assign noint_o = !orphan && (state != SEQ_IDLE) && (state != SEQ_AMO_RD) && (state != SEQ_SC_WR);
  assign dev_wait_o = live_i && (kind_i == LSK_DEV) && !done_o;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Device request: valid and the caller's payload held until ready (payload checked by the
  // caller); no request while a response is outstanding.
  // The registered grant belongs to a request of the sequence.
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gnt_q |-> (state_q == SEQ_AMO_RD) || (state_q == SEQ_AMO_WR) || (state_q == SEQ_AMO_UNLOCK)
          || (state_q == SEQ_SC_WR));
  a_dev_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dev_valid_o && !dev_ready_i |=> dev_valid_o);
  a_dev_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state == SEQ_DEV_RSP) |-> !dev_valid_o);
  // A device response only answers an outstanding request.
  a_dev_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dev_rsp_valid_i |-> (state == SEQ_DEV_RSP));
  // The locked read is answered in the next cycle.
  a_amo_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == SEQ_AMO_RSP) |-> dtcm_rsp_valid_i);
  // Between the locked read and the write or unlock, no DTCM request is made.
  a_amo_no_req_while_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == SEQ_AMO_RSP || state == SEQ_AMO_CALC) |-> !dtcm_valid_o);
  // No access is presented in a cycle in which commit may take an interrupt before the uop: a
  // request with noint_o low comes only while the uop is the oldest (no request registered).
  a_req_noint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (dtcm_valid_o || dev_valid_o) && !noint_o && !orphan |-> oldest_i);
  // The core never flushes an oldest uop whose access is under way.
  a_no_flush_unflushable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unflushable |-> !flush_i);
  // The sequence belongs to the uop in ME until it is done.
  a_live_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state != SEQ_IDLE) && !orphan && !flush_i |-> live_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_seq
