// ib_tcm_arb: per-bank arbitration of a TCM controller (ib_tcm_ctrl): the grant of each bank
// among the requesters (core B, core A, drain, AXI slave, the two write-backs, scrubber, in that
// priority), the lock of core A's locked reads, the starvation counters of the AXI slave, the
// drain and the scrubber with the hold and turn flags, and the write select (the write the bank
// grants when it grants a write, from the write requests alone).
// Latency: grants and write selects are combinational from the request valids, banks and write
// flags and from registered state (busy from the banks, lock, starvation flags, hold, turns);
// the registered state changes at the end of the cycle.
// Handshakes: none of its own (the controller's valid/gnt ports); bank_gnt_o is one-hot or
// zero per bank, and a requester is granted by the bank it addresses only.
// Specification: chapter "TCM controller and AXI4 slave port", Arbitration and Starvation
// counters.
module ib_tcm_arb
  import ib_pkg::*;
  import ib_tcm_pkg::*;
#(
    parameter  ib_cfg_t     Cfg      = IbCfgDefault,
    localparam int unsigned NumReq   = TcmNumReq,
    localparam int unsigned NumBanks = TcmNumBanks,
    localparam int unsigned LostW    = $bits(Cfg.TcmStarveReset)
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Requests, index order = priority (ib_tcm_pkg)
    input logic [NumReq-1:0] req_valid_i,  // request
    input logic [NumReq-1:0] req_bank_i,  // bank it addresses (address bit 3)
    input logic [NumReq-1:0] req_wr_i,  // a write the write select may take
    input logic core_a_lock_rd_i,  // core A's request is a locked read
    // Banks
    input logic [NumBanks-1:0] busy_i,  // second cycle of a read-modify-write
    // Configuration
    input logic [LostW-1:0] starve_limit_i,  // lost cycles before the AXI slave or drain wins
    input logic [LostW-1:0] scrub_limit_i,  // lost cycles before the scrubber wins
    // Arbitration result
    output logic [NumBanks-1:0][NumReq-1:0] bank_req_o,  // requests of each bank
    output logic [NumBanks-1:0][NumReq-1:0] bank_gnt_o,  // one-hot grant of each bank
    // The same grant in its two parts: among the requesters other than the cores (from early
    // signals), and the cores' (late); a core's take clears the other grant of its bank
    output logic [NumBanks-1:0][NumReq-1:0] other_gnt_o,  // one-hot, core bits zero
    output logic [NumBanks-1:0] core_b_take_o,  // core B is granted the bank
    output logic [NumBanks-1:0] core_a_take_o,  // core A is granted the bank
    output logic [NumBanks-1:0] core_take_o,  // either core is granted the bank
    output logic [NumBanks-1:0][NumReq-1:0] bank_wsel_o,  // one-hot write select of each bank
    output logic [NumBanks-1:0] lock_o  // bank reserved for core A (registered)
);

  localparam int unsigned ReqCoreB = TcmReqCoreB;
  localparam int unsigned ReqCoreA = TcmReqCoreA;
  localparam int unsigned ReqDrain = TcmReqDrain;
  localparam int unsigned ReqAxi = TcmReqAxi;
  localparam int unsigned ReqScrub = TcmReqScrub;

  logic [NumReq-1:0] gnt;  // grant of either bank

  // The cores are the first two requesters (ib_tcm_pkg): the grant puts them last in the logic.
  if (TcmReqCoreB != 0 || TcmReqCoreA != 1) begin : g_prio_err
    $error("ib_tcm_arb: core B and core A must be requesters 0 and 1");
  end

  // ---------------------------------------------------------------------------------------------
  // Registered bank state
  // ---------------------------------------------------------------------------------------------
  // Each starvation counter saturates at LostMax.
  localparam logic [LostW-1:0] LostMax = '1;
  // Requesters a core request may take a hold cycle from.
  localparam logic [NumReq-1:0] CoreMask = (NumReq'(1) << ReqCoreA) | (NumReq'(1) << ReqCoreB);

  logic [NumBanks-1:0]             lock_q;  // reserved for core A (AMO)
  logic [NumBanks-1:0]             axi_starve_q;  // the AXI slave wins the bank when it requests
  logic [NumBanks-1:0][ LostW-1:0] axi_lost_q;  // consecutive cycles the AXI slave lost the bank
  logic [NumBanks-1:0]             drain_starve_q;  // the drain wins the bank when it requests
  logic [NumBanks-1:0][ LostW-1:0] drain_lost_q;  // consecutive cycles the drain lost the bank
  logic [NumBanks-1:0]             scrub_starve_q;  // the scrubber wins the bank when it requests
  logic [NumBanks-1:0][ LostW-1:0] scrub_lost_q;  // consecutive cycles the scrubber lost it
  logic [NumBanks-1:0]             hold_q;  // a starving requester won; no free cycle since
  logic [NumBanks-1:0]             turn_q;  // both starving: the drain goes first
  logic [NumBanks-1:0]             scrub_turn_q;  // a starving scrubber goes first

  // ---------------------------------------------------------------------------------------------
  // Per-bank arbitration
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0][NumReq-1:0] bank_req;  // requests of each bank
  // The late core requests enter last (below). Synthesis does not know which inputs arrive
  // late, so the early terms (the mask, the other requesters' grant) and the core takes are kept
  // as nets of their own: the late core bank bits then reach the takes through one or two gates
  // and the other grants through one, instead of deep inside the early logic.
  (* keep *)
  logic [NumBanks-1:0][NumReq-1:0] bank_mask;  // requesters the bank may grant this cycle
  logic [NumBanks-1:0][NumReq-1:0] bank_ok;  // requests the bank may grant
  (* keep *)
  logic [NumBanks-1:0][NumReq-1:0] other_gnt;  // grant among the non-core requesters
  (* keep *)
  logic [NumBanks-1:0]             core_b_take;  // core B takes the bank
  (* keep *)
  logic [NumBanks-1:0]             core_a_take;  // core A takes the bank
  (* keep *)
  logic [NumBanks-1:0]             core_take;  // a core takes the bank
  logic [NumBanks-1:0][NumReq-1:0] bank_gnt;  // one-hot grant per bank
  logic [NumBanks-1:0][NumReq-1:0] bank_wsel;  // one-hot write select per bank
  logic [NumBanks-1:0]             axi_ovr;  // the AXI slave starves and requests the bank
  logic [NumBanks-1:0]             drain_ovr;  // the drain starves and requests the bank
  logic [NumBanks-1:0]             scrub_ovr;  // the scrubber starves and requests the bank
  logic [NumBanks-1:0]             any_ovr;  // some starving requester requests the bank
  logic [NumBanks-1:0]             ovr_drain;  // the starving requester served is the drain
  logic [NumBanks-1:0]             ovr_scrub;  // ... the scrubber
  logic [NumBanks-1:0][NumReq-1:0] ovr_mask;  // the starving requester served
  logic [NumBanks-1:0]             ovr_gnt;  // the bank is granted to that starving requester
  logic [NumBanks-1:0]             axi_lost;  // AXI requested the bank and was not granted
  logic [NumBanks-1:0]             drain_lost;  // the drain requested the bank, not granted
  logic [NumBanks-1:0]             scrub_lost;  // the scrubber requested the bank, not granted

  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    always_comb begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        bank_req[b][r] = req_valid_i[r] && (req_bank_i[r] == 1'(b));
      end
    end

    // Starvation override: the starving scrubber when it is its turn or it starves alone, else
    // of the AXI slave and the drain the one whose turn it is.
    assign axi_ovr[b]   = axi_starve_q[b] && bank_req[b][ReqAxi];
    assign drain_ovr[b] = drain_starve_q[b] && bank_req[b][ReqDrain];
    assign scrub_ovr[b] = scrub_starve_q[b] && bank_req[b][ReqScrub];
    assign any_ovr[b]   = axi_ovr[b] || drain_ovr[b] || scrub_ovr[b];
    assign ovr_scrub[b] = scrub_ovr[b] && (scrub_turn_q[b] || !(axi_ovr[b] || drain_ovr[b]));
    assign ovr_drain[b] = !ovr_scrub[b] && drain_ovr[b] && (!axi_ovr[b] || turn_q[b]);
    always_comb begin
      if (ovr_scrub[b]) ovr_mask[b] = NumReq'(1) << ReqScrub;
      else if (ovr_drain[b]) ovr_mask[b] = NumReq'(1) << ReqDrain;
      else ovr_mask[b] = NumReq'(1) << ReqAxi;
    end

    // The mask depends on registered state and the AXI and drain requests only (early signals,
    // from registers); the late core address enters through bank_req alone. In a hold cycle a
    // core request still wins over the starving requester.
    always_comb begin
      if (busy_i[b]) begin
        bank_mask[b] = '0;
      end else if (lock_q[b]) begin
        bank_mask[b] = NumReq'(1) << ReqCoreA;
      end else if (any_ovr[b]) begin
        bank_mask[b] = hold_q[b] ? (ovr_mask[b] | CoreMask) : ovr_mask[b];
      end else begin
        bank_mask[b] = '1;
      end
    end

    // Grant: the priority order with the late core requests entering last. The other
    // requesters are arbitrated among themselves from early signals (their requests from
    // registers, the mask); a core request of the bank (core B first) then takes the bank over
    // them in two gates, so a grant is the core address's bank select plus an AND-OR behind it.
    assign bank_ok[b]     = bank_req[b] & bank_mask[b];
    assign core_b_take[b] = bank_ok[b][ReqCoreB];
    assign core_a_take[b] = bank_ok[b][ReqCoreA] && !bank_ok[b][ReqCoreB];
    // In parallel with the takes (not behind them).
    assign core_take[b]   = bank_ok[b][ReqCoreB] || bank_ok[b][ReqCoreA];

    ib_arb_prio #(
        .N(NumReq)
    ) u_arb (
        .req_i(bank_ok[b] & ~CoreMask),
        .gnt_o(other_gnt[b])
    );

    always_comb begin
      bank_gnt[b]           = core_take[b] ? '0 : other_gnt[b];
      bank_gnt[b][ReqCoreB] = core_b_take[b];
      bank_gnt[b][ReqCoreA] = core_a_take[b];
    end

    // Write select: the same priority over the write requests alone. When the bank grants a
    // write, it grants this one (the first write in priority order among the requests the mask
    // allows), so the write data, its multiplexer and the encoder in front of the RAMs take
    // their select from here, not from the grant, and never from a fetch request.
    ib_arb_prio #(
        .N(NumReq)
    ) u_wr_arb (
        .req_i(bank_ok[b] & req_wr_i),
        .gnt_o(bank_wsel[b])
    );

    assign ovr_gnt[b] = any_ovr[b] && !busy_i[b] && !lock_q[b]
                     && ((bank_gnt[b] & ovr_mask[b]) != '0);
    assign axi_lost[b] = bank_req[b][ReqAxi] && !bank_gnt[b][ReqAxi];
    assign drain_lost[b] = bank_req[b][ReqDrain] && !bank_gnt[b][ReqDrain];
    assign scrub_lost[b] = bank_req[b][ReqScrub] && !bank_gnt[b][ReqScrub];
  end

  assign gnt           = bank_gnt[0] | bank_gnt[1];
  assign bank_req_o    = bank_req;
  assign bank_gnt_o    = bank_gnt;
  assign other_gnt_o   = other_gnt;
  assign core_b_take_o = core_b_take;
  assign core_a_take_o = core_a_take;
  assign core_take_o   = core_take;
  assign bank_wsel_o   = bank_wsel;
  assign lock_o        = lock_q;

  // ---------------------------------------------------------------------------------------------
  // Lock: a granted locked read of core A reserves its bank until core A's next grant.
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0] lock_d;

  always_comb begin
    lock_d = lock_q;
    if (gnt[ReqCoreA]) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        lock_d[b] = (req_bank_i[ReqCoreA] == 1'(b)) && core_a_lock_rd_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Starvation counters (AXI slave, drain, scrubber), hold and turns
  // ---------------------------------------------------------------------------------------------
  // Saturating count of consecutive lost cycles; cleared by any cycle not lost.
  function automatic logic [LostW-1:0] lost_next(logic lost, logic [LostW-1:0] cnt);
    if (!lost) return '0;
    return (cnt == LostMax) ? cnt : cnt + LostW'(1);
  endfunction

  // Starving from the next cycle: a lost cycle that brings the count to the limit.
  function automatic logic starve_next(logic lost, logic [LostW-1:0] cnt, logic [LostW-1:0] limit);
    return lost && (({1'b0, cnt} + (LostW + 1)'(1)) >= {1'b0, limit});
  endfunction

  logic [NumBanks-1:0][LostW-1:0] axi_lost_d;
  logic [NumBanks-1:0]            axi_starve_d;
  logic [NumBanks-1:0][LostW-1:0] drain_lost_d;
  logic [NumBanks-1:0]            drain_starve_d;
  logic [NumBanks-1:0][LostW-1:0] scrub_lost_d;
  logic [NumBanks-1:0]            scrub_starve_d;
  logic [NumBanks-1:0]            hold_d;
  logic [NumBanks-1:0]            turn_d;
  logic [NumBanks-1:0]            scrub_turn_d;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      axi_lost_d[b]     = lost_next(axi_lost[b], axi_lost_q[b]);
      axi_starve_d[b]   = starve_next(axi_lost[b], axi_lost_q[b], starve_limit_i);
      drain_lost_d[b]   = lost_next(drain_lost[b], drain_lost_q[b]);
      drain_starve_d[b] = starve_next(drain_lost[b], drain_lost_q[b], starve_limit_i);
      scrub_lost_d[b]   = lost_next(scrub_lost[b], scrub_lost_q[b]);
      scrub_starve_d[b] = starve_next(scrub_lost[b], scrub_lost_q[b], scrub_limit_i);
    end
  end

  // Hold: set by a grant to a starving requester, kept through the bank's busy cycle, cleared by
  // the next free cycle (which the cores get first). Turn: after a starving requester is served,
  // the other one goes first when both starve. Scrub turn: set when the AXI slave or the drain
  // is served over a starving scrubber, cleared when the scrubber is served.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      hold_d[b]       = ovr_gnt[b] || (hold_q[b] && busy_i[b]);
      turn_d[b]       = (ovr_gnt[b] && !ovr_scrub[b]) ? !ovr_drain[b] : turn_q[b];
      scrub_turn_d[b] = scrub_turn_q[b];
      if (ovr_gnt[b]) scrub_turn_d[b] = !ovr_scrub[b] && scrub_ovr[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q         <= '0;
      axi_lost_q     <= '0;
      axi_starve_q   <= '0;
      drain_lost_q   <= '0;
      drain_starve_q <= '0;
      scrub_lost_q   <= '0;
      scrub_starve_q <= '0;
      hold_q         <= '0;
      turn_q         <= '0;
      scrub_turn_q   <= '0;
    end else begin
      lock_q         <= lock_d;
      axi_lost_q     <= axi_lost_d;
      axi_starve_q   <= axi_starve_d;
      drain_lost_q   <= drain_lost_d;
      drain_starve_q <= drain_starve_d;
      scrub_lost_q   <= scrub_lost_d;
      scrub_starve_q <= scrub_starve_d;
      hold_q         <= hold_d;
      turn_q         <= turn_d;
      scrub_turn_q   <= scrub_turn_d;
    end
  end


  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_bank
    a_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]))
    else $error("ib_tcm_arb: bank %0d grant not one-hot", b);
    a_gnt_has_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_gnt[b] & ~bank_req[b]) == '0)
    else $error("ib_tcm_arb: bank %0d grant without request", b);
    a_busy_no_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_i[b] |-> (bank_gnt[b] == '0))
    else $error("ib_tcm_arb: bank %0d granted while busy", b);
    a_lock_only_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lock_q[b] |-> ((bank_gnt[b] & ~(NumReq'(1) << ReqCoreA)) == '0))
    else $error("ib_tcm_arb: bank %0d locked and granted to another requester", b);
    a_axi_starve_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     axi_ovr[b] && !busy_i[b] && !lock_q[b] && !hold_q[b] && !ovr_scrub[b]
                     && !(drain_ovr[b] && turn_q[b]) |-> bank_gnt[b][ReqAxi])
    else $error("ib_tcm_arb: bank %0d starving AXI request not granted", b);
    a_drain_starve_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     drain_ovr[b] && !busy_i[b] && !lock_q[b] && !hold_q[b] && !ovr_scrub[b]
                     && !(axi_ovr[b] && !turn_q[b]) |-> bank_gnt[b][ReqDrain])
    else $error("ib_tcm_arb: bank %0d starving drain request not granted", b);
    a_scrub_starve_wins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     scrub_ovr[b] && !busy_i[b] && !lock_q[b] && !hold_q[b]
                     && (scrub_turn_q[b] || !(axi_ovr[b] || drain_ovr[b]))
                     |-> bank_gnt[b][ReqScrub])
    else $error("ib_tcm_arb: bank %0d starving scrub request not granted", b);
    // Of two overrides in a row with the scrubber starving, one is the scrubber's.
    a_scrub_turn :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     scrub_turn_q[b] && scrub_ovr[b] && ovr_gnt[b] |-> ovr_scrub[b])
    else $error("ib_tcm_arb: bank %0d scrub turn not taken", b);
    a_hold_core_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hold_q[b] && !busy_i[b] && ((bank_req[b] & CoreMask) != '0)
                     |-> ((bank_gnt[b] & CoreMask) != '0))
    else $error("ib_tcm_arb: bank %0d hold cycle not granted to a core", b);
    a_hold_after_ovr :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ovr_gnt[b] |=> hold_q[b])
    else $error("ib_tcm_arb: bank %0d starving requester served without a hold", b);
    a_starving_alternate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ovr_gnt[b] && !ovr_scrub[b] |=> (turn_q[b] == !$past(
        ovr_drain[b]
    )))
    else $error("ib_tcm_arb: bank %0d turn not passed after a starving requester won", b);
    a_wsel_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_wsel[b]))
    else $error("ib_tcm_arb: bank %0d write select not one-hot", b);
    a_write_is_selected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ((bank_gnt[b] & req_wr_i) != '0) |-> (bank_gnt[b] == bank_wsel[b]))
    else $error("ib_tcm_arb: bank %0d granted a write other than the selected one", b);
    a_free_bank_grants :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !busy_i[b] && !lock_q[b] && (bank_req[b] != '0) |-> (bank_gnt[b] != '0))
    else $error("ib_tcm_arb: bank %0d free and requested but no grant", b);
  end

  // Bound of the core A wait (same bank, no core B request on it): at most CoreWaitMax cycles
  // (a read-modify-write in progress, one starving requester's access and its second cycle).
  localparam int unsigned CoreWaitMax = 3;
  localparam int unsigned WaitCntW = 3;

  logic                core_a_contend;  // core B requests the bank core A requests
  logic                core_a_waits;  // core A requests and loses without core B contention
  logic [WaitCntW-1:0] core_a_wait_q;  // consecutive such cycles on the same bank
  logic                core_a_bank_q;

  assign core_a_contend = req_valid_i[ReqCoreB] && (req_bank_i[ReqCoreB] == req_bank_i[ReqCoreA]);
  assign core_a_waits   = req_valid_i[ReqCoreA] && !gnt[ReqCoreA] && !core_a_contend;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_a_wait_q <= '0;
      core_a_bank_q <= 1'b0;
    end else begin
      core_a_bank_q <= req_bank_i[ReqCoreA];
      if (!core_a_waits) begin
        core_a_wait_q <= '0;
      end else if ((core_a_wait_q != '0) && (req_bank_i[ReqCoreA] != core_a_bank_q)) begin
        core_a_wait_q <= WaitCntW'(1);
      end else if (core_a_wait_q != '1) begin
        core_a_wait_q <= core_a_wait_q + WaitCntW'(1);
      end
    end
  end

  logic core_a_at_bound;  // core A has waited the bound on the same bank, without contention

  assign core_a_at_bound = req_valid_i[ReqCoreA] && !core_a_contend
                        && (req_bank_i[ReqCoreA] == core_a_bank_q)
                        && (core_a_wait_q == WaitCntW'(CoreWaitMax));

  a_core_a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_a_at_bound |-> gnt[ReqCoreA])
  else $error("ib_tcm_arb: core A waited more than %0d cycles", CoreWaitMax);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_arb
