// ib_l2_dec: decision stage (P3) of an L2 bank pipeline (doc/l2.rst, transactions).
// Function: from the pass, its transaction-table entry and the checked row of its set (P2:
//   corrected tags and states, the way holding the pass's line, the victim candidate), decides
//   the entry's next state, the row to write back, the data access, the response to queue, the
//   MSHR and write-back buffer entries to take, the snoops to send and the control walker's
//   completion. Combinational: no state, no latency.
module ib_l2_dec
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned Ways = Cfg.L2Ways,
    localparam int unsigned TagW = l2_tag_w(Cfg)
) (
    // The pass
    input  logic                               valid_i,       // a pass is in P3 (assertions)
    input  l2_pass_e                           kind_i,
    input  l2_tt_t                             ent_i,         // its entry (entry passes)
    input  logic                               fill_err_i,    // PK_FILL: the read failed
    input  logic          [Ways-1:0][TagW-1:0] tag_i,         // corrected row
    input  l2_state_t     [Ways-1:0]           st_i,
    input  logic          [Ways-1:0]           dbl_i,         // ways with a double error
    input  logic                               sgl_i,         // a way had a single error
    input  logic          [TagW-1:0]           ptag_i,        // tag of the pass's line
    input  logic          [Ways-1:0]           hitv_i,        // ways holding the pass's line
    input  logic                               vc_valid_i,    // a victim candidate exists
    input  logic          [     2:0]           vc_way_i,      // its way
    input  logic                               vict_conf_i,   // its line is in the table
    // Resources
    input  logic                               mshr_avail_i,
    input  logic                               wbb_avail_i,
    input  logic                               wbb_conf_i,    // the buffer holds the line
                                                              // that would be written back
    // Entry
    output l2_tt_t                             ent_o,         // next state of the entry
    // Row write
    output logic                               row_we_o,
    output logic          [Ways-1:0][TagW-1:0] row_tag_o,
    output l2_state_t     [Ways-1:0]           row_st_o,
    // Data access
    output logic                               d_req_o,
    output logic                               d_we_o,
    output logic          [     2:0]           d_way_o,
    output logic                               d_dirty_o,     // the line read is dirty
    // Response, write-back, MSHR
    output logic                               rsp_o,         // queue a response (at P4)
    output coh_rsp_kind_e                      rsp_kind_o,
    output coh_grant_e                         rsp_grant_o,
    output coh_resp_e                          rsp_resp_o,
    output logic                               rel_credit_o,  // a core lookup without one
    output logic                               to_wbb_o,      // the data read goes to the WBB
    output logic                               wbb_alloc_o,
    output logic          [    31:5]           wbb_line_o,
    output logic                               mshr_alloc_o,
    // Control walker and counters
    output logic                               ctl_done_o,    // a maintenance operation ended
    output logic                               hit_o,
    output logic                               miss_o,
    output logic                               back_inval_o,
    output logic                               victim_wb_o
);

  localparam int unsigned IdxW = l2_index_w(Cfg);

  logic                    hit;
  logic      [        2:0] hw;
  l2_state_t               hs;
  logic                    c;  // requesting core
  logic                    o;  // the other core
  logic                    is_ctl;
  logic      [L2Cores-1:0] cbit;
  logic      [L2Cores-1:0] obit;
  logic      [        2:0] vw;
  l2_state_t               vs;
  logic      [       31:5] vline;
  logic      [       31:5] pline;
  logic                    want_miss;  // the lookup missed: allocate
  logic                    need_wb;  // the line leaving or cleaned is dirty

  always_comb begin
    hw = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (hitv_i[w]) hw = 3'(w);
    end
  end

  assign hit    = (hitv_i != '0);
  assign hs     = st_i[hw];
  assign is_ctl = (ent_i.src == L2SrcCtl);
  assign c      = ent_i.src[0];
  assign o      = !c;
  assign cbit   = L2Cores'(1) << c;
  assign obit   = L2Cores'(1) << o;
  assign pline  = ent_i.addr[31:5];
  assign vw     = ent_i.vict_valid ? ent_i.vict_way : vc_way_i;
  assign vs     = st_i[vw];
  assign vline  = {tag_i[vw], pline[5+L2BankW+IdxW-1:5]};

  // The victim's state is read for valid, dirty and presence only.
  logic unused_vs;
  assign unused_vs = ^{vs.pend, vs.uniq};

  // The way's state after a snoop step: snooped cores keep a Shared copy (to Shared, if they
  // had it) or none.
  function automatic l2_state_t after_snoop(l2_state_t s, l2_tt_t e);
    l2_state_t r;
    r = s;
    for (int unsigned k = 0; k < L2Cores; k++) begin
      if (e.snp_mask[k]) r.pres[k] = (e.snp_op == COH_SNP_TO_SHARED) && e.snp_pres[k];
    end
    r.uniq = (e.snp_op == COH_SNP_TO_SHARED) ? 1'b0 : (s.uniq && (r.pres != '0));
    if (e.snp_data) r.dirty = 1'b1;
    return r;
  endfunction

  // Start a snoop step of the entry.
  function automatic l2_tt_t snoop(l2_tt_t e, logic [L2Cores-1:0] who, coh_snp_op_e op);
    l2_tt_t r;
    r          = e;
    r.st       = TT_SNOOP;
    r.snp_op   = op;
    r.snp_mask = who;
    r.snp_send = who;
    r.snp_wait = '0;
    r.snp_pres = '0;
    r.snp_data = 1'b0;
    return r;
  endfunction

  always_comb begin
    ent_o     = ent_i;
    want_miss = 1'b0;
    need_wb   = 1'b0;
    row_we_o  = sgl_i || (dbl_i != '0);
    row_tag_o = tag_i;
    row_st_o  = st_i;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (dbl_i[w]) row_st_o[w] = '0;
    end
    d_req_o      = 1'b0;
    d_we_o       = 1'b0;
    d_way_o      = hw;
    d_dirty_o    = hs.dirty;
    rsp_o        = 1'b0;
    rsp_kind_o   = COH_RSP_DATA;
    rsp_grant_o  = COH_GRANT_SHARED;
    rsp_resp_o   = COH_OKAY;
    rel_credit_o = 1'b0;
    to_wbb_o     = 1'b0;
    wbb_alloc_o  = 1'b0;
    wbb_line_o   = pline;
    mshr_alloc_o = 1'b0;
    ctl_done_o   = 1'b0;
    hit_o        = 1'b0;
    miss_o       = 1'b0;
    back_inval_o = 1'b0;
    victim_wb_o  = 1'b0;

    unique case (kind_i)
      // -------------------------------------------------------------------------------------------
      PK_FILL: begin
        if (fill_err_i) begin
          row_st_o[ent_i.way] = '0;
          ent_o.err           = 1'b1;
        end else begin
          row_st_o[ent_i.way]       = '0;
          row_st_o[ent_i.way].valid = 1'b1;
          row_tag_o[ent_i.way]      = ptag_i;
          d_req_o                   = 1'b1;
          d_we_o                    = 1'b1;
          d_way_o                   = ent_i.way;
        end
        row_we_o        = 1'b1;
        ent_o.st        = TT_READY;
        ent_o.way_valid = 1'b0;
      end
      // -------------------------------------------------------------------------------------------
      PK_SNPINST: begin
        if (hit) begin
          row_st_o[hw] = after_snoop(hs, ent_i);
          row_we_o     = 1'b1;
          if (ent_i.snp_data) begin
            d_req_o = 1'b1;
            d_we_o  = 1'b1;
          end
        end
        ent_o.st       = TT_READY;
        ent_o.retry    = '0;
        ent_o.snp_mask = '0;
        ent_o.snp_data = 1'b0;
      end
      // -------------------------------------------------------------------------------------------
      PK_SCRUB, PK_TAGRD: begin
        // Data write of the scrub (issued by the bank); the tag read only scrubs the row.
      end
      // -------------------------------------------------------------------------------------------
      default: begin  // PK_LOOKUP
        ent_o.st = TT_FREE;
        if (!is_ctl) begin
          rsp_o = 1'b1;
        end
        if (ent_i.err) begin
          // The fill failed: the answer carries SLVERR, and a ReadShared, ReadUnique or
          // CleanUnique still waits for its acknowledge (the L1 sends one after an error answer
          // too, the interface chapter, Transactions): the line's next transaction and its
          // snoops wait for it.
          rsp_kind_o = coh_req_reads(ent_i.op) || (ent_i.op == COH_CLEAN_UNIQUE) ? COH_RSP_DATA :
              COH_RSP_COMP;
          rsp_resp_o = COH_SLVERR;
          if (!is_ctl && coh_req_acked(ent_i.op)) ent_o.st = TT_ACK;
        end else if (is_ctl) begin
          // Maintenance by address.
          if (!hit) begin
            ctl_done_o = 1'b1;
          end else if ((hs.pres != '0) && (ent_i.mop != L2OP_CLEAN)) begin
            ent_o = snoop(ent_i, hs.pres, COH_SNP_TO_INVALID);
          end else if ((hs.pres != '0) && hs.uniq) begin
            ent_o = snoop(ent_i, hs.pres, COH_SNP_TO_SHARED);
          end else begin
            need_wb = hs.dirty && (ent_i.mop != L2OP_INVAL);
            if (need_wb && (!wbb_avail_i || wbb_conf_i)) begin
              ent_o.st    = TT_READY;
              ent_o.retry = 3'd7;
            end else begin
              if (need_wb) begin
                d_req_o     = 1'b1;
                to_wbb_o    = 1'b1;
                wbb_alloc_o = 1'b1;
              end
              if (ent_i.mop == L2OP_CLEAN) row_st_o[hw].dirty = 1'b0;
              else row_st_o[hw] = '0;
              row_we_o   = 1'b1;
              ctl_done_o = 1'b1;
            end
          end
        end else begin
          unique case (ent_i.op)
            COH_READ_SHARED: begin
              if (!hit) want_miss = 1'b1;
              else if (hs.pres[o] && hs.uniq) ent_o = snoop(ent_i, obit, COH_SNP_TO_SHARED);
              else begin
                rsp_grant_o       = hs.pres[o] ? COH_GRANT_SHARED : COH_GRANT_EXCLUSIVE;
                row_st_o[hw].pres = hs.pres | cbit;
                row_st_o[hw].uniq = !hs.pres[o];
                row_we_o          = 1'b1;
                d_req_o           = 1'b1;
                ent_o.st          = TT_ACK;
                hit_o             = 1'b1;
              end
            end
            COH_READ_UNIQUE, COH_CLEAN_UNIQUE: begin
              if (!hit) want_miss = 1'b1;
              else if (hs.pres[o]) ent_o = snoop(ent_i, obit, COH_SNP_TO_INVALID);
              else begin
                rsp_grant_o       = COH_GRANT_EXCLUSIVE;
                row_st_o[hw].pres = cbit;
                row_st_o[hw].uniq = 1'b1;
                row_we_o          = 1'b1;
                ent_o.st          = TT_ACK;
                hit_o             = 1'b1;
                // An upgrade of a copy the core still has is a completion; a lost one gets data.
                if ((ent_i.op == COH_CLEAN_UNIQUE) && hs.pres[c]) rsp_kind_o = COH_RSP_COMP;
                else d_req_o = 1'b1;
              end
            end
            COH_WRITE_BACK: begin
              rsp_kind_o = COH_RSP_COMP;
              if (hit && hs.pres[c] && hs.uniq) begin
                row_st_o[hw].dirty = 1'b1;
                row_we_o           = 1'b1;
                d_req_o            = 1'b1;
                d_we_o             = 1'b1;
              end
            end
            COH_EVICT: begin
              rsp_kind_o = COH_RSP_COMP;
              if (hit && hs.pres[c]) begin
                row_st_o[hw].pres = hs.pres & ~cbit;
                row_st_o[hw].uniq = 1'b0;
                row_we_o          = 1'b1;
              end
            end
            default: begin  // COH_READ_ONCE
              if (!hit) want_miss = 1'b1;
              else if (hs.uniq && (hs.pres != '0)) begin
                ent_o = snoop(ent_i, hs.pres, COH_SNP_TO_SHARED);
              end else begin
                d_req_o = 1'b1;
                hit_o   = 1'b1;
              end
            end
          endcase
          if (ent_o.st == TT_SNOOP) rsp_o = 1'b0;
          if (want_miss) begin
            rsp_o = 1'b0;
            if (!ent_i.vict_valid && (!vc_valid_i || (vs.valid && vict_conf_i))) begin
              ent_o.st    = TT_READY;  // no victim now: retry
              ent_o.retry = 3'd7;
            end else if (vs.valid && (vs.pres != '0)) begin
              // Back-invalidation of the victim in the L1s that hold it.
              ent_o            = snoop(ent_i, vs.pres, COH_SNP_TO_INVALID);
              ent_o.vict_valid = 1'b1;
              ent_o.vict_line  = vline;
              ent_o.vict_way   = vw;
              back_inval_o     = 1'b1;
            end else begin
              need_wb = vs.valid && vs.dirty;
              if (!mshr_avail_i || (need_wb && (!wbb_avail_i || wbb_conf_i))) begin
                ent_o.st    = TT_READY;
                ent_o.retry = 3'd7;
              end else begin
                row_st_o[vw]      = '0;
                row_st_o[vw].pend = 1'b1;
                row_tag_o[vw]     = ptag_i;
                row_we_o          = 1'b1;
                mshr_alloc_o      = 1'b1;
                miss_o            = 1'b1;
                ent_o.st          = TT_MISS;
                ent_o.way         = vw;
                ent_o.way_valid   = 1'b1;
                ent_o.vict_valid  = 1'b0;
                if (need_wb) begin
                  d_req_o     = 1'b1;
                  d_way_o     = vw;
                  d_dirty_o   = 1'b1;
                  to_wbb_o    = 1'b1;
                  wbb_alloc_o = 1'b1;
                  wbb_line_o  = vline;
                  victim_wb_o = 1'b1;
                end
              end
            end
          end
          if (!rsp_o) rel_credit_o = 1'b1;
          // Only reads with OKAY and an upgrade's grant wait for the acknowledge.
          if ((ent_o.st == TT_ACK) && !coh_req_acked(ent_i.op)) ent_o.st = TT_FREE;
        end
      end
    endcase
  end

`ifndef SYNTHESIS
  // Combinational unit: deferred immediate assertions on its outputs.
  always_comb begin
    // Only a pass in P3 is checked: the P3 registers have no reset and hold no pass otherwise.
    if (valid_i && !$isunknown({kind_i, ent_i.st, hitv_i})) begin
      a_snoop_has_target :
      assert final (ent_o.st != TT_SNOOP || kind_i != PK_LOOKUP || ent_o.snp_send != '0)
      else $error("ib_l2_dec: snoop step without a core to snoop");
      a_miss_no_response :
      assert final (!mshr_alloc_o || !rsp_o)
      else $error("ib_l2_dec: a response queued by a lookup that allocates an MSHR");
      a_ctl_no_response :
      assert final (!(kind_i == PK_LOOKUP && is_ctl && rsp_o))
      else $error("ib_l2_dec: a response for the control requester");
      a_ack_only_fills :
      assert final (ent_o.st != TT_ACK || kind_i != PK_LOOKUP || coh_req_acked(ent_i.op))
      else $error("ib_l2_dec: an acknowledge awaited for an operation without one");
      a_one_hit :
      assert final ($onehot0(hitv_i))
      else $error("ib_l2_dec: the line in two ways");
    end
  end
`endif

endmodule : ib_l2_dec
