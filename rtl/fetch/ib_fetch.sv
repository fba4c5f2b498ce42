// ib_fetch: instruction fetch, F1 and F2, with the realignment buffer, the instruction queue and
// branch prediction (ib_bpu).
// F1: PC select (commit > EX > DE redirect > repair > boot > predicted or sequential PC) from the
// raw registered redirect valids, predictor lookup of the 64-bit block, request on the fetch
// port (valid/gnt; not granted: asked again next cycle). At most two requests outstanding, and
// only with room in the realignment buffer for the response (never back-pressured; the room
// check is made a cycle ahead and registered).
// F2: in-order response (one cycle after the grant from a TCM, later from the I-cache); on a
// redirect or repair imem_flush_o tells the memory side to abandon every request not answered
// by the end of that cycle, and the response of that cycle is dropped; the segment's halfwords
// enter the realignment buffer with error flags per halfword.
// DE: up to two instructions extracted per cycle, shown to decode through the six-entry queue or
// bypassing it when it is empty (fe_valid_o, fe_instr_o, de_take_i). A redirect asserted in
// cycle t (F1) reaches decode in t+2; while one is asserted fe_valid_o is zero and the queue,
// the buffer and F2 are dropped. Double-width fetch: the first request after a restart asks for
// the following block too (imem_dbl_o), looked up too; granted together (imem_dbl_gnt_i), the
// response carries it in imem_rsp_hi_i and both segments reach decode in t+2.
// Combinational from inputs: imem_req_o, imem_itcm_o (targets and valids through the PC select),
// imem_valid_o (fetch_enable_i, redirect valids, registers), imem_dbl_o, imem_flush_o,
// imem_flush_itcm_o (redirect valids), fe_valid_o, fe_instr_o (hidden by a redirect; bypass).
module ib_fetch
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_fetch_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         imem_req_t = ib_pkg::ib_imem_req_t,
    parameter  type         mem_rsp_t  = ib_pkg::ib_mem_rsp_t,
    localparam int unsigned PmpW       = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Static inputs
    input logic [31:0] boot_addr_i,  // first PC after reset
    input logic fetch_enable_i,  // requests only while high
    // Redirects (registered by their producers, one cycle each): the raw valids, one copy per
    // destination (ib_fetch_pkg::Rdst*: fetch, I-cache, ITCM arbitration); priority commit > EX >
    // decode applies here
    input ib_rdst_fe_t commit_redirect_dst_i,
    input ib_redirect_t commit_redirect_i,
    input ib_rdst_fe_t ex_redirect_dst_i,
    input ib_redirect_t ex_redirect_i,
    input ib_rdst_fe_t de_redirect_dst_i,
    input ib_de_redirect_t de_redirect_i,
    // Resolution of a control transfer in EX (registered)
    input logic bp_update_valid_i,
    input ib_bp_update_t bp_update_i,
    // Fetch port
    output logic imem_valid_o,
    output imem_req_t imem_req_o,
    input logic imem_gnt_i,
    input logic imem_rsp_valid_i,
    input mem_rsp_t imem_rsp_i,
    output logic imem_flush_o,  // abandon unanswered requests (I-cache copy)
    output logic imem_flush_itcm_o,  // the same, ITCM arbitration copy
    output logic imem_itcm_o,  // the request's block is in the ITCM (with imem_req_o)
    // To decode
    output logic [1:0] fe_valid_o,  // thermometer
    output ib_finstr_t [1:0] fe_instr_o,  // slot 0 older
    input logic [1:0] de_take_i,  // thermometer, subset of fe_valid_o
    // Performance event
    output logic icache_miss_o,
    // Checkpoint (history, return-stack pointer) of the commit redirect, valid with it
    input logic commit_ckpt_valid_i,
    input ib_bp_info_t commit_ckpt_i,
    // PMP: privilege of the fetch and the decoded entries (checked in F1, applied in F2)
    input ib_priv_e priv_i,
    input ib_pmp_entry_t [PmpW-1:0] pmp_entry_i,
    // Double-width fetch: the request also asks for the following block; granted together with
    // imem_gnt_i, the response then carries that block in imem_rsp_hi_i (imem_hi_valid_i) or,
    // without it, the following block comes as the next response. imem_dbl_use_o (with the
    // request): the following block's segment is used (pushed), so the memory side owes it.
    output logic imem_dbl_o,
    output logic imem_dbl_use_o,
    input logic imem_dbl_gnt_i,
    input mem_rsp_t imem_rsp_hi_i,
    input logic imem_hi_valid_i,
    // PMP result of this cycle's request (with imem_valid_o): no granule of the block executable
    output logic imem_deny_o
);

  localparam logic [1:0] MaxOutstanding = 2'd2;
  localparam logic [3:0] BufHw = 4'd8;  // realignment buffer halfwords
  localparam logic [2:0] Credit = 3'd2;  // halfwords of later extraction counted (see room)

  if (Cfg.IqEntries < 2) begin : g_iq_err
    $error("ib_fetch: Cfg.IqEntries must be at least 2");
  end

  // -----------------------------------------------------------------------------------------
  // Redirects
  // -----------------------------------------------------------------------------------------
  // Any redirect is the OR of the raw registered valids (each producer's fetch copy); their
  // priority applies only in the next-pc selection and the predictor restore. A commit
  // redirect can come with an EX or decode redirect, an EX redirect with a decode redirect:
  // the older one wins there.
  logic          repair_valid;  // registered repair from the realignment buffer
  ib_fe_repair_t repair;
  ib_rdst_fe_t   repair_dst;  // copies of repair_valid per destination
  logic          cm_redir;  // raw valids, fetch copies
  logic          ex_redir;
  logic          de_redir;
  logic          redirect_ext;  // a redirect input is asserted
  logic          restart;  // redirect input or repair: drop buffer, F2 and responses

  assign cm_redir     = commit_redirect_dst_i[RdstFetch];
  assign ex_redir     = ex_redirect_dst_i[RdstFetch];
  assign de_redir     = de_redirect_dst_i[RdstFetch];
  assign redirect_ext = cm_redir || ex_redir || de_redir;
  assign restart      = redirect_ext || repair_valid;

  // -----------------------------------------------------------------------------------------
  // F1: PC select
  // -----------------------------------------------------------------------------------------
  logic       [FeHwPcW-1:0] f1_pc_q;  // next fetch pc[31:1] (prediction, sequential or retry)
  logic       [FeHwPcW-1:0] f1_pc_d;
  logic                     started_q;  // f1_pc_q holds a valid pc
  logic                     suppress_q;  // the block after a repair is not yet granted
  logic                     boot_now;  // first enabled cycle after reset
  logic                     pc_valid;
  logic       [FeHwPcW-1:0] cur_pc;  // pc looked up and requested in this cycle
  logic                     suppress;  // no prediction for this cycle's block
  logic                     fire;  // request granted
  logic                     lk_fire;  // the lookup of this cycle is taken (request granted)
  ib_fe_seg_t               lk_seg;
  ib_fe_seg_t               lk_seg2;  // segment of the next block (double lookup)
  logic                     dbl_req;  // this cycle's request asks for two blocks
  logic                     lk_dbl;  // the lookup's second segment is usable
  logic       [FeHwPcW-1:0] lk_next_pc;

  assign boot_now = !started_q && fetch_enable_i;
  assign pc_valid = started_q || boot_now || redirect_ext;

  // Next-pc selection: registered targets and the registered sequential or predicted pc, the
  // selects raw registered valids. The ITCM region of each candidate is decoded in parallel and
  // selected the same way (imem_itcm_o), so the routing of the request by region starts from
  // the same short selection as the address.
  logic cur_itcm;

  function automatic logic hw_in_itcm(logic [FeHwPcW-1:0] hw_pc);
    return ib_in_tcm({hw_pc, 1'b0}, Cfg.ItcmBase, Cfg.ItcmBytes);
  endfunction

  always_comb begin
    if (cm_redir) begin
      cur_pc   = commit_redirect_i.pc[31:1];
      cur_itcm = hw_in_itcm(commit_redirect_i.pc[31:1]);
    end else if (ex_redir) begin
      cur_pc   = ex_redirect_i.pc[31:1];
      cur_itcm = hw_in_itcm(ex_redirect_i.pc[31:1]);
    end else if (de_redir) begin
      cur_pc   = de_redirect_i.pc[31:1];
      cur_itcm = hw_in_itcm(de_redirect_i.pc[31:1]);
    end else if (repair_valid) begin
      cur_pc   = repair.pc;
      cur_itcm = hw_in_itcm(repair.pc);
    end else if (boot_now) begin
      cur_pc   = boot_addr_i[31:1];
      cur_itcm = hw_in_itcm(boot_addr_i[31:1]);
    end else begin
      cur_pc   = f1_pc_q;
      cur_itcm = hw_in_itcm(f1_pc_q);
    end
  end

  assign imem_itcm_o = cur_itcm;

  assign suppress    = (repair_valid && !redirect_ext) || (suppress_q && !restart);
  assign f1_pc_d     = lk_fire ? lk_next_pc : cur_pc;

  always_ff @(posedge clk_i) begin
    f1_pc_q <= f1_pc_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      suppress_q <= 1'b0;
    end else begin
      started_q  <= pc_valid;
      suppress_q <= suppress && !lk_fire;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Branch prediction
  // -----------------------------------------------------------------------------------------
  logic [ IbGhistW-1:0] ckpt_ghist_q;  // checkpoint of the last instruction decode took
  logic [IbRasPtrW-1:0] ckpt_ras_ptr_q;
  logic [  FeHwPcW-1:0] ckpt_ras_top_q;
  logic                 de_restore;
  logic                 rp_restore;

  assign de_restore = de_redir && !cm_redir && !ex_redir;
  assign rp_restore = repair_valid && !redirect_ext;

  always_ff @(posedge clk_i) begin
    if (de_take_i != 2'b00) begin
      ckpt_ghist_q   <= de_take_i[1] ? fe_instr_o[1].bp.ghist : fe_instr_o[0].bp.ghist;
      ckpt_ras_ptr_q <= de_take_i[1] ? fe_instr_o[1].bp.ras_ptr : fe_instr_o[0].bp.ras_ptr;
      ckpt_ras_top_q <= de_take_i[1] ? fe_instr_o[1].bp.ras_top : fe_instr_o[0].bp.ras_top;
    end
  end

  ib_bpu #(
      .Cfg(Cfg)
  ) u_bpu (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .lk_pc_i               (cur_pc),
      .lk_suppress_i         (suppress),
      .lk_fire_i             (lk_fire),
      .lk_seg_o              (lk_seg),
      .lk_next_pc_o          (lk_next_pc),
      .bp_update_valid_i     (bp_update_valid_i),
      .bp_update_i           (bp_update_i),
      .de_restore_valid_i    (de_restore),
      .de_restore_ghist_i    (ckpt_ghist_q),
      .de_restore_ras_ptr_i  (ckpt_ras_ptr_q),
      .de_restore_ras_top_i  (ckpt_ras_top_q),
      .de_restore_push_i     (de_redirect_i.is_call),
      .de_restore_push_addr_i(de_redirect_i.ret_addr[31:1]),
      .rp_valid_i            (rp_restore),
      .rp_ghist_i            (repair.ghist),
      .rp_ras_ptr_i          (repair.ras_ptr),
      .rp_ras_top_i          (repair.ras_top),
      .cm_redirect_i         (cm_redir),
      .cm_ckpt_valid_i       (commit_ckpt_valid_i),
      .cm_ghist_i            (commit_ckpt_i.ghist),
      .cm_ras_ptr_i          (commit_ckpt_i.ras_ptr),
      .cm_ras_top_i          (commit_ckpt_i.ras_top),
      .inv_valid_i           (repair_valid),
      .inv_pc_i              (repair.flag_pc),
      .inv_way_i             (repair.way),
      .lk_dbl_i              (dbl_req),
      .lk_dbl_gnt_i          (imem_dbl_gnt_i),
      .lk_dbl_o              (lk_dbl),
      .lk_seg2_o             (lk_seg2)
  );

  // -----------------------------------------------------------------------------------------
  // Fetch port: room and outstanding requests
  // -----------------------------------------------------------------------------------------
  logic [1:0] outst_q;  // granted requests without response
  logic [1:0] outst_d;
  logic [3:0] reserved_q;  // halfwords of live outstanding segments
  logic [3:0] reserved_d;
  logic [3:0] res_kept;  // reserved halfwords after this cycle's responses
  logic [1:0] taken_kept;  // out_taken_q after this cycle's responses
  // The same for each response case r of this cycle (FeRspCases)
  logic [FeRspCases-1:0][3:0] kept_r;
  logic [FeRspCases-1:0][1:0] tkept_r;
  logic [2:0] buf_gross;  // halfwords extracted this cycle (before the check; assertion only)
  logic [3:0] buf_fill;
  logic [2:0] buf_tgt_cnt;  // taken predictions held by the buffer (assertion only)
  logic [1:0] out_taken_q;  // live outstanding segments that end in a taken prediction
  logic [1:0] out_taken_d;
  logic room_q;  // the room check of this cycle's request, made in the last cycle
  logic room_d;
  logic room_ok;
  logic outst_ok;
  logic rsp_live;  // response of the request FIFO head

  // Room: fill - extracted + reserved + max_len <= 8 + credit, where max_len is the largest
  // segment of a request from f1_pc_q and extracted is this cycle's extraction (before the
  // consistency check and the flush). The credit counts later extraction: when the queue has
  // two free entries next cycle whatever decode takes, the first two instructions of the buffer
  // and of the older outstanding segments are extracted before the new response is written
  // (older responses come first), which frees the two halfwords of the credit or leaves enough
  // room anyway. Only a repair can stop that extraction, and it drops the response. Without a
  // redirect or boot cur_pc is f1_pc_q; after a redirect or a repair the buffer is dropped; at
  // boot it is empty.
  // The check is made one cycle ahead, on the next-cycle state (fill, reserved halfwords,
  // f1_pc, target count, the buffer's first two instructions and the queue's room), and
  // registered: the request valid is a few gates from registers. The credit's two free
  // entries are counted with the instructions that would be extracted before the consistency
  // check (more than are extracted only before a repair), so the registered check is never
  // looser than the one on this cycle's state; the assertion a_req_room checks the bound.
  // Decode's take of this cycle (de_take_i) arrives late, behind the back end's stall: the
  // queue's next-cycle room and everything behind it are formed for each take count t
  // (FeTakeCases) and the take selects one at the end, as the grant does.
  // This cycle's response (imem_rsp_valid_i, and imem_hi_valid_i for a double one) arrives
  // late too, behind the I-cache's hit decision: everything the response changes (the
  // buffer's next contents, the reserved halfwords and taken segments kept) is formed for each
  // response case r (FeRspCases) and the response selects one before the grant and the take.
  logic [1:0] nx_room[FeTakeCases];  // the queue's room next cycle
  // two queue entries free in the cycle after next, for 0 to 2 instructions extracted next
  logic [2:0] nx_room2[FeTakeCases];
  logic [FeRspCases-1:0][3:0] nx_fill;
  logic [FeRspCases-1:0][2:0] nx_tgt_cnt;
  logic [FeRspCases-1:0][2:0] nx_len0;
  logic [FeRspCases-1:0][2:0] nx_len01;
  logic [FeRspCases-1:0] nx_full0;
  logic [FeRspCases-1:0] nx_full1;
  logic [2:0] room_rc[FeRspCases][FeTakeCases];  // the check per response case, take, grant
  logic [2:0] room_c[FeTakeCases];  // the check for each take count and grant outcome
  logic [FeTakeCases-1:0] room_t;  // the check for each take count
  logic rsp_two;  // a response of this cycle would answer the second entry too (pop2)

  assign room_ok = restart || boot_now || room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= room_d;
    end
  end

  // From registers only: the request valid does not depend on this cycle's response. A restart
  // abandons every outstanding request, so its target is requested with two outstanding too.
  assign outst_ok = restart || (outst_q != MaxOutstanding);

  // Double-width fetch. The first request after a restart also asks for the following block
  // (imem_dbl_o) and the predictor looks up both blocks (double lookup). When the memory side
  // grants both (imem_dbl_gnt_i) and the target's block has no counted BTB hit after the target
  // (lk_dbl: its segment runs to the block end without changing history or return stack), the
  // two segments enter the request FIFO together (the second one marked virt_q) and the next
  // lookup is the block after them: the stream after a restart is one block ahead of a single
  // fetch, and decode gets the halfwords of both blocks one cycle after the request. dbl_req is
  // registered state and the redirect inputs, so the request valid depends on no more logic.
  logic dbl_pend_q;  // the first request after a restart is not granted yet
  logic push2;  // both segments are pushed

  assign dbl_req      = restart || dbl_pend_q;
  assign imem_valid_o = fetch_enable_i && pc_valid && outst_ok && room_ok;
  assign imem_dbl_o   = dbl_req;
  assign fire         = imem_valid_o && imem_gnt_i;
  assign lk_fire      = fire;
  assign push2        = fire && dbl_req && imem_dbl_gnt_i && lk_dbl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbl_pend_q <= 1'b0;
    end else begin
      dbl_pend_q <= dbl_req && !fire;
    end
  end

  // The I-cache answers the following block only when its segment is pushed.
  assign imem_dbl_use_o = lk_dbl;

  always_comb begin
    imem_req_o      = '0;
    imem_req_o.addr = {cur_pc[FeHwPcW-1:2], 3'b000};
    imem_req_o.user = (priv_i == PRIV_U);
  end

  // PMP check of the requested block in F1, one per 4-byte granule (the PMP granularity); the
  // result travels with the request (pmp_deny_q beside the request FIFO) and marks the
  // halfwords of the response in F2. cur_pc comes from registers through the PC select. The
  // second block of a double response is checked in F2 instead, from the block address
  // registered in its FIFO entry (cur_pc's block + 8 is not formed in F1); the privilege cannot
  // have changed since F1: it changes only with a commit redirect, which drops the response.
  logic       [1:0] f1_pmp_deny;  // granule g of this cycle's block is not executable
  logic       [1:0] f2_pmp_deny;  // granule g of the FIFO's second block is not executable
  ib_fe_seg_t       second;  // FIFO entry after the head

  for (genvar g = 0; g < 4; g++) begin : g_pmp
    logic [PmpW-1:0] match;
    logic            allow;

    ib_pmp_match #(
        .Cfg(Cfg)
    ) u_match (
        .entry_i(pmp_entry_i),
        .addr_i ({(g < 2) ? cur_pc[FeHwPcW-1:2] : second.block, 1'(g), 2'b00}),
        .match_o(match)
    );

    ib_pmp_perm #(
        .Cfg(Cfg)
    ) u_perm (
        .entry_i(pmp_entry_i),
        .match_i(match),
        .priv_i (priv_i),
        .acc_i  (PMP_ACC_X),
        .allow_o(allow)
    );

    if (g < 2) begin : g_f1
      assign f1_pmp_deny[g] = !allow;
    end else begin : g_f2
      assign f2_pmp_deny[g-2] = !allow;
    end
  end

  assign imem_deny_o = &f1_pmp_deny;

  // -----------------------------------------------------------------------------------------
  // Request FIFO: segment descriptors of live outstanding requests
  // -----------------------------------------------------------------------------------------
  // An entry is pushed for every granted request; a double-granted restart request with a
  // usable second segment pushes that one too (virt_q: answered by the upper half of the
  // response of the entry before it), into the empty FIFO. That response pops both. Three
  // entries: the two outstanding requests and the second segment of a double one.
  localparam logic [1:0] FifoLast = 2'd2;  // index of the last entry

  ib_fe_seg_t fifo_q[3];
  logic virt_q[3];  // answered by the upper half of the entry before it
  logic [1:0] pmp_deny_q[3];  // PMP result of each live outstanding entry, per granule
  logic [1:0] rptr_q;
  logic [1:0] wptr_q;
  logic [1:0] fcnt_q;  // live entries (0 to 3)
  logic [1:0] rptr_d;
  logic [1:0] wptr_d;
  logic [1:0] fcnt_d;
  logic [1:0] push_ptr;
  logic [1:0] push_ptr2;  // entry of the second segment
  logic [1:0] rptr2;  // entry after the head
  logic pop2;  // the response also answers the second entry
  logic lone;  // a double response without its following block: the second entry stays
  ib_fe_seg_t head;
  logic [3:0] head_len;
  logic [3:0] second_len;
  logic [3:0] seg_len;
  logic [3:0] seg2_len;

  // Next entry of the three-entry ring.
  function automatic logic [1:0] ring_next(logic [1:0] p);
    return (p == FifoLast) ? 2'd0 : p + 2'd1;
  endfunction

  assign rptr2      = ring_next(rptr_q);
  assign head       = fifo_q[rptr_q];
  assign second     = fifo_q[rptr2];
  assign head_len   = {2'b0, head.last} - {2'b0, head.start} + 4'd1;
  assign second_len = {2'b0, second.last} - {2'b0, second.start} + 4'd1;
  assign seg_len    = {2'b0, lk_seg.last} - {2'b0, lk_seg.start} + 4'd1;
  assign seg2_len   = {2'b0, lk_seg2.last} + 4'd1;
  assign push_ptr   = restart ? 2'd0 : wptr_q;
  assign push_ptr2  = ring_next(push_ptr);
  assign pop2       = rsp_live && rsp_two;
  assign lone       = rsp_live && (fcnt_q >= 2'd2) && virt_q[rptr2] && !imem_hi_valid_i;

  always_comb begin
    rptr_d = rptr_q;
    wptr_d = wptr_q;
    fcnt_d = fcnt_q;
    if (restart) begin
      rptr_d = 2'd0;
      wptr_d = 2'd0;
      fcnt_d = 2'd0;
    end else if (pop2) begin
      rptr_d = ring_next(rptr2);
      fcnt_d = fcnt_q - 2'd2;
    end else if (rsp_live) begin
      rptr_d = rptr2;
      fcnt_d = fcnt_q - 2'd1;
    end
    if (push2) begin
      wptr_d = ring_next(push_ptr2);
      fcnt_d = fcnt_d + 2'd2;
    end else if (fire) begin
      wptr_d = push_ptr2;
      fcnt_d = fcnt_d + 2'd1;
    end
  end

  // A restart abandons every request not answered in this cycle (the memory side sends no
  // response for them): only the request of this cycle stays outstanding. The I-cache and the
  // ITCM arbitration each get the OR of their own copies of the redirect valids.
  assign imem_flush_o = commit_redirect_dst_i[RdstIc] || ex_redirect_dst_i[RdstIc] ||
                        de_redirect_dst_i[RdstIc] || repair_dst[RdstIc];
  assign imem_flush_itcm_o = commit_redirect_dst_i[RdstItcm] || ex_redirect_dst_i[RdstItcm] ||
                             de_redirect_dst_i[RdstItcm] || repair_dst[RdstItcm];
  assign rsp_live = imem_rsp_valid_i;
  // A double response without its following block leaves the double request outstanding: the
  // second entry, now the head, is answered by the next response.
  assign outst_d = restart ? {1'b0, fire} :
                   (outst_q + {1'b0, fire} - {1'b0, imem_rsp_valid_i && !lone});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outst_q    <= 2'd0;
      reserved_q <= 4'd0;
    end else begin
      outst_q    <= outst_d;
      reserved_q <= reserved_d;
    end
  end

  // Reserved halfwords and taken segments of the older requests after this cycle's responses:
  // the response case's values (g_room_r below), selected by the response.
  assign res_kept = !rsp_live ? kept_r[FeRspNone] : (rsp_two ? kept_r[FeRspTwo] : kept_r[FeRspOne]);
  assign taken_kept = !rsp_live ? tkept_r[FeRspNone] :
                      (rsp_two ? tkept_r[FeRspTwo] : tkept_r[FeRspOne]);

  always_comb begin
    reserved_d = res_kept;
    if (push2) begin
      reserved_d = res_kept + seg_len + seg2_len;
    end else if (fire) begin
      reserved_d = res_kept + seg_len;
    end
  end

  always_comb begin
    out_taken_d = taken_kept;
    if (fire && lk_seg.pred_taken) begin
      out_taken_d = out_taken_d + 2'd1;
    end
    if (push2 && lk_seg2.pred_taken) begin
      out_taken_d = out_taken_d + 2'd1;
    end
  end

  // Room check of the next cycle's request (see room above). The grant of this cycle (fire,
  // push2) arrives late: the check is formed for each outcome and the grant selects one.
  function automatic logic [4:0] max_len_of(logic [1:0] hw);
    return 5'd4 - {3'b0, hw};
  endfunction

  assign rsp_two = (fcnt_q >= 2'd2) && virt_q[rptr2] && imem_hi_valid_i;

  for (genvar r = 0; r < FeRspCases; r++) begin : g_room_r
    logic [3:0] kept;  // reserved halfwords of the older requests after the case's responses
    logic [1:0] tkept;  // their taken segments (out_taken_q after the responses)
    logic [4:0] base;  // next fill + reserved halfwords of the older segments
    logic [4:0] need[3];  // for no grant, a grant, a double grant of this cycle's request
    logic [3:0] tgt[3];
    logic [1:0] cand[FeTakeCases];  // instructions extracted next cycle (before the check)
    logic [2:0] gross[FeTakeCases];
    logic [4:0] limit[FeTakeCases];  // 8 + next extraction + credit

    always_comb begin
      kept  = reserved_q;
      tkept = out_taken_q;
      if (restart) begin
        kept  = 4'd0;
        tkept = 2'd0;
      end else begin
        if (r != FeRspNone) begin
          kept  = kept - head_len;
          tkept = tkept - {1'b0, head.pred_taken};
        end
        if (r == FeRspTwo) begin
          kept  = kept - second_len;
          tkept = tkept - {1'b0, second.pred_taken};
        end
      end
    end

    assign kept_r[r]  = kept;
    assign tkept_r[r] = tkept;
    assign base       = {1'b0, nx_fill[r]} + {1'b0, kept};
    assign need[0]    = base + max_len_of(cur_pc[1:0]);
    assign need[1]    = base + {1'b0, seg_len} + max_len_of(lk_next_pc[1:0]);
    assign need[2]    = need[1] + {1'b0, seg2_len};
    assign tgt[0]     = {1'b0, nx_tgt_cnt[r]} + {2'b0, tkept};
    assign tgt[1]     = tgt[0] + {3'b0, lk_seg.pred_taken};
    assign tgt[2]     = tgt[1] + {3'b0, lk_seg2.pred_taken};

    for (genvar t = 0; t < FeTakeCases; t++) begin : g_t
      logic room2;
      assign cand[t][0] = nx_full0[r] && (nx_room[t] != 2'd0);
      assign cand[t][1] = cand[t][0] && nx_full1[r] && (nx_room[t] == 2'd2);
      assign gross[t] = cand[t][1] ? nx_len01[r] : (cand[t][0] ? nx_len0[r] : 3'd0);
      assign room2 = cand[t][1] ? nx_room2[t][2] : (cand[t][0] ? nx_room2[t][1] : nx_room2[t][0]);
      assign limit[t] = {1'b0, BufHw} + {2'b0, gross[t]} + (room2 ? {2'b0, Credit} : 5'd0);
      for (genvar c = 0; c < 3; c++) begin : g_c
        assign room_rc[r][t][c] = (tgt[c] < 4'(FeTgtEntries)) && (need[c] <= limit[t]);
      end
    end
  end

  // The response selects first (at most 62 % of the cycle from the I-cache), then the grant,
  // then the take.
  for (genvar t = 0; t < FeTakeCases; t++) begin : g_room_sel
    for (genvar c = 0; c < 3; c++) begin : g_c
      assign room_c[t][c] = !rsp_live ? room_rc[FeRspNone][t][c] :
                            (rsp_two ? room_rc[FeRspTwo][t][c] : room_rc[FeRspOne][t][c]);
    end
  end

  for (genvar t = 0; t < FeTakeCases; t++) begin : g_room_t
    assign room_t[t] = push2 ? room_c[t][2] : (fire ? room_c[t][1] : room_c[t][0]);
  end

  // de_take_i is a thermometer: bit 1 means two taken.
  assign room_d = de_take_i[1] ? room_t[2] : (de_take_i[0] ? room_t[1] : room_t[0]);

  // The second segment's PMP result is computed in F2 (f2_pmp_deny), from its registered block;
  // when its block comes as a response of its own, the result is kept with the entry then.
  always_ff @(posedge clk_i) begin
    if (lone) begin
      pmp_deny_q[rptr2] <= f2_pmp_deny;
    end
    if (fire) begin
      fifo_q[push_ptr]     <= lk_seg;
      virt_q[push_ptr]     <= 1'b0;
      pmp_deny_q[push_ptr] <= f1_pmp_deny;
    end
    if (push2) begin
      fifo_q[push_ptr2]     <= lk_seg2;
      virt_q[push_ptr2]     <= 1'b1;
      pmp_deny_q[push_ptr2] <= 2'b00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rptr_q      <= 2'd0;
      wptr_q      <= 2'd0;
      fcnt_q      <= 2'd0;
      out_taken_q <= 2'd0;
    end else begin
      rptr_q      <= rptr_d;
      wptr_q      <= wptr_d;
      fcnt_q      <= fcnt_d;
      out_taken_q <= out_taken_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // F2: error flags, write into the realignment buffer
  // -----------------------------------------------------------------------------------------
  logic       [3:0] wr_err;
  logic       [3:0] wr2_err;
  logic             wr_valid;
  logic             wr2_valid;
  logic             wr2_done;
  logic       [1:0] iq_room;
  logic       [1:0] ext_valid;
  ib_finstr_t [1:0] ext_instr;

  always_comb begin
    for (int unsigned o = 0; o < 4; o++) begin
      wr_err[o]  = imem_rsp_i.err || imem_rsp_i.uncorr[o/2] || pmp_deny_q[rptr_q][o/2];
      wr2_err[o] = imem_rsp_hi_i.err || imem_rsp_hi_i.uncorr[o/2] || f2_pmp_deny[o/2];
    end
  end

  assign wr_valid  = rsp_live && !restart;
  assign wr2_valid = pop2 && !restart;

  // A live response that does not fit the buffer is not written; that happens only in a cycle
  // that detects a repair (see room), and the repair drops everything in the next cycle.
  logic buf_overflow;

  ib_realign #(
      .Cfg(Cfg)
  ) u_realign (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (restart),
      .wr_valid_i    (wr_valid),
      .wr_seg_i      (head),
      .wr_data_i     (imem_rsp_i.rdata),
      .wr_err_i      (wr_err),
      .room_i        (iq_room),
      .ext_valid_o   (ext_valid),
      .ext_instr_o   (ext_instr),
      .gross_len_o   (buf_gross),
      .tgt_cnt_o     (buf_tgt_cnt),
      .nx_fill_o     (nx_fill),
      .nx_tgt_cnt_o  (nx_tgt_cnt),
      .nx_len0_o     (nx_len0),
      .nx_len01_o    (nx_len01),
      .nx_full0_o    (nx_full0),
      .nx_full1_o    (nx_full1),
      .overflow_o    (buf_overflow),
      .fill_o        (buf_fill),
      .repair_valid_o(repair_valid),
      .repair_o      (repair),
      .repair_dst_o  (repair_dst),
      .wr2_valid_i   (wr2_valid),
      .wr2_seg_i     (second),
      .wr2_data_i    (imem_rsp_hi_i.rdata),
      .wr2_err_i     (wr2_err),
      .wr2_done_o    (wr2_done)
  );

  // -----------------------------------------------------------------------------------------
  // Instruction queue and decode view
  // -----------------------------------------------------------------------------------------
  ib_iq #(
      .Cfg(Cfg)
  ) u_iq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (redirect_ext),
      .ext_valid_i(ext_valid),
      .ext_instr_i(ext_instr),
      .room_o     (iq_room),
      .nx_room_o  (nx_room),
      .nx_room2_o (nx_room2),
      .fe_valid_o (fe_valid_o),
      .fe_instr_o (fe_instr_o),
      .de_take_i  (de_take_i)
  );

  // The I-cache is not built: fetch goes to the ITCM only.
  assign icache_miss_o = 1'b0;

  // Unused: bit 0 of redirect targets and return addresses (halfword aligned), corrected flags.
  logic unused_pc_bits;
  assign unused_pc_bits = ^{commit_redirect_i.pc[0], ex_redirect_i.pc[0], de_redirect_i.pc[0],
                            de_redirect_i.ret_addr[0], boot_addr_i[0], imem_rsp_i.corr,
                            imem_rsp_hi_i.corr};
  // Unused: the prediction fields of the commit checkpoint (only history and pointer restore).
  logic unused_ckpt;
  assign unused_ckpt = ^{commit_ckpt_i.pred_taken, commit_ckpt_i.pred_target,
                         commit_ckpt_i.btb_hit};

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_outst_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outst_q <= MaxOutstanding);
  // The FIFO holds the outstanding requests and at most one second segment behind them.
  a_live_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fcnt_q == outst_q) || (fcnt_q == outst_q + 2'd1));
  a_no_rsp_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) imem_rsp_valid_i |-> (outst_q != 2'd0));
  a_req_outst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fire && !restart |-> (outst_q < MaxOutstanding));
  a_req_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   imem_valid_o && !restart && !boot_now |->
                   ({1'b0, buf_fill} - {2'b0, buf_gross} + {1'b0, reserved_q} +
                    5'd4 - {3'b0, cur_pc[1:0]}) <= ({1'b0, BufHw} + {2'b0, Credit}));
  // Holds at the start of every cycle except a repair cycle (the cycle before it extracted less
  // than the room check assumed; the repair drops buffer and responses).
  a_buf_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !repair_valid |-> ({1'b0, buf_fill} + {1'b0, reserved_q}) <=
                                     ({1'b0, BufHw} + {2'b0, Credit}));
  // Both segments of a double response are written: it is the first response after a restart.
  a_dbl_into_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push2 |-> restart || fcnt_q == 2'd0);
  a_dbl_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr2_valid |-> wr2_done);
  a_overflow_repair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_overflow |=> repair_valid);
  a_tgt_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(buf_tgt_cnt) + 32'(out_taken_q)) <= FeTgtEntries);
  a_fe_valid_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_valid_o[1] |-> fe_valid_o[0]);
  a_take_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!de_take_i[1] || de_take_i[0]) && ((de_take_i & ~fe_valid_o) == 2'b00));
  a_redirect_hides :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_ext |-> fe_valid_o == 2'b00);
  a_mispredict_redirects :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bp_update_valid_i && bp_update_i.mispredict |-> ex_redir || cm_redir);
  // The copies of each redirect valid agree, and the flush copies equal the restart.
  a_redirect_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (commit_redirect_dst_i == {RdFeN{cm_redir}}) &&
                   (ex_redirect_dst_i == {RdFeN{ex_redir}}) &&
                   (de_redirect_dst_i == {RdFeN{de_redir}}) &&
                   (repair_dst == {RdFeN{repair_valid}}));
  a_flush_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (imem_flush_o == restart) && (imem_flush_itcm_o == restart));
  a_itcm_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni) imem_valid_o |-> imem_itcm_o == ib_in_tcm(
      imem_req_o.addr, Cfg.ItcmBase, Cfg.ItcmBytes
  ));
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(imem_valid_o));
  a_fe_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(fe_valid_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fetch
