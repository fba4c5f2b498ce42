// ib_realign: eight-halfword realignment buffer with extraction of up to two instructions.
// Write (end of F2): the halfwords start..last of a live fetch response are appended behind the
// entries that remain after this cycle's extraction. A response that does not fit is not
// written (overflow_o, combinational): the caller drops it and fetches it again.
// Extraction (DE, combinational from registers): slot 0 at position 0, slot 1 right after it;
// compressed when bits [1:0] != 2'b11. An instruction is extracted when complete and the queue
// has room (room_i, from registered state). The entries hold oldest-first at position 0.
// Targets of taken predictions are held in a FIFO of FeTgtEntries beside the buffer (pushed
// with their segment, popped with the instruction that ends on the flagged halfword); the
// caller requests only while tgt_cnt_o plus its outstanding taken segments leaves room.
// Consistency check: an instruction whose first halfword carries a taken prediction while it is
// 32-bit (halves not contiguous), or that is predicted taken without being a control transfer,
// is not extracted; repair_valid_o is asserted in the next cycle (registered) with its pc and
// checkpoint. flush_i empties the buffer and stops extraction and repair detection.
// A double response (wr2_valid_i) writes a second segment, of the following block, behind the
// first one in the same cycle when both fit (wr2_done_o); otherwise the caller writes it later.
// Next-cycle view (nx_*, combinational from this cycle's extraction and write): fill, target
// count, and the lengths and completeness of the first two instructions the buffer will hold,
// for the caller's registered room check of the next cycle's request; one set per response
// case of this cycle (FeRspCases: no write, the first segment, both segments), so that the
// caller selects with the late response valid instead of computing behind it.
module ib_realign
  import ib_isa_pkg::*;
  import ib_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,  // redirect or repair: drop everything
    // Write from F2
    input logic wr_valid_i,  // live response
    input ib_fe_seg_t wr_seg_i,  // its segment descriptor
    input logic [63:0] wr_data_i,  // the 64-bit block
    input logic [3:0] wr_err_i,  // fetch error per halfword
    // Extraction
    input logic [1:0] room_i,  // queue can take this many (0 to 2)
    output logic [1:0] ext_valid_o,  // thermometer
    output ib_finstr_t [1:0] ext_instr_o,
    output logic [2:0] gross_len_o,  // halfwords extracted (before the check)
    output logic [3:0] fill_o,  // halfwords held (registered)
    output logic [2:0] tgt_cnt_o,  // taken predictions held (registered)
    // Next cycle, for each response case r of this cycle (FeRsp*: wr_valid_i and wr2_valid_i
    // taken as low, as high and low, as both high): fill, taken predictions held, halfwords of
    // the first instruction and of the first two, and whether each is complete
    output logic [FeRspCases-1:0][3:0] nx_fill_o,
    output logic [FeRspCases-1:0][2:0] nx_tgt_cnt_o,
    output logic [FeRspCases-1:0][2:0] nx_len0_o,
    output logic [FeRspCases-1:0][2:0] nx_len01_o,
    output logic [FeRspCases-1:0] nx_full0_o,
    output logic [FeRspCases-1:0] nx_full1_o,
    output logic overflow_o,  // the live response does not fit
    // Repair (registered)
    output logic repair_valid_o,
    output ib_fe_repair_t repair_o,
    output ib_rdst_fe_t repair_dst_o,  // repair_valid_o per destination
    // Second segment of a double response (with wr_valid_i): the halfwords 0..last of the
    // following block, appended behind the first segment
    input logic wr2_valid_i,
    input ib_fe_seg_t wr2_seg_i,
    input logic [63:0] wr2_data_i,
    input logic [3:0] wr2_err_i,
    output logic wr2_done_o  // the second segment is written
);

  localparam int unsigned Hw = 8;  // entries
  localparam logic [3:0] HwCount = 4'd8;
  localparam int unsigned GhW = $clog2(Cfg.GshareEntries);  // history bits in use

  ib_fe_hw_t [Hw-1:0] hw_q;
  logic      [   3:0] cnt_q;

  // -----------------------------------------------------------------------------------------
  // Instruction boundaries
  // -----------------------------------------------------------------------------------------
  logic               rvc0;
  logic               rvc1;
  logic      [   2:0] len0;  // halfwords of slot 0
  logic      [   2:0] len1;
  logic      [   2:0] len01;  // halfwords of both
  ib_fe_hw_t          s1_first;  // first halfword of slot 1
  ib_fe_hw_t          s1_second;
  logic               full0;  // slot 0 complete in the buffer
  logic               full1;

  assign rvc0      = (hw_q[0].data[1:0] != 2'b11);
  assign len0      = rvc0 ? 3'd1 : 3'd2;
  assign s1_first  = rvc0 ? hw_q[1] : hw_q[2];
  assign s1_second = rvc0 ? hw_q[2] : hw_q[3];
  assign rvc1      = (s1_first.data[1:0] != 2'b11);
  assign len1      = rvc1 ? 3'd1 : 3'd2;
  assign len01     = len0 + len1;
  assign full0     = ({1'b0, cnt_q} >= {2'b0, len0});
  assign full1     = ({1'b0, cnt_q} >= {2'b0, len01});

  // -----------------------------------------------------------------------------------------
  // Instruction fields and consistency check
  // -----------------------------------------------------------------------------------------
  // Control transfer by its opcode (32-bit: BRANCH, JAL, JALR; compressed: C.J, C.JAL, C.BEQZ,
  // C.BNEZ, C.JR, C.JALR). Bit 12 only tells C.JR from C.JALR, both control transfers.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_cti(logic [15:0] insn, logic rvc);
    /* verilator lint_on UNUSEDSIGNAL */
    logic q1;
    logic q2;
    if (!rvc) begin
      return (insn[6:0] == OPC_BRANCH) || (insn[6:0] == OPC_JAL) || (insn[6:0] == OPC_JALR);
    end
    q1 = (insn[1:0] == 2'b01) && ((insn[15:13] == 3'b001) || (insn[15:13] == 3'b101) ||
                                  (insn[15:13] == 3'b110) || (insn[15:13] == 3'b111));
    q2 = (insn[1:0] == 2'b10) && (insn[15:13] == 3'b100) && (insn[11:7] != 5'd0) &&
         (insn[6:2] == 5'd0);
    return q1 || q2;
  endfunction

  // The prediction fields come from the instruction's last halfword (the target from the
  // target FIFO); the second halfword's pc is the first one's + 2.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ib_finstr_t make_instr(ib_fe_hw_t first, ib_fe_hw_t second, logic rvc);
    /* verilator lint_on UNUSEDSIGNAL */
    ib_finstr_t i;
    i = '0;
    i.pc = {first.pc, 1'b0};
    i.insn = rvc ? {16'h0, first.data} : {second.data, first.data};
    i.is_rvc = rvc;
    i.fetch_err = first.err || (!rvc && second.err);
    i.fetch_err_hi = !first.err && !rvc && second.err;
    i.bp.btb_hit = rvc ? first.pred_end : second.pred_end;
    i.bp.pred_taken  = rvc ? (first.pred_end && first.pred_taken) :
                             (second.pred_end && second.pred_taken);
    i.bp.ghist = rvc ? first.ghist : second.ghist;
    i.bp.ras_ptr = rvc ? first.ras_ptr : second.ras_ptr;
    i.bp.ras_top = rvc ? first.ras_top : second.ras_top;
    return i;
  endfunction

  ib_finstr_t ins0;
  ib_finstr_t ins1;
  logic       split_bad0;  // 32-bit with a taken prediction on its first halfword
  logic       split_bad1;
  logic       bad0;
  logic       bad1;

  // -----------------------------------------------------------------------------------------
  // Target FIFO
  // -----------------------------------------------------------------------------------------
  localparam int unsigned TgtPtrW = $clog2(FeTgtEntries);

  ib_fe_tgt_t tgt_q[FeTgtEntries];
  logic [TgtPtrW-1:0] tgt_head_q;
  logic [2:0] tgt_cnt_q;
  ib_fe_tgt_t tgt0;  // target of the first taken prediction in the buffer
  ib_fe_tgt_t tgt1;  // the second
  ib_fe_tgt_t tgt_s1;  // target of slot 1 (after a taken slot 0: the second)

  assign tgt0 = tgt_q[tgt_head_q];
  assign tgt1 = tgt_q[tgt_head_q+TgtPtrW'(1)];

  always_comb begin
    ins0                = make_instr(hw_q[0], hw_q[1], rvc0);
    ins0.bp.pred_target = {tgt0.target, 1'b0};
  end

  assign tgt_s1 = ins0.bp.pred_taken ? tgt1 : tgt0;

  always_comb begin
    ins1                = make_instr(s1_first, s1_second, rvc1);
    ins1.bp.pred_target = {tgt_s1.target, 1'b0};
  end

  assign split_bad0 = !rvc0 && hw_q[0].pred_end && hw_q[0].pred_taken;
  assign split_bad1 = !rvc1 && s1_first.pred_end && s1_first.pred_taken;
  assign bad0       = split_bad0 || (ins0.bp.pred_taken && !is_cti(ins0.insn[15:0], rvc0));
  assign bad1       = split_bad1 || (ins1.bp.pred_taken && !is_cti(ins1.insn[15:0], rvc1));

  // -----------------------------------------------------------------------------------------
  // Extraction
  // -----------------------------------------------------------------------------------------
  logic       cand0;  // slot 0 would be extracted, before the consistency check
  logic       cand1;
  logic       cand0_nf;  // cand0 and cand1 as if flush_i were low
  logic       cand1_nf;
  logic       ext0;
  logic       ext1;
  logic [2:0] ext_len;  // halfwords removed this cycle
  logic [2:0] gross_len;  // halfwords removed without the consistency check

  // The extraction without the flush (gross_len_o, for the room assertion of the caller): a
  // flush is a restart, which makes room by itself.
  assign cand0_nf       = full0 && (room_i != 2'd0);
  assign cand1_nf       = cand0_nf && full1 && (room_i == 2'd2);
  assign cand0          = !flush_i && cand0_nf;
  assign cand1          = !flush_i && cand1_nf;
  assign ext0           = cand0 && !bad0;
  assign ext1           = ext0 && cand1 && !bad1;

  assign ext_valid_o    = {ext1, ext0};
  assign ext_instr_o[0] = ins0;
  assign ext_instr_o[1] = ins1;

  always_comb begin
    ext_len = 3'd0;
    if (ext1) begin
      ext_len = len01;
    end else if (ext0) begin
      ext_len = len0;
    end
  end

  always_comb begin
    gross_len = 3'd0;
    if (cand1_nf) begin
      gross_len = len01;
    end else if (cand0_nf) begin
      gross_len = len0;
    end
  end

  assign gross_len_o = gross_len;
  assign fill_o      = cnt_q;

  // -----------------------------------------------------------------------------------------
  // Shift and append
  // -----------------------------------------------------------------------------------------
  logic      [   3:0] keep;  // entries that remain, moved to the head
  logic      [   2:0] wr_len;  // halfwords of the segment written
  ib_fe_hw_t [   3:0] wr_hw;  // the segment's halfwords, first at index 0
  ib_fe_hw_t [Hw-1:0] hw_d;
  logic      [   3:0] cnt_d;

  logic               wr_fit;  // the live response fits behind the remaining entries
  logic               wr_en;  // write it

  assign keep   = cnt_q - {1'b0, ext_len};
  assign wr_len = {1'b0, wr_seg_i.last} - {1'b0, wr_seg_i.start} + 3'd1;
  assign wr_fit = ({1'b0, keep} + {2'b0, wr_len}) <= {1'b0, HwCount};
  assign wr_en  = wr_valid_i && !flush_i && wr_fit;

  // Halfword j of a segment is block halfword start + j (the target and way fields are not
  // used here: the target FIFO holds them).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ib_fe_hw_t seg_hw(ib_fe_seg_t seg, logic [63:0] data, logic [3:0] err,
                                       logic [1:0] j);
    ib_fe_hw_t       h;
    logic      [1:0] off;
    off          = seg.start + j;
    h            = '0;
    h.data       = data[16*off+:16];
    h.pc         = {seg.block, off};
    h.err        = err[off];
    h.pred_end   = seg.pred_valid && (off == seg.pred_off);
    h.pred_taken = seg.pred_taken;
    h.ghist      = seg.ghist;
    h.ras_ptr    = seg.ras_ptr;
    h.ras_top    = seg.ras_top;
    // Halfwords after a not-taken prediction follow its history shift.
    if (seg.pred_valid && !seg.pred_taken && (off > seg.pred_off)) begin
      h.ghist          = '0;
      h.ghist[GhW-1:0] = {seg.ghist[GhW-2:0], 1'b0};
    end
    return h;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned j = 0; j < 4; j++) begin
      wr_hw[j] = seg_hw(wr_seg_i, wr_data_i, wr_err_i, 2'(j));
    end
  end

  // Double response: the second segment follows the first one; position j of the two takes
  // halfword j of the first segment or halfword j - wr_len of the second.
  logic               wr2_fit;  // both segments fit behind the remaining entries
  logic               wr2_en;
  logic      [   2:0] wr2_len;
  logic      [   3:0] wr_tot;  // halfwords of both segments
  ib_fe_hw_t [Hw-1:0] dbl_hw;

  assign wr2_len    = {1'b0, wr2_seg_i.last} - {1'b0, wr2_seg_i.start} + 3'd1;
  assign wr_tot     = {1'b0, wr_len} + {1'b0, wr2_len};
  assign wr2_fit    = ({1'b0, keep} + {1'b0, wr_tot}) <= {1'b0, HwCount};
  assign wr2_en     = wr_en && wr2_valid_i && wr2_fit;
  assign wr2_done_o = wr2_en;
  assign overflow_o = wr_valid_i && !flush_i && !wr_fit;

  always_comb begin
    for (int unsigned j = 0; j < Hw; j++) begin
      logic [1:0] k;  // index into the second segment (positions past both segments unused)
      k = 2'(j) - wr_len[1:0];
      if (4'(j) < {1'b0, wr_len}) begin
        dbl_hw[j] = wr_hw[2'(j)];
      end else begin
        dbl_hw[j] = seg_hw(wr2_seg_i, wr2_data_i, wr2_err_i, k);
      end
    end
  end

  // Next contents of entry i and next fill when the segment (en1) or both segments (en2, with
  // en1) are written after this cycle's extraction: the registers' update (wr_en, wr2_en), and
  // the next-cycle view of each response case below.
  function automatic ib_fe_hw_t next_hw(int unsigned i, logic en1, logic en2);
    logic [2:0] src;  // source entry of the shift (used while i < keep, so < 8)
    logic [3:0] wpos;  // index into the written segment
    src  = 3'(i) + ext_len;
    wpos = 4'(i) - keep;
    if (4'(i) < keep) begin
      return hw_q[src];
    end else if (en2 && (wpos < wr_tot)) begin
      return dbl_hw[wpos[2:0]];
    end else if (en1 && ({1'b0, wpos} < {2'b0, wr_len})) begin
      return wr_hw[wpos[1:0]];
    end
    return hw_q[i];
  endfunction

  function automatic logic [3:0] next_cnt(logic en1, logic en2);
    if (flush_i) begin
      return 4'd0;
    end else if (en2) begin
      return keep + wr_tot;
    end else if (en1) begin
      return keep + {1'b0, wr_len};
    end
    return keep;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Hw; i++) begin
      hw_d[i] = next_hw(i, wr_en, wr2_en);
    end
  end

  assign cnt_d = next_cnt(wr_en, wr2_en);

  // Halfword contents: datapath (no reset), written when entries move or arrive.
  always_ff @(posedge clk_i) begin
    if (wr_en || ext_len != 3'd0) begin
      hw_q <= hw_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= 4'd0;
    end else begin
      cnt_q <= cnt_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Repair
  // -----------------------------------------------------------------------------------------
  logic          rep0;
  logic          rep1;
  ib_fe_repair_t rep_d;
  logic          repair_q;
  ib_fe_repair_t repair_data_q;

  assign rep0 = cand0 && bad0;
  assign rep1 = ext0 && cand1 && bad1;

  // The halfword that carried the prediction: the first one of a split 32-bit instruction,
  // otherwise the last one.
  logic [2:0] flag_pos;

  always_comb begin
    if (rep0) begin
      flag_pos = (split_bad0 || rvc0) ? 3'd0 : 3'd1;
      rep_d.pc = hw_q[0].pc;
    end else begin
      flag_pos = (split_bad1 || rvc1) ? len0 : len0 + 3'd1;
      rep_d.pc = s1_first.pc;
    end
    rep_d.flag_pc = hw_q[flag_pos].pc;
    rep_d.way     = rep0 ? tgt0.way : tgt_s1.way;
    rep_d.ghist   = hw_q[flag_pos].ghist;
    rep_d.ras_ptr = hw_q[flag_pos].ras_ptr;
    rep_d.ras_top = hw_q[flag_pos].ras_top;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_q <= 1'b0;
    end else begin
      repair_q <= rep0 || rep1;
    end
  end

  // One copy of the repair flop per destination (fetch, I-cache, ITCM arbitration). The keep
  // attribute stops synthesis from merging the copies back into one flop.
  logic [RdFeN-1:0] repair_dst_q;

  for (genvar d = 0; d < RdFeN; d++) begin : g_repair_dst
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        repair_dst_q[d] <= 1'b0;
      end else begin
        repair_dst_q[d] <= rep0 || rep1;
      end
    end
  end

  assign repair_dst_o = repair_dst_q;

  always_ff @(posedge clk_i) begin
    if (rep0 || rep1) begin
      repair_data_q <= rep_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Target FIFO update
  // -----------------------------------------------------------------------------------------
  logic               tgt_push;
  logic [        1:0] tgt_pop;
  logic [TgtPtrW-1:0] tgt_tail;

  logic               tgt_push1;  // the first segment ends in a taken prediction
  logic               tgt_push2;  // the second one does (then the first does not)

  // A written segment that ends in a taken prediction (its other fields are not looked at).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic seg_taken(ib_fe_seg_t seg, logic en);
    return en && seg.pred_valid && seg.pred_taken;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign tgt_push1 = seg_taken(wr_seg_i, wr_en);
  assign tgt_push2 = seg_taken(wr2_seg_i, wr2_en);
  assign tgt_push  = tgt_push1 || tgt_push2;
  assign tgt_pop   = {1'b0, ext0 && ins0.bp.pred_taken} + {1'b0, ext1 && ins1.bp.pred_taken};
  assign tgt_tail  = tgt_head_q + TgtPtrW'(tgt_cnt_q);

  always_ff @(posedge clk_i) begin
    if (tgt_push) begin
      tgt_q[tgt_tail] <= tgt_push2 ?
      '{target: wr2_seg_i.pred_target, way: wr2_seg_i.pred_way}
      :
      '{target: wr_seg_i.pred_target, way: wr_seg_i.pred_way};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tgt_head_q <= '0;
      tgt_cnt_q  <= 3'd0;
    end else if (flush_i) begin
      tgt_head_q <= '0;
      tgt_cnt_q  <= 3'd0;
    end else begin
      tgt_head_q <= tgt_head_q + TgtPtrW'(tgt_pop);
      tgt_cnt_q  <= tgt_cnt_q + {2'b0, tgt_push} - {1'b0, tgt_pop};
    end
  end

  assign tgt_cnt_o = tgt_cnt_q;

  // -----------------------------------------------------------------------------------------
  // Next-cycle view: the instruction boundaries of hw_d (the next contents) and cnt_d, formed
  // for each response case r with wr_valid_i and wr2_valid_i replaced by the case's values.
  // The response valid of the fetch port arrives late (the I-cache's hit decision): the caller
  // selects the case of this cycle (wr_valid_i, wr2_valid_i under a flush: every case is the
  // one without a write, as en1 and en2 below are low). Only the length bits [1:0] of the
  // first three next entries are formed.
  // -----------------------------------------------------------------------------------------
  for (genvar r = 0; r < FeRspCases; r++) begin : g_nx
    logic            en1;  // wr_en in case r
    logic            en2;  // wr2_en in case r
    logic [2:0][1:0] lo;  // bits [1:0] of hw_d[0..2] in case r
    logic [3:0]      cnt;  // cnt_d in case r
    logic            push;  // tgt_push in case r
    logic            c0;  // compressed first instruction
    logic            c1;
    logic [2:0]      l0;
    logic [2:0]      l01;

    assign en1 = (r != FeRspNone) && !flush_i && wr_fit;
    assign en2 = (r == FeRspTwo) && en1 && wr2_fit;

    // Only the length bits of the entries are looked at.
    /* verilator lint_off UNUSEDSIGNAL */
    always_comb begin
      for (int unsigned i = 0; i < 3; i++) begin
        ib_fe_hw_t h;
        h     = next_hw(i, en1, en2);
        lo[i] = h.data[1:0];
      end
    end
    /* verilator lint_on UNUSEDSIGNAL */

    assign cnt             = next_cnt(en1, en2);
    assign push            = seg_taken(wr_seg_i, en1) || seg_taken(wr2_seg_i, en2);
    assign c0              = (lo[0] != 2'b11);
    assign c1              = c0 ? (lo[1] != 2'b11) : (lo[2] != 2'b11);
    assign l0              = c0 ? 3'd1 : 3'd2;
    assign l01             = l0 + (c1 ? 3'd1 : 3'd2);

    assign nx_fill_o[r]    = cnt;
    assign nx_len0_o[r]    = l0;
    assign nx_len01_o[r]   = l01;
    assign nx_full0_o[r]   = ({1'b0, cnt} >= {2'b0, l0});
    assign nx_full1_o[r]   = ({1'b0, cnt} >= {2'b0, l01});
    assign nx_tgt_cnt_o[r] = flush_i ? 3'd0 : (tgt_cnt_q + {2'b0, push} - {1'b0, tgt_pop});
  end

  assign repair_valid_o = repair_q;
  assign repair_o       = repair_data_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_repair_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_dst_q == {RdFeN{repair_q}});
  a_fill_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q <= HwCount);
  a_fill_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_d <= HwCount);
  a_ext_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_valid_o[1] |-> ext_valid_o[0]);
  a_ext_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   {1'b0, ext_valid_o[1]} + {1'b0, ext_valid_o[0]} <= room_i);
  a_seg_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_i |-> wr_seg_i.start <= wr_seg_i.last);
  a_tgt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tgt_cnt_q) <= FeTgtEntries);
  a_tgt_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tgt_push |-> (32'(tgt_cnt_q) - 32'(tgt_pop) < FeTgtEntries));
  a_tgt_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, tgt_pop} <= tgt_cnt_q);
  a_dbl_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tgt_push1 && tgt_push2));
  a_dbl_start0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr2_en |-> wr2_seg_i.start == 2'd0 && wr_seg_i.last == 2'd3);
  // The next-cycle view of this cycle's case is the next cycle's state.
  logic [1:0] nx_case;
  logic [3:0] sel_fill;
  logic [2:0] sel_tgt_cnt;
  logic [2:0] sel_len0;
  logic [2:0] sel_len01;
  logic       sel_full0;
  logic       sel_full1;
  logic [2:0] nx_len0_chk;
  logic [2:0] nx_len01_chk;
  assign nx_case = wr2_valid_i ? 2'(FeRspTwo) : (wr_valid_i ? 2'(FeRspOne) : 2'(FeRspNone));
  assign sel_fill = nx_fill_o[nx_case];
  assign sel_tgt_cnt = nx_tgt_cnt_o[nx_case];
  assign sel_len0 = nx_len0_o[nx_case];
  assign sel_len01 = nx_len01_o[nx_case];
  assign sel_full0 = nx_full0_o[nx_case];
  assign sel_full1 = nx_full1_o[nx_case];
  assign nx_len0_chk = (hw_d[0].data[1:0] != 2'b11) ? 3'd1 : 3'd2;
  assign nx_len01_chk = nx_len0_chk + ((((nx_len0_chk == 3'd1) ? hw_d[1].data[1:0] :
                                          hw_d[2].data[1:0]) != 2'b11) ? 3'd1 : 3'd2);
  logic [14:0] sel_view;  // the view of this cycle's case
  logic [14:0] cur_view;  // the same fields of this cycle's state
  assign sel_view = {sel_fill, sel_tgt_cnt, sel_len0, sel_full0, sel_full1, sel_len01};
  assign cur_view = {fill_o, tgt_cnt_o, len0, full0, full1, len01};
  a_nx_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> cur_view == $past(sel_view));
  a_nx_case :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sel_fill == cnt_d) && (sel_len0 == nx_len0_chk) && (sel_len01 == nx_len01_chk)
      && (sel_tgt_cnt == (flush_i ? 3'd0 : (tgt_cnt_q + {2'b0, tgt_push} - {1'b0, tgt_pop}))));
  a_no_ext_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> ext_valid_o == 2'b00);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_realign
