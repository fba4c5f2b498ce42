// ib_lsu: load-store unit of Ibadan-CPU (EX, ME and WB work of one memory uop per pair).
// Function: EX: address, alignment, region decode, read request of loads on the port of the
//   base register's region. ME: read data or the read again, store-buffer forwarding (byte-wise,
//   youngest entry first; partial overlap waits for the drain), speculative store-buffer entry,
//   device access, AMO and SC sequences (when oldest, store buffer empty), fences. WB: load
//   alignment and extension, exceptions, retirement fields, store commit, LR reservation.
//   Sub-modules: ib_lsu_ex (EX, ME register), ib_lsu_port (data ports), ib_lsu_ld (ME read
//   path), ib_lsu_me_seq (sequencers, reservation), ib_store_buffer (ME), ib_lsu_wb (WB).
// Latency: a TCM load granted in EX has its data in ME the next cycle and its result in WB;
//   stores take one ME cycle; device accesses, AMOs and SC stall ME (see the specification).
// Handshakes: ITCM, DTCM, D-cache and drain ports valid/gnt (TCM responses one cycle after a
//   granted read, D-cache responses in order); device port valid/ready with a later response.
module ib_lsu
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_lsu_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg           = IbCfgDefault,
    parameter  type         tcm_req_t     = ib_pkg::ib_tcm_req_t,
    parameter  type         mem_rsp_t     = ib_pkg::ib_mem_rsp_t,
    parameter  type         dev_req_t     = ib_pkg::ib_dev_req_t,
    parameter  type         dev_rsp_t     = ib_pkg::ib_dev_rsp_t,
    parameter  type         dcs_req_t     = ib_dcache_pkg::dcs_req_t,
    parameter  type         dcs_rsp_t     = ib_dcache_pkg::dcs_rsp_t,
    parameter  type         dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t,
    localparam int unsigned PmpW          = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // EX stage: the memory uop of the pair and its forwarded operands
    input  logic                     ex_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the memory fields of the uop are used here.
    input  ib_uop_t                  ex_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    31:0] ex_rs1_i,
    input  logic          [    31:0] ex_rs2_i,
    input  logic                     ex_adv_i,
    // ME stage
    input  logic                     me_valid_i,
    input  logic                     me_oldest_i,
    output logic                     me_stall_o,
    input  logic                     me_adv_i,
    // WB stage: commit, result and exception of the memory uop
    input  logic                     wb_valid_i,
    input  logic                     wb_commit_i,
    output logic                     wb_exc_o,
    output ib_exc_cause_e            wb_exc_cause_o,
    output logic          [    31:0] wb_exc_tval_o,
    output logic          [    31:0] wb_result_o,
    output logic                     wb_noint_o,
    // WB stage: retirement memory fields
    output logic                     wb_mem_valid_o,
    output logic                     wb_mem_we_o,
    output logic          [    31:0] wb_mem_addr_o,
    output logic          [     3:0] wb_mem_be_o,
    output logic          [    31:0] wb_mem_wdata_o,
    output logic          [    31:0] wb_mem_rdata_o,
    // Flush, reservation clears and store-buffer status
    input  logic                     flush_i,
    input  logic                     resv_clear_i,
    input  logic                     dma_wr_valid_i,
    input  ib_dma_wr_t               dma_wr_i,
    output logic                     sb_empty_o,
    // ITCM data port (loads)
    output logic                     itcm_valid_o,
    output tcm_req_t                 itcm_req_o,
    input  logic                     itcm_gnt_i,
    input  logic                     itcm_rsp_valid_i,
    input  mem_rsp_t                 itcm_rsp_i,
    // DTCM data port (loads, LR, AMO, SC)
    output logic                     dtcm_valid_o,
    output tcm_req_t                 dtcm_req_o,
    input  logic                     dtcm_gnt_i,
    input  logic                     dtcm_rsp_valid_i,
    input  mem_rsp_t                 dtcm_rsp_i,
    // D-cache data port (cacheable loads)
    output logic                     dc_valid_o,
    // The same read without the EX advance (the D-cache reads its arrays ahead on it; implied by
    // dc_valid_o) and its set index and row, from the narrow add of the low address bits
    output logic                     dc_spec_o,
    output dc_row_addr_t             dc_row_addr_o,
    output tcm_req_t                 dc_req_o,
    input  logic                     dc_gnt_i,
    input  logic                     dc_rsp_valid_i,
    input  mem_rsp_t                 dc_rsp_i,
    // Store-buffer drain port
    output logic                     drain_valid_o,
    output tcm_req_t                 drain_req_o,
    input  logic                     drain_gnt_i,
    // Device port
    output logic                     dev_valid_o,
    output dev_req_t                 dev_req_o,
    input  logic                     dev_ready_i,
    input  logic                     dev_rsp_valid_i,
    input  dev_rsp_t                 dev_rsp_i,
    // Performance events
    output logic                     perf_sb_full_o,
    output logic                     perf_dev_wait_o,
    // ME: a device access, AMO or SC has issued its access (no interrupt before it)
    output logic                     me_noint_o,
    // PMP: effective privilege of data accesses (mstatus.MPRV/MPP) and the decoded entries
    input  ib_priv_e                 data_priv_i,
    input  ib_pmp_entry_t [PmpW-1:0] pmp_entry_i,
    // D-cache sequenced port (AMO, SC, cache-block operations, FENCE.I clean)
    output logic                     dcs_valid_o,
    output dcs_req_t                 dcs_req_o,
    input  logic                     dcs_gnt_i,
    input  logic                     dcs_done_i,
    input  dcs_rsp_t                 dcs_rsp_i,
    // A line left the D-cache (reservation clear)
    input  logic                     dc_evict_valid_i,
    input  logic          [    31:0] dc_evict_addr_i,
    input  logic                     dc_evict_set_i,    // only the set is known (tag parity)
    // Every store drained to the D-cache is performed: none waits in the cache or in an MSHR,
    // no posted uncached store awaits its B (FENCE and the D-cache sequences wait for it)
    input  logic                     dc_wr_idle_i,
    // Cache control and privilege: a whole D-cache operation committed (clears a reservation in
    // AXI memory), U-mode and the menvcfg fields that allow cache-block operations there
    input  logic                     dc_op_clear_i,
    input  logic                     priv_user_i,
    input  logic          [     1:0] menvcfg_cbie_i,
    input  logic                     menvcfg_cbcfe_i,
    // D-cache: the read in its lookup stage belongs to a PMP-denied read in ME (no refill, no
    // cache state change: answered with an error at once)
    output logic                     dc_deny_o,
    // D-cache: the read it answers next belongs to the live uop in ME (not flushed, not dropped),
    // and that uop is the oldest (an uncached read of AXI memory may go to the bus)
    output logic                     dc_live_o,
    output logic                     dc_oldest_o,
    // The exception of the uop in WB is a bus error (not a misalignment, map or PMP fault)
    output logic                     wb_bus_err_o,
    // ME: a debug trigger fired on the uop (registered): no access, as for a PMP denial
    input  logic                     me_trig_i,
    // ITCM / DTCM: the data read granted in the last cycle was a held EX load's (dropped if it
    // found an ECC error)
    output logic                     itcm_rd_drop_o,
    output logic                     dtcm_rd_drop_o,
    // ITCM / DTCM: the word of the data port's last granted read was written since (registered)
    input  logic                     itcm_stale_i,
    input  logic                     dtcm_stale_i
);

  // Elaboration checks of the memory map fields (TCM fields are checked in ib_lsu_agu).
  if ((Cfg.LocalBase & ((32'h1 << IbLocalSizeLog2) - 1)) != 0
      || (Cfg.PeriphBase & ((32'h1 << IbPeriphSizeLog2) - 1)) != 0
      || (Cfg.AxiDevBase & ((32'h1 << IbAxiDevSizeLog2) - 1)) != 0
      || (Cfg.AxiMemBase & ((32'h1 << IbAxiMemSizeLog2) - 1)) != 0) begin : g_chk_map
    $error("ib_lsu: region bases must be aligned to their sizes");
  end
  if (Cfg.SbEntries < 1 || Cfg.SbEntries > 8) begin : g_chk_sb
    $error("ib_lsu: SbEntries must be 1 to 8");
  end
  if ($bits(dc_row_addr_t) != ib_dcache_pkg::dc_row_addr_w(Cfg)) begin : g_chk_row_addr
    $error("ib_lsu: dc_row_addr_t must be the D-cache row address of Cfg");
  end

  // The D-cache row address (set index and 64-bit row) is the address from DcRowLsb up.
  localparam int unsigned DcRowLsb = ib_dcache_pkg::DcRowLsb;

  // ---------------------------------------------------------------------------------------------
  // EX stage and ME register (ib_lsu_ex)
  // ---------------------------------------------------------------------------------------------
  dc_row_addr_t        ex_dc_row_addr;  // the EX address's D-cache set and row (narrow add)

  logic         [31:0] ex_addr;
  logic         [31:0] ex_req_addr;  // the same from the request ports' own adder
  ib_region_e          ex_base_region;
  logic                ex_base_itcm;  // the base register in the ITCM window
  logic                ex_base_dtcm;  // ... in the DTCM window
  logic                ex_base_axim;  // ... in the AXI memory window
  logic                ex_read;  // a load or LR without an earlier exception in EX
  logic         [ 3:0] ex_rd_ok;  // ... without the LR's ITCM term, per value of rs1[1:0]
  logic                ex_lr;  // ... an LR
  logic                ex_rd_usable;
  logic                ex_load;
  logic                me_vld_q;
  ib_lsu_me_t          me_q;  // the ME register
  logic                me_pmp_fault;  // denied: no access, the uop completes with an access fault
  logic                me_pmp_deny;  // by PMP

  ib_lsu_ex #(
      .Cfg          (Cfg),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_ex (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ex_valid_i      (ex_valid_i),
      .ex_uop_i        (ex_uop_i),
      .ex_rs1_i        (ex_rs1_i),
      .ex_rs2_i        (ex_rs2_i),
      .ex_adv_i        (ex_adv_i),
      .me_adv_i        (me_adv_i),
      .flush_i         (flush_i),
      .priv_user_i     (priv_user_i),
      .menvcfg_cbie_i  (menvcfg_cbie_i),
      .menvcfg_cbcfe_i (menvcfg_cbcfe_i),
      .data_priv_i     (data_priv_i),
      .pmp_entry_i     (pmp_entry_i),
      .ex_addr_o       (ex_addr),
      .ex_req_addr_o   (ex_req_addr),
      .ex_dc_row_addr_o(ex_dc_row_addr),
      .ex_base_region_o(ex_base_region),
      .ex_base_itcm_o  (ex_base_itcm),
      .ex_base_dtcm_o  (ex_base_dtcm),
      .ex_base_axim_o  (ex_base_axim),
      .ex_read_o       (ex_read),
      .ex_rd_ok_o      (ex_rd_ok),
      .ex_lr_o         (ex_lr),
      .ex_rd_usable_o  (ex_rd_usable),
      .ex_load_o       (ex_load),
      .me_vld_o        (me_vld_q),
      .me_o            (me_q),
      .me_pmp_fault_o  (me_pmp_deny)
  );

  // A debug trigger hit stops the access the same way (commit takes the trigger's action, which
  // has priority over the access fault).
  assign me_pmp_fault = me_pmp_deny || me_trig_i;
  // ---------------------------------------------------------------------------------------------
  // ME results toward WB (declarations; driven below)
  // ---------------------------------------------------------------------------------------------
  logic                         wb_load;
  logic                         me_err;
  ib_exc_cause_e                me_err_cause;
  logic                         me_is_dev_load;
  logic          [        31:0] me_rdata;  // load word, device read data or AMO old word
  logic          [        31:0] me_wdata;  // store data or AMO new word
  logic                         me_exc_all;  // exception from EX or found in ME
  ib_exc_cause_e                me_exc_cause;
  logic                         me_dma_hit;  // a DMA write hit the granule while the uop was in ME
  logic          [ResvTagW-1:0] wb_resv_tag;  // granule of the uop in WB

  // ---------------------------------------------------------------------------------------------
  // ME stage: load data (ib_lsu_ld)
  // ---------------------------------------------------------------------------------------------
  logic                         me_live;
  logic                         me_half;
  logic          [IbTcmBeW-1:0] me_need;
  logic          [IbTcmBeW-1:0] sb_cov;
  logic          [  IbTcmW-1:0] sb_data;
  logic                         me_read;
  logic                         ld_partial;  // the ME load partially overlaps a buffer entry
  logic                         ld_ok_dc;  // the ME load completes if the D-cache answers now
  logic                         ld_ok_nodc;  // ... if it does not
  logic          [        31:0] ld_word;
  logic                         ld_err;
  logic                         me_rd_need;
  logic                         tcm_gnt_mine;
  logic                         dtcm_want;
  logic                         dc_gnt;
  logic                         dc_gnt_mine;
  logic                         dc_gnt_drop;
  logic                         me_leave;
  logic                         dc_next_mine;

  assign me_live = me_vld_q && me_valid_i;
  assign me_half = me_q.addr[HalfBit];
  assign me_need = ib_lsu_lanes64(me_half, me_q.lanes);
  assign me_read = (me_q.kind == LSK_READ);

  // ---------------------------------------------------------------------------------------------
  // ME stage: store buffer signals; sequences and reservation (ib_lsu_me_seq)
  // ---------------------------------------------------------------------------------------------
  logic                 sb_full;
  logic                 sb_empty;
  logic                 sb_push;
  logic                 sb_commit;
  logic                 sb_flush;
  logic                 sb_drain_valid;
  logic [WordAddrW-1:0] sb_drain_addr;
  logic [ IbTcmBeW-1:0] sb_drain_be;
  logic [   IbTcmW-1:0] sb_drain_data;
  logic                 sb_leave;  // the entry granted in the last cycle leaves the buffer now
  logic [WordAddrW-1:0] sb_leave_addr;
  logic [ IbTcmBeW-1:0] sb_leave_be;
  logic                 seq_dtcm_valid;
  logic                 seq_dtcm_we;
  logic                 seq_dtcm_lock;
  logic [ IbTcmBeW-1:0] seq_dtcm_be;
  logic [   IbTcmW-1:0] seq_dtcm_wdata;
  logic                 seq_dtcm_own;
  logic                 me_dc;  // the ME uop's action is a D-cache sequence
  logic                 sq_done;  // the sequence of the ME uop's sequencer is done
  logic                 dq_done;  // ... the D-cache sequencer's
  logic                 sq_busy;  // a sequencer's unflushable state holds ME
  logic [         31:0] sq_rdata;  // device read data or AMO old word
  logic [         31:0] sq_amo_new;  // AMO new word
  logic                 sq_err;
  logic                 sq_sc_fail;
  logic                 sq_performed;
  logic                 sq_noint;
  logic                 sq_dev_wait;
  logic                 sq_wb_dma_hit;  // a DMA write or eviction hit the WB uop's granule
  logic                 resv_set;
  logic                 resv_set_ok;

  ib_lsu_me_seq #(
      .Cfg      (Cfg),
      .mem_rsp_t(mem_rsp_t),
      .dev_rsp_t(dev_rsp_t),
      .dcs_req_t(dcs_req_t),
      .dcs_rsp_t(dcs_rsp_t)
  ) u_me_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .me_vld_i        (me_vld_q),
      .me_i            (me_q),
      .half_i          (me_half),
      .live_i          (me_live),
      .pmp_fault_i     (me_pmp_fault),
      .oldest_i        (me_oldest_i),
      .flush_i         (flush_i),
      .adv_i           (me_adv_i),
      .ex_load_i       (ex_load),
      .sb_empty_i      (sb_empty),
      .dc_wr_idle_i    (dc_wr_idle_i),
      .data_priv_i     (data_priv_i),
      .resv_set_i      (resv_set),
      .resv_set_ok_i   (resv_set_ok),
      .wb_resv_tag_i   (wb_resv_tag),
      .resv_clear_i    (resv_clear_i),
      .dma_wr_valid_i  (dma_wr_valid_i),
      .dma_wr_i        (dma_wr_i),
      .dc_evict_valid_i(dc_evict_valid_i),
      .dc_evict_addr_i (dc_evict_addr_i),
      .dc_evict_set_i  (dc_evict_set_i),
      .dc_op_clear_i   (dc_op_clear_i),
      .seq_dtcm_valid_o(seq_dtcm_valid),
      .seq_dtcm_we_o   (seq_dtcm_we),
      .seq_dtcm_lock_o (seq_dtcm_lock),
      .seq_dtcm_be_o   (seq_dtcm_be),
      .seq_dtcm_wdata_o(seq_dtcm_wdata),
      .seq_dtcm_own_o  (seq_dtcm_own),
      .dtcm_gnt_i      (dtcm_gnt_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_rsp_i      (dtcm_rsp_i),
      .dev_valid_o     (dev_valid_o),
      .dev_ready_i     (dev_ready_i),
      .dev_rsp_valid_i (dev_rsp_valid_i),
      .dev_rsp_i       (dev_rsp_i),
      .dcs_valid_o     (dcs_valid_o),
      .dcs_req_o       (dcs_req_o),
      .dcs_gnt_i       (dcs_gnt_i),
      .dcs_done_i      (dcs_done_i),
      .dcs_rsp_i       (dcs_rsp_i),
      .dc_o            (me_dc),
      .done_o          (sq_done),
      .dq_done_o       (dq_done),
      .busy_o          (sq_busy),
      .rdata_o         (sq_rdata),
      .amo_new_o       (sq_amo_new),
      .err_o           (sq_err),
      .sc_fail_o       (sq_sc_fail),
      .performed_o     (sq_performed),
      .noint_o         (sq_noint),
      .dev_wait_o      (sq_dev_wait),
      .me_dma_hit_o    (me_dma_hit),
      .wb_dma_hit_o    (sq_wb_dma_hit)
  );

  // ---------------------------------------------------------------------------------------------
  // ME stage: completion and stall
  // ---------------------------------------------------------------------------------------------
  logic me_done_other;  // completion of an ME action other than a read (registered terms)
  // A device access, AMO, SC or cache-block operation that PMP or a trigger stops completes in
  // its second ME cycle: the flag is registered, so the PMP check of the ME address (entries
  // and address compares) is not in front of the ME stall and the EX advance.
  logic me_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_fault_q <= 1'b0;
    end else begin
      me_fault_q <= me_live && me_pmp_fault && !me_leave;
    end
  end

  always_comb begin
    unique case (me_q.kind)
      LSK_STORE:                me_done_other = !sb_full;
      LSK_DEV, LSK_AMO, LSK_SC: me_done_other = me_fault_q || sq_done;
      // FENCE and FENCE.I: the store buffer drained and every drained store performed (its line
      // written unique in the D-cache, or its B received)
      LSK_FENCE:                me_done_other = sb_empty && dc_wr_idle_i && (!me_dc || dq_done);
      LSK_DCOP:                 me_done_other = me_fault_q || dq_done;
      default:                  me_done_other = 1'b1;
    endcase
  end

  // The stall of both outcomes of the D-cache answer of this cycle, from registered terms; the
  // answer's valid, late in the cycle (the D-cache's tag compare and the cacheability of the
  // address), selects one as the last gate (ib_late_mux, kept apart in synthesis).
  logic me_stall_dc;  // the stall if the D-cache answers in this cycle
  logic me_stall_nodc;  // ... if it does not

  assign me_stall_dc   = sq_busy || (me_live && !(me_read ? ld_ok_dc : me_done_other));
  assign me_stall_nodc = sq_busy || (me_live && !(me_read ? ld_ok_nodc : me_done_other));

  ib_late_mux u_stall_mux (
      .sel_i(dc_rsp_valid_i),
      .d1_i (me_stall_dc),
      .d0_i (me_stall_nodc),
      .out_o(me_stall_o)
  );
  assign me_noint_o = sq_noint;

  // ---------------------------------------------------------------------------------------------
  // Data ports (ib_lsu_port)
  // ---------------------------------------------------------------------------------------------
  logic dc_room;
  logic me_drain_wait;  // ME waits for the store-buffer drain (no EX TCM read)
  logic kept_cap;  // the TCM answer of this cycle is the held EX load's kept read
  logic kept_dtcm;  // ... on the DTCM port
  logic kept_want;  // the kept answer is the ME load's data (registered)
  logic kept_err;  // the kept answer found an ECC error

  ib_lsu_port #(
      .Cfg      (Cfg),
      .tcm_req_t(tcm_req_t),
      .mem_rsp_t(mem_rsp_t),
      .dev_req_t(dev_req_t)
  ) u_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ex_read_i       (ex_read),
      .ex_lr_i         (ex_lr),
      .ex_addr_i       (ex_addr),
      .ex_req_addr_i   (ex_req_addr),
      .ex_base_region_i(ex_base_region),
      .ex_rd_ok_i      (ex_rd_ok),
      .ex_base_lo_i    (ex_rs1_i[1:0]),
      .ex_base_itcm_i  (ex_base_itcm),
      .ex_base_dtcm_i  (ex_base_dtcm),
      .ex_base_axim_i  (ex_base_axim),
      .ex_rd_usable_i  (ex_rd_usable),
      .ex_adv_i        (ex_adv_i),
      .flush_i         (flush_i),
      .me_vld_i        (me_vld_q),
      .me_valid_i      (me_valid_i),
      .me_i            (me_q),
      .me_rd_need_i    (me_rd_need),
      .ld_partial_i    (ld_partial),
      .dc_room_i       (dc_room),
      .data_priv_user_i(data_priv_i == PRIV_U),
      .sb_full_i       (sb_full),
      .sb_empty_i      (sb_empty),
      .sb_drain_valid_i(sb_drain_valid),
      .sb_drain_addr_i (sb_drain_addr),
      .sb_drain_be_i   (sb_drain_be),
      .sb_drain_data_i (sb_drain_data),
      .sb_leave_i      (sb_leave),
      .sb_leave_addr_i (sb_leave_addr),
      .seq_dtcm_valid_i(seq_dtcm_valid),
      .seq_dtcm_we_i   (seq_dtcm_we),
      .seq_dtcm_lock_i (seq_dtcm_lock),
      .seq_dtcm_be_i   (seq_dtcm_be),
      .seq_dtcm_wdata_i(seq_dtcm_wdata),
      .seq_dtcm_own_i  (seq_dtcm_own),
      .itcm_valid_o    (itcm_valid_o),
      .itcm_req_o      (itcm_req_o),
      .itcm_gnt_i      (itcm_gnt_i),
      .itcm_rsp_valid_i(itcm_rsp_valid_i),
      .itcm_stale_i    (itcm_stale_i),
      .dtcm_valid_o    (dtcm_valid_o),
      .dtcm_req_o      (dtcm_req_o),
      .dtcm_gnt_i      (dtcm_gnt_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_stale_i    (dtcm_stale_i),
      .dc_valid_o      (dc_valid_o),
      .dc_req_o        (dc_req_o),
      .dc_gnt_i        (dc_gnt_i),
      .drain_valid_o   (drain_valid_o),
      .drain_req_o     (drain_req_o),
      .dev_req_o       (dev_req_o),
      .tcm_gnt_mine_o  (tcm_gnt_mine),
      .dtcm_want_o     (dtcm_want),
      .dc_gnt_o        (dc_gnt),
      .dc_gnt_mine_o   (dc_gnt_mine),
      .dc_gnt_drop_o   (dc_gnt_drop),
      .me_drain_wait_o (me_drain_wait),
      .kept_cap_o      (kept_cap),
      .kept_dtcm_o     (kept_dtcm),
      .kept_err_i      (kept_err),
      .kept_want_o     (kept_want),
      .itcm_rd_drop_o  (itcm_rd_drop_o),
      .dtcm_rd_drop_o  (dtcm_rd_drop_o)
  );

  // D-cache read ahead of its valid. The D-cache reads its arrays on dc_spec_o and takes the
  // read into its lookup only on dc_valid_o (ib_lsu_port), whose EX read waits for the EX
  // advance from the stall network. dc_spec_o is that request without the advance: the EX read
  // while this unit's ME does not stall (which the advance needs, ib_ex_stage), or the ME read;
  // so it implies nothing the cache acts on, is implied by dc_valid_o, and differs from it only
  // while EX is held by a stall from outside the LSU (divider, FPU), which ends on its own.
  // dc_row_addr_o is the request's set and row with ib_lsu_port's address select: the ME
  // address while ME reads again (registered terms), else the EX narrow add.
  logic dc_me_own;  // ME owns the D-cache read port (the select of ib_lsu_port)

  assign dc_me_own = me_rd_need && (me_q.region == REGION_AXIMEM);
  // The base register's AXI memory hit (late) enables the EX term in the last gate (in that
  // window ex_read is the selected entry of ex_rd_ok): a table of early entries per value of
  // the base register's two low bits (the misalignment), selected by those bits (kept nets, as
  // in ib_lsu_port).
  (* keep *) logic [3:0] dc_spec_tbl;  // the EX term per value of the base's two low bits

  assign dc_spec_tbl = ex_rd_ok & {4{dc_room && !flush_i && !dc_me_own && !me_stall_o}};

  ib_lsu_late_or u_dc_spec_or (
      .sel_i (ex_base_axim),
      .term_i(dc_spec_tbl[ex_rs1_i[1:0]]),
      .base_i(dc_room && !flush_i && dc_me_own && me_valid_i),
      .out_o (dc_spec_o)
  );
  assign dc_row_addr_o = dc_me_own ? me_q.addr[DcRowLsb+:$bits(dc_row_addr_t)] : ex_dc_row_addr;

  // The D-cache looks a read up in the cycle after its grant, while its uop is in ME (a uop
  // leaves ME only with its answer or by a flush): a PMP-denied read in ME denies the lookup. A
  // read of an older uop that left ME (its answer is dropped) may be denied as well.
  assign dc_deny_o     = me_vld_q && me_read && me_pmp_fault;
  assign me_leave      = me_adv_i || flush_i;
  // A read that no live uop waits for (wrong path, flushed, dropped) takes no error action in the
  // cache and no uncached bus read; a live one reads AXI memory uncached only when oldest, so that
  // no branch can kill it after the bus read.
  assign dc_live_o     = me_live && dc_next_mine;
  assign dc_oldest_o   = dc_live_o && me_oldest_i;

  ib_lsu_ld #(
      .Cfg      (Cfg),
      .mem_rsp_t(mem_rsp_t)
  ) u_ld (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vld_i          (me_vld_q),
      .read_i         (me_read),
      .region_i       (me_q.region),
      .word_i         (me_q.addr[31:WordLsb]),
      .half_i         (me_half),
      .need_i         (me_need),
      .leave_i        (me_leave),
      .sb_cov_i       (sb_cov),
      .sb_data_i      (sb_data),
      .tcm_gnt_i      (tcm_gnt_mine),
      .dtcm_want_i    (dtcm_want),
      .kept_cap_i     (kept_cap),
      .kept_dtcm_i    (kept_dtcm),
      .kept_want_i    (kept_want),
      .kept_err_o     (kept_err),
      .dc_gnt_i       (dc_gnt),
      .dc_gnt_mine_i  (dc_gnt_mine),
      .dc_gnt_drop_i  (dc_gnt_drop),
      .sb_leave_i     (sb_leave),
      .sb_leave_word_i(sb_leave_addr),
      .sb_leave_be_i  (sb_leave_be),
      .itcm_rsp_i     (itcm_rsp_i),
      .dtcm_rsp_i     (dtcm_rsp_i),
      .dc_rsp_valid_i (dc_rsp_valid_i),
      .dc_rsp_i       (dc_rsp_i),
      .ok_dc_o        (ld_ok_dc),
      .ok_nodc_o      (ld_ok_nodc),
      .word_o         (ld_word),
      .err_o          (ld_err),
      .rd_need_o      (me_rd_need),
      .dc_room_o      (dc_room),
      .partial_o      (ld_partial),
      .dc_next_mine_o (dc_next_mine)
  );

  // ---------------------------------------------------------------------------------------------
  // Store buffer
  // ---------------------------------------------------------------------------------------------
  // A store leaving ME enters the buffer unless the speculative entries are freed in this cycle
  // (sb_flush from the WB stage: a flush, or a WB store that does not commit).
  assign sb_push = me_live && (me_q.kind == LSK_STORE) && me_adv_i && !sb_flush && !sb_full
                && !me_pmp_fault;

  ib_store_buffer #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (sb_push),
      .push_addr_i  (me_q.addr[31:WordLsb]),
      .push_be_i    (me_need),
      .push_data_i  ({me_q.wdata, me_q.wdata}),
      .commit_i     (sb_commit),
      .flush_i      (sb_flush),
      .lookup_addr_i(me_q.addr[31:WordLsb]),
      .lookup_cov_o (sb_cov),
      .lookup_data_o(sb_data),
      .drain_valid_o(sb_drain_valid),
      .drain_addr_o (sb_drain_addr),
      .drain_be_o   (sb_drain_be),
      .drain_data_o (sb_drain_data),
      .drain_gnt_i  (drain_gnt_i),
      .leave_o      (sb_leave),
      .leave_addr_o (sb_leave_addr),
      .leave_be_o   (sb_leave_be),
      .full_o       (sb_full),
      .empty_o      (sb_empty)
  );

  assign sb_empty_o     = sb_empty;

  // ---------------------------------------------------------------------------------------------
  // WB stage
  // ---------------------------------------------------------------------------------------------
  assign wb_load        = me_live && me_adv_i && !flush_i;
  assign me_is_dev_load = (me_q.kind == LSK_DEV) && (me_q.op != MEM_STORE);

  // Errors found in ME become access faults; a PMP denial of a load or LR is a load access
  // fault, of a store, SC, AMO or cache-block operation a store/AMO access fault.
  ib_exc_cause_e me_pmp_cause;

  assign me_pmp_cause = (me_q.op == MEM_LOAD || me_q.op == MEM_LR) ? EXC_LOAD_ACCESS
                                                                    : EXC_STORE_ACCESS;

  always_comb begin
    unique case (me_q.kind)
      LSK_READ:         me_err = ld_err;
      LSK_DEV, LSK_AMO: me_err = sq_err;
      // An SC on non-cacheable AXI memory is an exclusive write: its bus error is a fault.
      LSK_SC:           me_err = me_dc && sq_err;
      default:          me_err = 1'b0;
    endcase
    me_err_cause = ((me_q.kind == LSK_READ) || me_is_dev_load) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
  end

  assign me_rdata     = (me_q.kind == LSK_READ) ? ld_word : sq_rdata;
  assign me_wdata     = (me_q.kind == LSK_AMO) ? sq_amo_new : me_q.wdata;
  assign me_exc_all   = me_q.exc || me_pmp_fault || me_err;
  assign me_exc_cause = me_q.exc ? me_q.cause : me_pmp_fault ? me_pmp_cause : me_err_cause;

  // Bus errors of the access (the debug unit tells them from the other access faults).
  logic wb_bus_err_q;

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_bus_err_q <= me_err && !me_q.exc && !me_pmp_fault;
    end
  end

  assign wb_bus_err_o = wb_bus_err_q;

  ib_lsu_wb #(
      .Cfg(Cfg)
  ) u_wb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (wb_load),
      .kind_i        (me_q.kind),
      .op_i          (me_q.op),
      .size_i        (me_q.size),
      .unsigned_i    (me_q.mem_unsigned),
      .addr_i        (me_q.addr),
      .lanes_i       (me_q.lanes),
      .rdata_i       (me_rdata),
      .wdata_i       (me_wdata),
      .exc_i         (me_exc_all),
      .cause_i       (me_exc_cause),
      .sc_fail_i     (sq_sc_fail),
      .performed_i   (sq_performed),
      .sb_push_i     (sb_push),
      .dma_hit_i     (me_dma_hit),
      .flush_i       (flush_i),
      .wb_valid_i    (wb_valid_i),
      .wb_commit_i   (wb_commit_i),
      .wb_exc_o      (wb_exc_o),
      .wb_exc_cause_o(wb_exc_cause_o),
      .wb_exc_tval_o (wb_exc_tval_o),
      .wb_result_o   (wb_result_o),
      .wb_noint_o    (wb_noint_o),
      .wb_mem_valid_o(wb_mem_valid_o),
      .wb_mem_we_o   (wb_mem_we_o),
      .wb_mem_addr_o (wb_mem_addr_o),
      .wb_mem_be_o   (wb_mem_be_o),
      .wb_mem_wdata_o(wb_mem_wdata_o),
      .wb_mem_rdata_o(wb_mem_rdata_o),
      .sb_commit_o   (sb_commit),
      .sb_flush_o    (sb_flush),
      .resv_dma_hit_i(sq_wb_dma_hit),
      .resv_set_o    (resv_set),
      .resv_set_ok_o (resv_set_ok),
      .resv_tag_o    (wb_resv_tag)
  );

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------
  assign perf_sb_full_o  = me_live && (me_q.kind == LSK_STORE) && sb_full;
  assign perf_dev_wait_o = sq_dev_wait;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Core contract: EX and ME do not advance while ME stalls; ME advances when it does not stall.
  // The D-cache's speculative read valid covers its read valid.
  a_dc_spec :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_valid_o |-> dc_spec_o);
  a_dc_spec_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_spec_o == (dc_room && !flush_i
                  && ((ex_read && (ex_base_region == REGION_AXIMEM) && !dc_me_own && !me_stall_o)
                      || (dc_me_own && me_valid_i))));
  a_ex_adv_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_valid_i && ex_adv_i && !flush_i |-> !me_stall_o);
  a_me_adv_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    me_live && me_adv_i && !flush_i |-> !me_stall_o);
  a_me_adv_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    me_live && !me_stall_o && !flush_i |-> me_adv_i);
  // Device request payload stable until ready.
  a_dev_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dev_valid_o && !dev_ready_i |=> dev_valid_o && $stable(
      dev_req_o
  ));
  // No EX TCM read while ME waits for the drain; ME then stalls.
  a_drain_wait_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    me_drain_wait && me_live && !me_pmp_fault && !flush_i |-> me_stall_o);
  // A TCM grants a data port only with its request (the kept-read and response flags of
  // ib_lsu_port and the sequencer's step take the grant without the valid).
  a_itcm_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_gnt_i |-> itcm_valid_o);
  a_dtcm_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtcm_gnt_i |-> dtcm_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu
