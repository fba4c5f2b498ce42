// ib_issue: IS stage of the decode and issue unit.
// Function: two-slot IS register filled in order from DE; pairing rules, scoreboard (a source
//   whose youngest producer in EX is late holds the instruction), register-file read with
//   write-through, forwarding select per source operand (producer in EX -> ME, in ME -> WB,
//   otherwise the register file), in-order issue of up to two instructions per cycle.
// Handshakes: DE -> IS: de_valid_i (thermometer) offered, de_take_o taken in this cycle (as many
//   as there are free IS slots after this cycle's issue). IS -> EX: is_valid_o offers the pair
//   (independent of ex_ready_i), EX takes it when ex_ready_i is high. flush_i clears the IS
//   register and blocks offer and take in that cycle.
// Latency: an instruction taken in cycle t can issue in cycle t+1 at the earliest. A CSR
//   instruction waits one cycle behind a writing CSR instruction (it issues when that one is in
//   ME, so its ME read follows that one's WB write).
module ib_issue
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Control
    input  logic                  flush_i,             // drop IS contents (commit or EX redirect)
    input  logic                  single_issue_i,      // at most one instruction per cycle
    // From DE
    input  logic      [1:0]       de_valid_i,          // decoded instructions offered
    input  ib_uop_t   [1:0]       de_uop_i,            // decoded uops, slot 0 older
    output logic      [1:0]       de_take_o,           // taken into the IS register
    // To EX
    output logic      [1:0]       is_valid_o,          // pair offered (slot 1 implies slot 0)
    output ib_issue_t [1:0]       is_o,                // uops, operands, forwarding selects
    input  logic                  ex_ready_i,          // EX takes the offered pair
    // Destination tags of the stages behind IS
    input  ib_dst_t   [1:0]       ex_dst_i,
    input  ib_dst_t   [1:0]       me_dst_i,
    input  ib_dst_t   [1:0]       wb_dst_i,
    // Register-file write from WB
    input  logic      [1:0]       rf_we_i,
    input  logic      [1:0][ 4:0] rf_waddr_i,
    input  logic      [1:0][31:0] rf_wdata_i,
    // Performance events
    output logic                  perf_dual_issue_o,   // two instructions issued
    output logic                  perf_issue_stall_o,  // IS slot 0 valid but not issued
    output logic                  perf_issue_empty_o,  // IS slot 0 empty
    output logic                  perf_load_use_o,     // IS slot 0 held for a late producer
    // RV32F: slot held by the FP scoreboard, the FP pairing rules or an FP CSR access waiting
    // for the FP unit (ib_core_fp; from registered state only)
    input  logic      [1:0]       fp_hold_i
);

  // IS has no configurable field of its own (two slots in every configuration): Cfg is passed
  // to the register file.

  // ---------------------------------------------------------------------------------------------
  // IS register
  // ---------------------------------------------------------------------------------------------
  logic    [1:0] is_valid_q;
  logic    [1:0] is_valid_d;
  ib_uop_t [1:0] is_uop_q;
  ib_uop_t [1:0] is_uop_d;

  // ---------------------------------------------------------------------------------------------
  // Scoreboard and forwarding selects
  // ---------------------------------------------------------------------------------------------
  // Youngest producer first: EX slot 1, EX slot 0, ME slot 1, ME slot 0; otherwise the register
  // file (a producer in WB is seen through the write-through).
  function automatic ib_fwd_sel_e fwd_sel(logic en, logic [4:0] r, ib_dst_t [1:0] ex,
                                          ib_dst_t [1:0] me);
    if (!en || (r == 5'd0)) return FWD_RF;
    if (ex[1].valid && (ex[1].rd == r)) return FWD_ME1;
    if (ex[0].valid && (ex[0].rd == r)) return FWD_ME0;
    if (me[1].valid && (me[1].rd == r)) return FWD_WB1;
    if (me[0].valid && (me[0].rd == r)) return FWD_WB0;
    return FWD_RF;
  endfunction

  // The youngest producer in EX is late: its result is not forwardable from ME.
  function automatic logic late_hold(logic en, logic [4:0] r, ib_dst_t [1:0] ex);
    if (!en || (r == 5'd0)) return 1'b0;
    if (ex[1].valid && (ex[1].rd == r)) return ex[1].late;
    if (ex[0].valid && (ex[0].rd == r)) return ex[0].late;
    return 1'b0;
  endfunction

  ib_fwd_sel_e [1:0] rs1_fwd;
  ib_fwd_sel_e [1:0] rs2_fwd;
  logic        [1:0] sb_hold;  // slot held by the scoreboard
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      rs1_fwd[s] = fwd_sel(is_uop_q[s].rs1_en, is_uop_q[s].rs1, ex_dst_i, me_dst_i);
      rs2_fwd[s] = fwd_sel(is_uop_q[s].rs2_en, is_uop_q[s].rs2, ex_dst_i, me_dst_i);
      sb_hold[s] = late_hold(is_uop_q[s].rs1_en, is_uop_q[s].rs1, ex_dst_i) ||
          late_hold(is_uop_q[s].rs2_en, is_uop_q[s].rs2, ex_dst_i);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Pairing rules
  // ---------------------------------------------------------------------------------------------
  function automatic logic is_mem(ib_fu_e fu);
    return fu == FU_LSU;
  endfunction

  function automatic logic is_muldiv(ib_fu_e fu);
    return (fu == FU_MUL) || (fu == FU_DIV);
  endfunction

  function automatic logic is_ctrl(ib_fu_e fu);
    return fu == FU_BR;
  endfunction

  logic raw_01;  // slot 1 reads the register slot 0 writes
  logic pair_conflict;  // resource or serialization rule
  logic both_mem;
  logic both_muldiv;
  logic both_ctrl;
  logic div_behind_ctrl;
  assign raw_01 = is_uop_q[0].rd_en
                && ((is_uop_q[1].rs1_en && (is_uop_q[1].rs1 == is_uop_q[0].rd))
                 || (is_uop_q[1].rs2_en && (is_uop_q[1].rs2 == is_uop_q[0].rd)));
  assign both_mem = is_mem(is_uop_q[0].fu) && is_mem(is_uop_q[1].fu);
  assign both_muldiv = is_muldiv(is_uop_q[0].fu) && is_muldiv(is_uop_q[1].fu);
  assign both_ctrl = is_ctrl(is_uop_q[0].fu) && is_ctrl(is_uop_q[1].fu);
  // A divide held in EX would hold a mispredicting slot-0 branch with it until the divide ends
  // (the branch resolves when EX advances), so a divide never follows a control transfer.
  assign div_behind_ctrl = (is_ctrl(
      is_uop_q[0].fu
  ) || is_uop_q[0].bp.pred_taken) && (is_uop_q[1].fu == FU_DIV);
  assign pair_conflict = both_mem || both_muldiv || both_ctrl || div_behind_ctrl
                       || is_uop_q[0].serialize || is_uop_q[1].serialize || is_uop_q[0].exc;

  // ---------------------------------------------------------------------------------------------
  // CSR read after CSR write
  // ---------------------------------------------------------------------------------------------
  // A CSR instruction reads its CSR in ME; a writing CSR instruction ahead of it writes at the
  // end of its WB cycle and does not always refetch. So a CSR instruction (always slot 0) is held
  // while EX holds a writing CSR instruction: it issues when that one moves to ME and reads in
  // ME in the cycle after that one's write. csr_wr_ex_q mirrors the EX register: EX loads the
  // issued pair when ex_ready_i is high and drops its pair in a flush cycle.
  logic is_csr0;
  logic is_csr_wr0;  // it writes: CSRRW, or CSRRS/CSRRC with a nonzero rs1 field (immediate)
  logic csr_wr_ex_q;
  logic csr_hold;

  assign is_csr0    = is_uop_q[0].fu == FU_CSR;
  assign is_csr_wr0 = is_csr0 && ((is_uop_q[0].csr_op == CSR_OP_RW) || (is_uop_q[0].rs1 != 5'd0));
  assign csr_hold   = is_csr0 && csr_wr_ex_q;

  // ---------------------------------------------------------------------------------------------
  // Issue decision
  // ---------------------------------------------------------------------------------------------
  logic offer0;
  logic offer1;
  logic issue0;
  logic issue1;
  assign offer0 = is_valid_q[0] && !sb_hold[0] && !csr_hold && !fp_hold_i[0] && !flush_i;
  assign offer1 = offer0 && is_valid_q[1] && !sb_hold[1] && !raw_01 && !pair_conflict
                && !fp_hold_i[1] && !single_issue_i;
  assign issue0 = offer0 && ex_ready_i;
  assign issue1 = offer1 && ex_ready_i;
  assign is_valid_o = {offer1, offer0};

  // EX holds a writing CSR instruction (see above).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_wr_ex_q <= 1'b0;
    end else if (flush_i) begin
      csr_wr_ex_q <= 1'b0;
    end else if (ex_ready_i) begin
      csr_wr_ex_q <= issue0 && is_csr_wr0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register file and issued operands
  // ---------------------------------------------------------------------------------------------
  logic [3:0][ 4:0] rf_raddr;
  logic [3:0][31:0] rf_rdata;
  assign rf_raddr = {is_uop_q[1].rs2, is_uop_q[1].rs1, is_uop_q[0].rs2, is_uop_q[0].rs1};

  ib_regfile #(
      .Cfg     (Cfg),
      .NumRead (4),
      .NumWrite(2)
  ) u_regfile (
      .clk_i  (clk_i),
      .we_i   (rf_we_i),
      .waddr_i(rf_waddr_i),
      .wdata_i(rf_wdata_i),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      is_o[s].uop     = is_uop_q[s];
      is_o[s].rs1_val = rf_rdata[2*s];
      is_o[s].rs2_val = rf_rdata[2*s+1];
      is_o[s].rs1_fwd = rs1_fwd[s];
      is_o[s].rs2_fwd = rs2_fwd[s];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Occupancy after issue, take count and next IS register
  // ---------------------------------------------------------------------------------------------
  logic    [1:0] left_valid;  // slots still occupied after this cycle's issue (thermometer)
  ib_uop_t       left_uop0;  // the instruction left in slot 0
  always_comb begin
    left_uop0 = is_uop_q[0];
    if (flush_i || issue1) begin
      left_valid = 2'b00;
    end else if (issue0) begin
      left_valid = {1'b0, is_valid_q[1]};
      left_uop0  = is_uop_q[1];
    end else begin
      left_valid = is_valid_q;
    end
  end

  // The take waits for ex_ready_i, which comes late (behind ME's stall): it is formed for
  // both values of ex_ready_i from the offer and the IS register, and ex_ready_i selects one
  // at the end. If EX takes the pair, the offered slots leave IS (issue0, issue1 with
  // ex_ready_i high); if not, every valid slot stays.
  logic [1:0] left_rdy;  // left_valid when ex_ready_i is high
  logic [1:0] left_stl;  // left_valid when ex_ready_i is low
  logic [1:0] take_rdy;
  logic [1:0] take_stl;

  always_comb begin
    if (flush_i || offer1) begin
      left_rdy = 2'b00;
    end else if (offer0) begin
      left_rdy = {1'b0, is_valid_q[1]};
    end else begin
      left_rdy = is_valid_q;
    end
  end

  assign left_stl    = flush_i ? 2'b00 : is_valid_q;
  assign take_rdy[0] = de_valid_i[0] && !left_rdy[1] && !flush_i;
  assign take_rdy[1] = de_valid_i[1] && !left_rdy[0] && !flush_i;
  assign take_stl[0] = de_valid_i[0] && !left_stl[1] && !flush_i;
  assign take_stl[1] = de_valid_i[1] && !left_stl[0] && !flush_i;
  assign de_take_o   = ex_ready_i ? take_rdy : take_stl;

  always_comb begin
    is_valid_d[0] = left_valid[0] || de_take_o[0];
    is_valid_d[1] = left_valid[1] || (left_valid[0] && de_take_o[0]) || de_take_o[1];
    is_uop_d[0]   = left_valid[0] ? left_uop0 : de_uop_i[0];
    if (left_valid[1]) begin
      is_uop_d[1] = is_uop_q[1];
    end else if (left_valid[0]) begin
      is_uop_d[1] = de_uop_i[0];
    end else begin
      is_uop_d[1] = de_uop_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_valid_q <= 2'b00;
    end else begin
      is_valid_q <= is_valid_d;
    end
  end

  // Payload: no reset; a slot is written when slot 1 moves down or DE fills it.
  logic [1:0] uop_we;
  assign uop_we[0] = (left_valid[0] && issue0) || (!left_valid[0] && de_take_o[0]);
  assign uop_we[1] = !left_valid[1] && ((left_valid[0] && de_take_o[0]) || de_take_o[1]);

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < 2; s++) begin
      if (uop_we[s]) begin
        is_uop_q[s] <= is_uop_d[s];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------
  // ex_ready_i is the last input of each event.
  assign perf_dual_issue_o  = offer1 && ex_ready_i;
  assign perf_issue_stall_o = is_valid_q[0] && !flush_i && !(offer0 && ex_ready_i);
  assign perf_issue_empty_o = !is_valid_q[0] && !flush_i;
  assign perf_load_use_o    = is_valid_q[0] && sb_hold[0] && !flush_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_is_valid_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_valid_q != 2'b10)
  else $error("ib_issue: IS valid bits not a thermometer code");
  a_de_valid_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_valid_i != 2'b10)
  else $error("ib_issue: DE valid bits not a thermometer code");
  a_take_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_take_o != 2'b10)
  else $error("ib_issue: take not a thermometer code");
  a_take_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (de_take_o & ~de_valid_i) == 2'b00)
  else $error("ib_issue: took an instruction DE did not offer");
  a_offer_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_valid_o != 2'b10)
  else $error("ib_issue: offered slot 1 without slot 0");
  a_flush_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i |-> (is_valid_o == 2'b00) && (de_take_o == 2'b00))
  else $error("ib_issue: offer or take in a flush cycle");
  // The pairing checks restate the rules on the fu fields, independent of the issue logic.
  ib_fu_e fu0;
  ib_fu_e fu1;
  assign fu0 = is_uop_q[0].fu;
  assign fu1 = is_uop_q[1].fu;

  a_pair_one_mem :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_valid_o[1] |-> !((fu0 == FU_LSU) && (fu1 == FU_LSU)))
  else $error("ib_issue: two memory operations paired");
  a_pair_one_muldiv :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_valid_o[1] |-> !((fu0 inside {FU_MUL, FU_DIV}) && (fu1 inside {FU_MUL, FU_DIV})))
  else $error("ib_issue: two multiply/divide operations paired");
  a_pair_one_ctrl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_valid_o[1] |-> !((fu0 == FU_BR) && (fu1 == FU_BR)))
  else $error("ib_issue: two control transfers paired");
  a_pair_no_serialize :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_valid_o[1] |-> !is_uop_q[0].serialize && !is_uop_q[1].serialize && !is_uop_q[0].exc)
  else $error("ib_issue: serializing or excepting instruction paired");
  a_pair_no_raw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_valid_o[1] && is_uop_q[0].rd_en |->
      !(is_uop_q[1].rs1_en && (is_uop_q[1].rs1 == is_uop_q[0].rd))
      && !(is_uop_q[1].rs2_en && (is_uop_q[1].rs2 == is_uop_q[0].rd)))
  else $error("ib_issue: slot 1 paired with a slot 0 it depends on");
  // Late-producer check restated per operand from the EX tags.
  logic [1:0] chk_late;
  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      chk_late[s] = 1'b0;
      for (int unsigned o = 0; o < 2; o++) begin
        logic       en;
        logic [4:0] r;
        logic       m1;
        logic       m0;
        en = (o == 0) ? is_uop_q[s].rs1_en : is_uop_q[s].rs2_en;
        r  = (o == 0) ? is_uop_q[s].rs1 : is_uop_q[s].rs2;
        m1 = ex_dst_i[1].valid && (ex_dst_i[1].rd == r);
        m0 = ex_dst_i[0].valid && (ex_dst_i[0].rd == r);
        if (en && (r != 5'd0) && ((m1 && ex_dst_i[1].late) || (!m1 && m0 && ex_dst_i[0].late)))
        begin
          chk_late[s] = 1'b1;
        end
      end
    end
  end

  a_no_late_consumer0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_valid_o[0] |-> !chk_late[0])
  else $error("ib_issue: slot 0 offered with a late producer in EX");
  a_no_late_consumer1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_valid_o[1] |-> !chk_late[1])
  else $error("ib_issue: slot 1 offered with a late producer in EX");
  for (genvar s = 0; s < 2; s++) begin : g_x0_chk
    a_x0_not_forwarded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((is_uop_q[s].rs1 != 5'd0) || (rs1_fwd[s] == FWD_RF))
        && ((is_uop_q[s].rs2 != 5'd0) || (rs2_fwd[s] == FWD_RF)))
    else $error("ib_issue: x0 operand of slot %0d forwarded", s);
  end
  a_csr_behind_csr_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_valid_o[0] && (fu0 == FU_CSR) |-> !csr_wr_ex_q)
  else $error("ib_issue: CSR instruction offered while EX holds a writing CSR instruction");
  a_csr_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_valid_o[1] |-> (fu1 != FU_CSR))
  else $error("ib_issue: CSR instruction offered in slot 1");
  a_single_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_issue_i |-> !is_valid_o[1])
  else $error("ib_issue: pair offered in single-issue mode");

  // Register-file writes come from valid WB destinations.
  for (genvar w = 0; w < 2; w++) begin : g_rf_write_chk
    a_rf_write_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rf_we_i[w] && (rf_waddr_i[w] != 5'd0) |->
        wb_dst_i[w].valid && (wb_dst_i[w].rd == rf_waddr_i[w]))
    else $error("ib_issue: register-file write %0d without a matching WB destination", w);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_issue
