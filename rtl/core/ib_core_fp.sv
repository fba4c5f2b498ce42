// ib_core_fp: RV32F issue, dispatch, commit and completion of the core (instantiated only with
//   Cfg.HasFpu).
// Function: the FP register file (ib_fpu_regfile) read for the IS pair and registered with it
//   into EX; the FP scoreboard and pairing rules as holds of the IS slots; the FP unit (ib_fpu)
//   with its request from EX, its commit (registered from WB) and flush (the commit redirect);
//   the FP register writes of FLW (at WB) and of the unit's responses; the integer results of
//   FP-unit ops for WB; the flags and the Dirty pulse for the CSR file; the FP fields of the
//   retirement records and the completion records (fp_done_o).
// Latency: FP operands registered with the pair (IS -> EX); the request is taken in the cycle
//   its uop leaves EX; commit_i one cycle after the WB commit; FP destinations written in the
//   response cycle, whose value a reader issued in the cycle before (on the unit's announcement)
//   takes in its first EX cycle; integer results and flags of compares, FCLASS,
//   FMV.X.W and FCVT.W[U].S captured at their completion (two cycles after the request, never
//   later than their WB cycle); retirement fields registered with the retirement port;
//   fp_done_o registered (one cycle after the response).
// Handshakes: fpu_ready_o is the unit's req_ready_o (EX holds while it is low); the unit's
//   responses are always taken.
module ib_core_fp
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_core_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // IS: the IS register's pair (offered to EX), EX takes the offered pair
    /* verilator lint_off UNUSEDSIGNAL */
    // Of the issued pair only the uops are read (the integer operands are ib_ex_stage's).
    input  ib_issue_t   [ 1:0] is_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ 1:0] is_valid_i,
    input  logic               ex_ready_i,
    output logic        [ 1:0] fp_hold_o,        // IS slot held (scoreboard, pairing, CSR)
    // Kills: commit redirect (EX, ME, WB and the unit's uncommitted ops), EX redirect (EX)
    input  logic               flush_i,
    input  logic               ex_redirect_i,
    // Debug mode: the FP-unit ops are abstract-command instructions (no records)
    input  logic               dbg_mode_i,
    // EX: the FP-unit uop (request valid when it leaves EX), its integer rs1, the FSW data
    input  logic               fpu_req_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The request reads the FP fields, rd and frs1_en of the uop.
    input  ib_uop_t            fpu_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [31:0] fpu_rs1_i,
    output logic               fpu_ready_o,
    // LSU EX input: the memory uop and its rs2; the store data (the FP register of an FSW)
    /* verilator lint_off UNUSEDSIGNAL */
    input  ib_uop_t            lsu_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [31:0] lsu_rs2_i,
    output logic        [31:0] lsu_rs2_o,
    // ME and WB stages (flush applied), the WB commits and the load result at WB
    input  logic        [ 1:0] me_v_i,
    input  ib_pipe_t    [ 1:0] me_i,
    input  logic        [ 1:0] wb_v_i,
    input  ib_pipe_t    [ 1:0] wb_i,
    input  logic        [ 1:0] commit_i,
    input  logic        [31:0] lsu_wb_result_i,
    // Integer result of the FP-unit op in WB
    output logic        [31:0] wb_fpu_o,
    // CSR file: flags of a response, FP state written (registered pulse)
    output logic        [ 4:0] fflags_o,
    output logic               dirty_o,
    // Retirement records of commit (registered) in, with the FP fields out; completion records
    input  ib_retire_t  [ 1:0] retire_i,
    output ib_retire_t  [ 1:0] retire_o,
    output ib_fp_done_t        fp_done_o,
    // Nothing of the FP unit is outstanding and no FP output is pending (the clock may stop)
    output logic               idle_o
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_core_fp: the configuration has no FPU (HasFpu off): do not instantiate it");
  end

  localparam int unsigned NumFpr = 32;

  ib_uop_t [1:0] ibu;  // the IS uops
  assign ibu[0] = is_i[0].uop;
  assign ibu[1] = is_i[1].uop;

  localparam int unsigned TagW = 4;  // fp_tag: the unit's sequence number
  // Request tag bit that marks an op of an abstract command: it retires without a record, so its
  // response gives no completion record either.
  localparam int unsigned TagDbgBit = TagW;

  /* verilator lint_off UNUSEDSIGNAL */
  // The classifications read only the function unit and frd_en of the uop.
  function automatic logic is_fpu(ib_uop_t u);
    return u.fu == FU_FPU;
  endfunction

  function automatic logic is_flw(ib_uop_t u);
    return (u.fu == FU_LSU) && u.frd_en;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // An FP instruction that changes FP state (FP-unit op or FLW): a CSR access to the FP CSRs
  // waits while one is in flight.
  function automatic logic is_fp_state(ib_uop_t u);
    return is_fpu(u) || is_flw(u);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Shadow of the EX register: FP destinations and FP instructions of the pair in EX (loaded
  // with the pair, cleared by the kills of EX; a conservative copy that only holds IS longer)
  // ---------------------------------------------------------------------------------------------
  logic [1:0]      ex_fdst_q;  // the slot writes FP register ex_rd_q
  logic [1:0][4:0] ex_rd_q;
  logic [1:0]      ex_fp_q;  // the slot is an FP-state instruction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_fdst_q <= '0;
      ex_fp_q   <= '0;
    end else if (flush_i || ex_redirect_i) begin
      ex_fdst_q <= '0;
      ex_fp_q   <= '0;
    end else if (ex_ready_i) begin
      for (int unsigned s = 0; s < 2; s++) begin
        ex_fdst_q[s] <= is_valid_i[s] && ibu[s].frd_en;
        ex_fp_q[s]   <= is_valid_i[s] && is_fp_state(ibu[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_ready_i) begin
      ex_rd_q[0] <= ibu[0].rd;
      ex_rd_q[1] <= ibu[1].rd;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // FP scoreboard: registers with a write outstanding
  // ---------------------------------------------------------------------------------------------
  // busy_q: committed FP-unit ops with an FP destination whose response has not come. Before
  // commit the stages hold them: EX (shadow), ME, WB. An FLW writes at WB with write-through, so
  // only FLWs in EX and ME are pending. Every FP source and FP destination of an IS slot waits
  // while its register is pending, so a register has at most one write outstanding and the two
  // write ports of the register file never meet.
  logic        [NumFpr-1:0] busy_q;
  logic        [NumFpr-1:0] busy_set;
  logic        [NumFpr-1:0] busy_clr;
  logic        [NumFpr-1:0] pend_is;  // pending for the IS slots: not the announced response
  logic                     nxt_valid;  // the unit's response in the next cycle, for nxt_rd
  logic        [       4:0] nxt_rd;

  logic                     rsp_valid;
  ib_fpu_rsp_t              rsp;
  logic                     rsp_fp;  // a response with an FP destination
  logic                     wb_fpu_commit;  // an FP-unit op commits in WB
  logic                     wb_fslot;  // its slot

  // A committed write is not pending for IS when it is the unit's response of the next cycle
  // (its reader issues now and takes the response in EX, forwarded below) or of this cycle (the
  // register file passes the value through to the IS read). A writer that issued in the cycle of
  // such an announcement is in the stages and stays pending.
  logic        [NumFpr-1:0] busy_is;
  always_comb begin
    busy_is = busy_q;
    if (nxt_valid) busy_is[nxt_rd] = 1'b0;
    if (rsp_fp) busy_is[rsp.rd] = 1'b0;
  end

  always_comb begin
    pend_is = busy_is;
    for (int unsigned s = 0; s < 2; s++) begin
      if (ex_fdst_q[s]) begin
        pend_is[ex_rd_q[s]] = 1'b1;
      end
      if (me_v_i[s] && me_i[s].uop.frd_en) begin
        pend_is[me_i[s].uop.rd] = 1'b1;
      end
      if (wb_v_i[s] && wb_i[s].uop.frd_en && is_fpu(wb_i[s].uop)) begin
        pend_is[wb_i[s].uop.rd] = 1'b1;
      end
    end
  end

  always_comb begin
    busy_set = '0;
    busy_clr = '0;
    if (wb_fpu_commit && wb_i[wb_fslot].uop.frd_en) busy_set[wb_i[wb_fslot].uop.rd] = 1'b1;
    if (rsp_fp) busy_clr[rsp.rd] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~busy_clr) | busy_set;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Holds of the IS slots
  // ---------------------------------------------------------------------------------------------
  logic [1:0] sb_hold;
  logic       pair_hold;  // slot 1 may not pair with slot 0
  logic       in_flight;  // an FP-state instruction or an FP-unit op is outstanding
  logic       commit_q;  // commit_i of the unit (WB commit, registered)
  logic       dirty_q;
  logic       fpu_idle;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      sb_hold[s] = (ibu[s].frs1_en && pend_is[ibu[s].rs1])
                || (ibu[s].frs2_en && pend_is[ibu[s].rs2])
                || (ibu[s].frs3_en && pend_is[ibu[s].rs3])
                || (ibu[s].frd_en && pend_is[ibu[s].rd]);
    end
  end

  // Slot 1: one FP-unit op per pair; one FP rs2 read (FSW data or FP-unit operand) per pair; no
  // FP-unit op behind a control transfer or a predicted-taken slot 0 (its drop by a mispredict
  // would come after the unit took it); no FP register read or written that slot 0 writes.
  logic raw_fp01;
  assign raw_fp01 = ibu[0].frd_en
                 && ((ibu[1].frs1_en && (ibu[1].rs1 == ibu[0].rd))
                  || (ibu[1].frs2_en && (ibu[1].rs2 == ibu[0].rd))
                  || (ibu[1].frs3_en && (ibu[1].rs3 == ibu[0].rd))
                  || (ibu[1].frd_en && (ibu[1].rd == ibu[0].rd)));
  assign pair_hold = (is_fpu(
      ibu[0]
  ) && is_fpu(
      ibu[1]
  )) || (ibu[0].frs2_en && ibu[1].frs2_en) || (is_fpu(
      ibu[1]
  ) && ((ibu[0].fu == FU_BR) || ibu[0].bp.pred_taken)) || raw_fp01;

  // A CSR instruction on fflags, frm, fcsr or mstatus (slot 0: it issues alone) waits until no
  // FP instruction is in EX, ME or WB, the unit is idle and the last commit and Dirty pulse
  // have been applied: its read in ME and write in WB then see every older FP result.
  always_comb begin
    in_flight = !fpu_idle || commit_q || dirty_q || (|ex_fp_q);
    for (int unsigned s = 0; s < 2; s++) begin
      in_flight = in_flight || (me_v_i[s] && is_fp_state(me_i[s].uop)) ||
          (wb_v_i[s] && is_fp_state(wb_i[s].uop));
    end
  end

  assign fp_hold_o[0] = sb_hold[0] || (ibu[0].fp_csr && in_flight);
  assign fp_hold_o[1] = sb_hold[1] || pair_hold;

  // ---------------------------------------------------------------------------------------------
  // FP register file: read for the IS pair, registered into EX
  // ---------------------------------------------------------------------------------------------
  // Port 0 rs1 and port 2 rs3 of the FP-unit op (slot 0 first); port 1 rs2 of the FP-unit op
  // or the FSW data (the pairing rule leaves one reader per pair).
  logic [2:0][ 4:0] rf_raddr;
  logic [2:0][31:0] rf_rdata;
  logic [2:0][31:0] fop_q;
  logic [2:0]       fwd_d;  // the port's register is the next cycle's response
  logic [2:0]       fwd_q;  // ... for the pair in its first EX cycle
  logic [2:0][31:0] fop;  // operands of the pair in EX
  logic [1:0]       rf_we;
  logic [1:0][ 4:0] rf_waddr;
  logic [1:0][31:0] rf_wdata;

  assign rf_raddr[0] = ibu[0].frs1_en ? ibu[0].rs1 : ibu[1].rs1;
  assign rf_raddr[1] = ibu[0].frs2_en ? ibu[0].rs2 : ibu[1].rs2;
  assign rf_raddr[2] = ibu[0].frs3_en ? ibu[0].rs3 : ibu[1].rs3;

  ib_fpu_regfile #(
      .Cfg(Cfg)
  ) u_fprf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rf_we),
      .waddr_i(rf_waddr),
      .wdata_i(rf_wdata),
      .raddr_i(rf_raddr),
      .rdata_o(rf_rdata)
  );

  // Datapath: loaded with every pair EX takes (the value of a slot that does not use it is not
  // read); held while EX holds. A port whose register is written by the unit's response in the
  // pair's first EX cycle takes that response (fwd_q): forwarded in that cycle and captured if
  // EX holds.
  always_comb begin
    for (int unsigned k = 0; k < 3; k++) begin
      fwd_d[k] = nxt_valid && (rf_raddr[k] == nxt_rd);
      fop[k]   = fwd_q[k] ? rsp.result : fop_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q <= '0;
    end else if (ex_ready_i) begin
      fwd_q <= fwd_d;
    end else begin
      fwd_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 3; k++) begin
      if (ex_ready_i) begin
        fop_q[k] <= rf_rdata[k];
      end else if (fwd_q[k]) begin
        fop_q[k] <= rsp.result;
      end
    end
  end

  assign lsu_rs2_o = lsu_uop_i.frs2_en ? fop[1] : lsu_rs2_i;

  // ---------------------------------------------------------------------------------------------
  // Request, sequence numbers, commit and flush
  // ---------------------------------------------------------------------------------------------
  // fp_tag: the uncommitted ops hold consecutive numbers from the commit count (cmt_cnt_q, FP-
  // unit ops committed in WB); after a flush numbering restarts there. This is the unit's own
  // sequence number (see the FP unit chapter), so the op in WB carries cmt_cnt_q.
  logic        [TagW-1:0] cmt_cnt_q;
  logic        [TagW-1:0] dsp_cnt_q;
  ib_fpu_req_t            req;
  logic                   req_ready;
  logic                   cpl_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the result, flags and destination kind of a completion are read (integer results).
  ib_fpu_rsp_t            cpl;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    req                = '0;
    req.op             = ib_fpu_op_e'(fpu_uop_i.fpu_op);
    req.rm             = ib_fpu_rm_e'(fpu_uop_i.fpu_rm);
    req.a              = fpu_uop_i.frs1_en ? fop[0] : fpu_rs1_i;
    req.b              = fop[1];
    req.c              = fop[2];
    req.rd             = fpu_uop_i.rd;
    req.tag            = FpuTagW'(dsp_cnt_q);
    req.tag[TagDbgBit] = dbg_mode_i;
  end

  assign wb_fslot      = !(wb_v_i[0] && is_fpu(wb_i[0].uop));
  assign wb_fpu_commit = commit_i[wb_fslot] && is_fpu(wb_i[wb_fslot].uop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmt_cnt_q <= '0;
      dsp_cnt_q <= '0;
      commit_q  <= 1'b0;
    end else begin
      cmt_cnt_q <= cmt_cnt_q + TagW'(wb_fpu_commit);
      commit_q  <= wb_fpu_commit;
      if (flush_i) begin
        dsp_cnt_q <= cmt_cnt_q;
      end else if (fpu_req_i && req_ready) begin
        dsp_cnt_q <= dsp_cnt_q + TagW'(1);
      end
    end
  end

  ib_fpu #(
      .Cfg(Cfg)
  ) u_fpu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(fpu_req_i),
      .req_ready_o(req_ready),
      .req_i      (req),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(1'b1),
      .rsp_o      (rsp),
      .commit_i   (commit_q),
      .flush_i    (flush_i),
      .idle_o     (fpu_idle),
      .cpl_valid_o(cpl_valid),
      .cpl_o      (cpl),
      .nxt_valid_o(nxt_valid),
      .nxt_rd_o   (nxt_rd)
  );

  assign fpu_ready_o = req_ready;

  // ---------------------------------------------------------------------------------------------
  // Integer results: captured at completion for WB
  // ---------------------------------------------------------------------------------------------
  // An op with an integer destination completes two cycles after its request, in its WB cycle
  // at the latest; the next FP-unit op is taken at the earliest in the cycle this one leaves
  // ME, so it completes after this one's WB cycle: one capture register suffices.
  logic        cpl_int;
  logic [31:0] int_res_q;
  logic [ 4:0] int_flags_q;
  logic [ 4:0] wb_int_flags;

  assign cpl_int = cpl_valid && cpl.dst_int;

  always_ff @(posedge clk_i) begin
    if (cpl_int) begin
      int_res_q   <= cpl.result;
      int_flags_q <= cpl.fflags;
    end
  end

  assign wb_fpu_o     = cpl_int ? cpl.result : int_res_q;
  assign wb_int_flags = cpl_int ? cpl.fflags : int_flags_q;

  // ---------------------------------------------------------------------------------------------
  // FP register writes, flags, Dirty
  // ---------------------------------------------------------------------------------------------
  // Port 0: responses with an FP destination. Port 1: FLW at its commit (one memory op per pair).
  logic wb_lslot;
  logic flw_commit;
  assign rsp_fp      = rsp_valid && !rsp.dst_int;
  assign wb_lslot    = !(wb_v_i[0] && (wb_i[0].uop.fu == FU_LSU));
  assign flw_commit  = commit_i[wb_lslot] && is_flw(wb_i[wb_lslot].uop);

  assign rf_we[0]    = rsp_fp;
  assign rf_waddr[0] = rsp.rd;
  assign rf_wdata[0] = rsp.result;
  assign rf_we[1]    = flw_commit;
  assign rf_waddr[1] = wb_i[wb_lslot].uop.rd;
  assign rf_wdata[1] = lsu_wb_result_i;

  // Flags accrue when a response is taken (both destination kinds); FS becomes Dirty one cycle
  // after the commit of an op that writes an FP register (a nonzero flag accrual sets it in the
  // CSR file).
  assign fflags_o    = rsp_valid ? rsp.fflags : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q <= 1'b0;
    end else begin
      dirty_q <= flw_commit || (wb_fpu_commit && wb_i[wb_fslot].uop.frd_en);
    end
  end

  assign dirty_o = dirty_q;

  // ---------------------------------------------------------------------------------------------
  // Retirement fields and completion records
  // ---------------------------------------------------------------------------------------------
  ib_ret_fp_t  [1:0] ret_d;
  ib_ret_fp_t  [1:0] ret_q;
  logic              done_valid_q;
  ib_fp_done_t       done_q;  // datapath: valid with done_valid_q (its valid bit unused)

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic flw;
      logic fpu;
      flw      = commit_i[s] && is_flw(wb_i[s].uop);
      fpu      = commit_i[s] && is_fpu(wb_i[s].uop);
      ret_d[s] = '0;
      if (flw) begin
        ret_d[s].frd_we    = 1'b1;
        ret_d[s].frd       = wb_i[s].uop.rd;
        ret_d[s].frd_wdata = lsu_wb_result_i;
      end
      if (fpu) begin
        ret_d[s].fp_late = wb_i[s].uop.frd_en;
        ret_d[s].fp_tag  = cmt_cnt_q;
        ret_d[s].fflags  = wb_i[s].uop.frd_en ? '0 : wb_int_flags;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_q        <= '0;
      done_valid_q <= 1'b0;
    end else begin
      ret_q        <= ret_d;
      done_valid_q <= rsp_fp && !rsp.tag[TagDbgBit];
    end
  end

  // Datapath: valid with done_valid_q.
  always_ff @(posedge clk_i) begin
    if (rsp_fp) begin
      done_q.valid     <= 1'b1;
      done_q.tag       <= rsp.tag[TagW-1:0];
      done_q.frd       <= rsp.rd;
      done_q.frd_wdata <= rsp.result;
      done_q.fflags    <= rsp.fflags;
    end
  end

  // The FP fields of the registered records, in the records of retired instructions only.
  always_comb begin
    retire_o = retire_i;
    for (int unsigned s = 0; s < 2; s++) begin
      if (retire_i[s].kind == RET_INSN) begin
        retire_o[s].frd_we    = ret_q[s].frd_we;
        retire_o[s].frd       = ret_q[s].frd;
        retire_o[s].frd_wdata = ret_q[s].frd_wdata;
        retire_o[s].fp_late   = ret_q[s].fp_late;
        retire_o[s].fp_tag    = ret_q[s].fp_tag;
        retire_o[s].fflags    = ret_q[s].fflags;
      end
    end
  end
  always_comb begin
    fp_done_o       = done_q;
    fp_done_o.valid = done_valid_q;
  end
  assign idle_o = fpu_idle && !commit_q && !dirty_q && !done_valid_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Bits of the response the core does not read: the upper tag bits (always zero).
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tag;
  assign unused_tag = ^rsp.tag[FpuTagW-1:TagDbgBit+1];
  /* verilator lint_on UNUSEDSIGNAL */
  a_one_fpu_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i[0] && is_fpu(
      wb_i[0].uop
  ) && commit_i[1] && is_fpu(
      wb_i[1].uop
  )))
  else $error("ib_core_fp: two FP-unit ops commit in one cycle");
  a_fwd_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|fwd_q) |-> rsp_fp)
  else $error("ib_core_fp: forwarded FP operand without the announced response");
  a_rsp_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_fp |-> busy_q[rsp.rd])
  else $error("ib_core_fp: response for FP register %0d with no write outstanding", rsp.rd);
  a_set_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_set & busy_q) == '0)
  else $error("ib_core_fp: a second write outstanding on an FP register");
  a_req_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fpu_req_i |-> !flush_i)
  else $error("ib_core_fp: FP-unit request in a flush cycle");
  // An integer result at WB has completed: it is being captured, or was captured and not yet
  // used by a later integer-destination op.
  logic int_vld_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_vld_q <= 1'b0;
    end else if (cpl_int) begin
      int_vld_q <= 1'b1;
    end else if (wb_fpu_commit && !wb_i[wb_fslot].uop.frd_en) begin
      int_vld_q <= 1'b0;
    end
  end
  a_int_result_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_fpu_commit && !wb_i[wb_fslot].uop.frd_en |-> cpl_int || int_vld_q)
  else $error("ib_core_fp: integer result of an FP-unit op not completed at its WB");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {fp_hold_o, fpu_ready_o, commit_q, rsp_valid, busy_q, ret_q[0].fp_late, ret_q[1].fp_late}
  ))
  else $error("ib_core_fp: unknown control signal");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_core_fp
