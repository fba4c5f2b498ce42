// ib_lsu: load-store unit of Ibadan-CPU (EX, ME and WB work of one memory uop per pair).
// Function: EX: address, alignment, region decode, read request of loads on the port of the
//   base register's region. ME: read data or the read again, store-buffer forwarding (byte-wise,
//   youngest entry first; partial overlap waits for the drain), speculative store-buffer entry,
//   device access, AMO and SC sequences (when oldest, store buffer empty), fences. WB: load
//   alignment and extension, exceptions, retirement fields, store commit, LR reservation.
// Latency: a TCM load granted in EX has its data in ME the next cycle and its result in WB;
//   stores take one ME cycle; device accesses, AMOs and SC stall ME (see the specification).
// Handshakes: ITCM, DTCM, D-cache and drain ports valid/gnt (TCM responses one cycle after a
//   granted read, D-cache responses in order); device port valid/ready with a later response.
module ib_lsu
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     tcm_req_t = ib_pkg::ib_tcm_req_t,
    parameter type     mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    parameter type     dev_req_t = ib_pkg::ib_dev_req_t,
    parameter type     dev_rsp_t = ib_pkg::ib_dev_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // EX stage: the memory uop of the pair and its forwarded operands
    input  logic                 ex_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the memory fields of the uop are used here.
    input  ib_uop_t              ex_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [31:0] ex_rs1_i,
    input  logic          [31:0] ex_rs2_i,
    input  logic                 ex_adv_i,
    // ME stage
    input  logic                 me_valid_i,
    input  logic                 me_oldest_i,
    output logic                 me_stall_o,
    input  logic                 me_adv_i,
    // WB stage: commit, result and exception of the memory uop
    input  logic                 wb_valid_i,
    input  logic                 wb_commit_i,
    output logic                 wb_exc_o,
    output ib_exc_cause_e        wb_exc_cause_o,
    output logic          [31:0] wb_exc_tval_o,
    output logic          [31:0] wb_result_o,
    output logic                 wb_noint_o,
    // WB stage: retirement memory fields
    output logic                 wb_mem_valid_o,
    output logic                 wb_mem_we_o,
    output logic          [31:0] wb_mem_addr_o,
    output logic          [ 3:0] wb_mem_be_o,
    output logic          [31:0] wb_mem_wdata_o,
    output logic          [31:0] wb_mem_rdata_o,
    // Flush, reservation clears and store-buffer status
    input  logic                 flush_i,
    input  logic                 resv_clear_i,
    input  logic                 dma_wr_valid_i,
    input  ib_dma_wr_t           dma_wr_i,
    output logic                 sb_empty_o,
    // ITCM data port (loads)
    output logic                 itcm_valid_o,
    output tcm_req_t             itcm_req_o,
    input  logic                 itcm_gnt_i,
    input  logic                 itcm_rsp_valid_i,
    input  mem_rsp_t             itcm_rsp_i,
    // DTCM data port (loads, LR, AMO, SC)
    output logic                 dtcm_valid_o,
    output tcm_req_t             dtcm_req_o,
    input  logic                 dtcm_gnt_i,
    input  logic                 dtcm_rsp_valid_i,
    input  mem_rsp_t             dtcm_rsp_i,
    // D-cache data port (cacheable loads)
    output logic                 dc_valid_o,
    output tcm_req_t             dc_req_o,
    input  logic                 dc_gnt_i,
    input  logic                 dc_rsp_valid_i,
    input  mem_rsp_t             dc_rsp_i,
    // Store-buffer drain port
    output logic                 drain_valid_o,
    output tcm_req_t             drain_req_o,
    input  logic                 drain_gnt_i,
    // Device port
    output logic                 dev_valid_o,
    output dev_req_t             dev_req_o,
    input  logic                 dev_ready_i,
    input  logic                 dev_rsp_valid_i,
    input  dev_rsp_t             dev_rsp_i,
    // Performance events
    output logic                 perf_sb_full_o,
    output logic                 perf_dev_wait_o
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

  // Outstanding D-cache reads at most.
  localparam logic [1:0] DcMaxOut = 2'd2;

  // ---------------------------------------------------------------------------------------------
  // EX stage
  // ---------------------------------------------------------------------------------------------
  logic          [31:0] ex_addr;
  ib_region_e           ex_base_region;
  ib_region_e           ex_region;
  ib_mem_size_e         ex_size;
  logic          [ 3:0] ex_lanes;
  logic                 ex_agu_exc;
  ib_exc_cause_e        ex_agu_cause;
  ib_lsu_kind_e         ex_agu_kind;
  ib_lsu_kind_e         ex_kind;
  logic                 ex_exc;
  logic                 ex_is_read;
  logic                 ex_go;
  logic                 ex_itcm_req;
  logic                 ex_dtcm_req;
  logic                 ex_dc_req;
  logic                 ex_rd_usable;
  logic                 ex_load;

  ib_lsu_agu #(
      .Cfg(Cfg)
  ) u_agu (
      .op_i         (ex_uop_i.mem_op),
      .size_i       (ex_uop_i.mem_size),
      .imm_i        (ex_uop_i.imm),
      .rs1_i        (ex_rs1_i),
      .addr_o       (ex_addr),
      .base_region_o(ex_base_region),
      .region_o     (ex_region),
      .size_o       (ex_size),
      .lanes_o      (ex_lanes),
      .exc_o        (ex_agu_exc),
      .exc_cause_o  (ex_agu_cause),
      .kind_o       (ex_agu_kind)
  );

  // A uop that carries an exception from fetch or decode does nothing here.
  assign ex_exc  = ex_agu_exc && !ex_uop_i.exc;
  assign ex_kind = ex_uop_i.exc ? LSK_NONE : ex_agu_kind;

  // ME port ownership (below) masks the EX request; ME requests only while ME stalls.
  logic me_own_itcm;
  logic me_own_dtcm;
  logic me_own_dc;
  logic dc_room;

  // Read request in EX on the port of the base region, in the cycle the uop moves to ME.
  assign ex_is_read   = (ex_uop_i.mem_op == MEM_LOAD) || (ex_uop_i.mem_op == MEM_LR);
  assign ex_go        = ex_valid_i && !ex_uop_i.exc && ex_adv_i && !flush_i && ex_is_read;
  assign ex_itcm_req  = ex_go && (ex_base_region == REGION_ITCM) && !me_own_itcm;
  assign ex_dtcm_req  = ex_go && (ex_base_region == REGION_DTCM) && !me_own_dtcm;
  assign ex_dc_req    = ex_go && (ex_base_region == REGION_AXIMEM) && !me_own_dc && dc_room;
  // The read is usable in ME when the address stayed in the base region and has no exception.
  assign ex_rd_usable = (ex_region == ex_base_region) && !ex_exc;

  // The ME register is loaded when EX advances with a valid memory uop.
  assign ex_load      = ex_valid_i && ex_adv_i && !flush_i;

  // ---------------------------------------------------------------------------------------------
  // ME register
  // ---------------------------------------------------------------------------------------------
  logic                 me_vld_q;
  ib_lsu_kind_e         me_kind_q;
  ib_mem_op_e           me_op_q;
  ib_mem_size_e         me_size_q;
  logic                 me_unsigned_q;
  ib_amo_op_e           me_amo_op_q;
  logic          [31:0] me_addr_q;
  logic          [ 3:0] me_lanes_q;
  logic          [31:0] me_wdata_q;
  ib_region_e           me_region_q;
  logic                 me_exc_q;
  ib_exc_cause_e        me_cause_q;
  logic                 me_tcm_want_q;  // the TCM response of this cycle is the ME load's data
  logic                 me_dc_q;  // the ME load has a D-cache read outstanding
  logic                 me_dc_stale_q;  // an overlapping entry drained since that read's grant
  logic                 me_dma_hit_q;  // a DMA write hit the ME uop's granule (LR)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_vld_q <= 1'b0;
    end else if (flush_i) begin
      me_vld_q <= 1'b0;
    end else if (ex_adv_i) begin
      me_vld_q <= ex_valid_i;
    end else if (me_adv_i) begin
      me_vld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_load) begin
      me_kind_q     <= ex_kind;
      me_op_q       <= ex_uop_i.mem_op;
      me_size_q     <= ex_size;
      me_unsigned_q <= ex_uop_i.mem_unsigned;
      me_amo_op_q   <= ex_uop_i.amo_op;
      me_addr_q     <= ex_addr;
      me_lanes_q    <= ex_lanes;
      me_wdata_q    <= ib_lsu_replicate(ex_size, ex_rs2_i);
      me_region_q   <= ex_region;
      me_exc_q      <= ex_exc;
      me_cause_q    <= ex_agu_cause;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // WB register (declarations; loaded below)
  // ---------------------------------------------------------------------------------------------
  logic                 wb_vld_q;
  logic                 wb_sb_q;  // the WB store owns the youngest speculative entry
  logic                 wb_load;
  logic                 me_err;
  ib_exc_cause_e        me_err_cause;
  logic                 me_is_dev_load;
  ib_mem_op_e           wb_op_q;
  ib_mem_size_e         wb_size_q;
  logic                 wb_unsigned_q;
  logic          [31:0] wb_addr_q;
  logic          [ 3:0] wb_lanes_q;
  logic          [31:0] wb_rdata_q;
  logic          [31:0] wb_wdata_q;
  logic                 wb_exc_q;
  ib_exc_cause_e        wb_cause_q;
  logic                 wb_memv_q;  // a memory access is reported (without exception)
  logic                 wb_we_q;  // it writes
  logic                 wb_rd_q;  // it returns read data
  logic                 wb_noint_q;
  logic                 wb_sc_fail_q;
  logic                 wb_dma_hit_q;
  logic          [31:0] wb_aligned;

  // ---------------------------------------------------------------------------------------------
  // ME stage: load data
  // ---------------------------------------------------------------------------------------------
  logic                 me_live;
  logic                 me_half;
  logic          [ 7:0] me_need;
  logic          [ 7:0] sb_cov;
  logic          [63:0] sb_data;
  logic                 fwd_full;
  logic                 overlap;
  logic          [31:0] fwd_word;
  logic                 dc_rsp_mine;
  logic                 rsp_usable;
  /* verilator lint_off UNUSEDSIGNAL */
  // The corrected-error flags are not needed by the load (the TCM reports the event itself).
  mem_rsp_t             ld_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [31:0] mem_word;
  logic                 mem_err;
  logic                 ld_ok;
  logic          [31:0] ld_word;
  logic                 ld_err;
  logic                 me_rd_need;
  logic                 me_rd_itcm;
  logic                 me_rd_dtcm;
  logic                 me_rd_dc;
  logic          [ 1:0] dc_out_q;
  logic          [ 1:0] dc_drop_q;

  assign me_live = me_vld_q && me_valid_i;
  assign me_half = me_addr_q[2];
  assign me_need = ib_lsu_lanes64(me_half, me_lanes_q);

  // Forwarding: full coverage, partial overlap or none (registered address against entries).
  assign fwd_full = &(sb_cov | ~me_need);
  assign overlap = |(sb_cov & me_need);
  assign fwd_word = me_half ? sb_data[63:32] : sb_data[31:0];

  // Memory data of this cycle for the ME load.
  assign dc_rsp_mine = dc_rsp_valid_i && (dc_drop_q == 2'd0) && me_dc_q;
  assign rsp_usable  = (me_region_q == REGION_AXIMEM) ? (dc_rsp_mine && !me_dc_stale_q)
                                                      : me_tcm_want_q;

  always_comb begin
    unique case (me_region_q)
      REGION_ITCM: ld_rsp = itcm_rsp_i;
      REGION_DTCM: ld_rsp = dtcm_rsp_i;
      default:     ld_rsp = dc_rsp_i;
    endcase
  end

  assign mem_word = me_half ? ld_rsp.rdata[63:32] : ld_rsp.rdata[31:0];
  assign mem_err = ld_rsp.uncorr[me_half] || ld_rsp.err;

  assign ld_ok = fwd_full || (rsp_usable && !overlap);
  assign ld_word = fwd_full ? fwd_word : mem_word;
  assign ld_err = !fwd_full && mem_err;

  // Read again from ME: no overlap, nothing outstanding for this uop (registered terms only).
  assign me_rd_need = me_vld_q && (me_kind_q == LSK_READ) && !overlap && !me_tcm_want_q && !me_dc_q;

  // ---------------------------------------------------------------------------------------------
  // ME stage: sequencer (device, AMO, SC) and reservation
  // ---------------------------------------------------------------------------------------------
  logic                 sb_full;
  logic                 sb_empty;
  logic                 sb_push;
  logic                 sb_commit;
  logic                 sb_flush;
  logic                 sb_drain_valid;
  logic [WordAddrW-1:0] sb_drain_addr;
  logic [          7:0] sb_drain_be;
  logic [         63:0] sb_drain_data;
  logic                 seq_dtcm_valid;
  logic                 seq_dtcm_we;
  logic                 seq_dtcm_lock;
  logic [          7:0] seq_dtcm_be;
  logic [         63:0] seq_dtcm_wdata;
  logic                 seq_dtcm_own;
  logic                 seq_done;
  logic                 seq_busy;
  logic [         31:0] seq_rdata;
  logic [         31:0] seq_amo_new;
  logic                 seq_err;
  logic                 seq_sc_fail;
  logic                 seq_performed;
  logic                 seq_sc_clear;
  logic                 seq_dev_wait;
  logic                 resv_sc_ok;
  logic                 resv_set;
  logic                 resv_set_ok;
  logic                 resv_me_dma_hit;
  logic                 resv_wb_dma_hit;
  logic                 resv_valid;

  ib_lsu_seq u_seq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .live_i          (me_live),
      .kind_i          (me_kind_q),
      .oldest_i        (me_oldest_i),
      .sb_empty_i      (sb_empty),
      .flush_i         (flush_i),
      .adv_i           (me_adv_i),
      .half_i          (me_half),
      .amo_op_i        (me_amo_op_q),
      .src_i           (me_wdata_q),
      .sc_ok_i         (resv_sc_ok),
      .dtcm_valid_o    (seq_dtcm_valid),
      .dtcm_we_o       (seq_dtcm_we),
      .dtcm_lock_o     (seq_dtcm_lock),
      .dtcm_be_o       (seq_dtcm_be),
      .dtcm_wdata_o    (seq_dtcm_wdata),
      .dtcm_gnt_i      (dtcm_gnt_i),
      .dtcm_rsp_valid_i(dtcm_rsp_valid_i),
      .dtcm_rdata_i    (dtcm_rsp_i.rdata),
      .dtcm_uncorr_i   (dtcm_rsp_i.uncorr),
      .dtcm_own_o      (seq_dtcm_own),
      .dev_valid_o     (dev_valid_o),
      .dev_ready_i     (dev_ready_i),
      .dev_rsp_valid_i (dev_rsp_valid_i),
      .dev_rdata_i     (dev_rsp_i.rdata),
      .dev_err_i       (dev_rsp_i.err),
      .done_o          (seq_done),
      .busy_o          (seq_busy),
      .rdata_o         (seq_rdata),
      .amo_new_o       (seq_amo_new),
      .err_o           (seq_err),
      .sc_fail_o       (seq_sc_fail),
      .performed_o     (seq_performed),
      .sc_clear_o      (seq_sc_clear),
      .dev_wait_o      (seq_dev_wait)
  );

  ib_lsu_resv u_resv (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .set_i         (resv_set),
      .set_ok_i      (resv_set_ok),
      .set_tag_i     (wb_addr_q[31-:ResvTagW]),
      .sc_clear_i    (seq_sc_clear),
      .trap_clear_i  (resv_clear_i),
      .dma_wr_valid_i(dma_wr_valid_i),
      .dma_tag_i     (dma_wr_i.addr[31-:ResvTagW]),
      .sc_tag_i      (me_addr_q[31-:ResvTagW]),
      .sc_ok_o       (resv_sc_ok),
      .me_tag_i      (me_addr_q[31-:ResvTagW]),
      .me_dma_hit_o  (resv_me_dma_hit),
      .wb_tag_i      (wb_addr_q[31-:ResvTagW]),
      .wb_dma_hit_o  (resv_wb_dma_hit),
      .valid_o       (resv_valid)
  );

  // DMA writes into the granule of the uop in ME (used by LR).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_dma_hit_q <= 1'b0;
    end else if (ex_load) begin
      me_dma_hit_q <= 1'b0;
    end else if (me_vld_q && resv_me_dma_hit) begin
      me_dma_hit_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ME stage: completion and stall
  // ---------------------------------------------------------------------------------------------
  logic me_done;

  always_comb begin
    unique case (me_kind_q)
      LSK_READ:                 me_done = ld_ok;
      LSK_STORE:                me_done = !sb_full;
      LSK_DEV, LSK_AMO, LSK_SC: me_done = seq_done;
      LSK_FENCE:                me_done = sb_empty;
      default:                  me_done = 1'b1;
    endcase
  end

  assign me_stall_o = seq_busy || (me_live && !me_done);

  // ---------------------------------------------------------------------------------------------
  // Data ports
  // ---------------------------------------------------------------------------------------------
  // ME owns a port while it reads again or runs a DTCM sequence (registered terms only: these
  // select the address multiplexers in front of the RAM address).
  assign me_own_itcm = me_rd_need && (me_region_q == REGION_ITCM);
  assign me_own_dtcm = (me_rd_need && (me_region_q == REGION_DTCM)) || seq_dtcm_own
                    || (me_vld_q && (me_kind_q == LSK_AMO || me_kind_q == LSK_SC));
  assign me_own_dc = me_rd_need && (me_region_q == REGION_AXIMEM);
  assign dc_room = dc_out_q < DcMaxOut;

  assign me_rd_itcm = me_own_itcm && me_valid_i && !flush_i;
  assign me_rd_dtcm = me_rd_need && (me_region_q == REGION_DTCM) && me_valid_i && !flush_i;
  assign me_rd_dc = me_own_dc && me_valid_i && !flush_i && dc_room;

  always_comb begin
    itcm_valid_o    = ex_itcm_req || me_rd_itcm;
    itcm_req_o      = '0;
    itcm_req_o.addr = me_own_itcm ? me_addr_q : ex_addr;
  end

  always_comb begin
    dtcm_valid_o     = ex_dtcm_req || me_rd_dtcm || seq_dtcm_valid;
    dtcm_req_o       = '0;
    dtcm_req_o.addr  = me_own_dtcm ? me_addr_q : ex_addr;
    dtcm_req_o.we    = seq_dtcm_we;
    dtcm_req_o.be    = seq_dtcm_be;
    dtcm_req_o.wdata = seq_dtcm_wdata;
    dtcm_req_o.lock  = seq_dtcm_lock;
  end

  always_comb begin
    dc_valid_o    = ex_dc_req || me_rd_dc;
    dc_req_o      = '0;
    dc_req_o.addr = me_own_dc ? me_addr_q : ex_addr;
  end

  // TCM responses: exactly one cycle after the grant. Mark the next cycle's response as the ME
  // load's data when the read is usable.
  logic tcm_want_d;

  assign tcm_want_d = ((ex_itcm_req && itcm_gnt_i) && ex_rd_usable)
                   || ((ex_dtcm_req && dtcm_gnt_i) && ex_rd_usable)
                   || (me_rd_itcm && itcm_gnt_i) || (me_rd_dtcm && dtcm_gnt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_tcm_want_q <= 1'b0;
    end else begin
      me_tcm_want_q <= tcm_want_d;
    end
  end

  // D-cache responses: in order, one or more cycles later. Count outstanding reads and those
  // whose responses are dropped (unusable reads, reads of uops that left ME or were flushed).
  logic       dc_gnt;
  logic       dc_gnt_mine;
  logic       dc_gnt_drop;
  logic       me_leave;
  logic       dc_abandon;
  logic       dc_drop_rsp;
  logic [1:0] dc_out_d;
  logic [1:0] dc_drop_d;
  logic       me_dc_d;
  logic       drain_hits_me;

  assign dc_gnt      = dc_valid_o && dc_gnt_i;
  assign dc_gnt_mine = (ex_dc_req && dc_gnt_i && ex_rd_usable) || (me_rd_dc && dc_gnt_i);
  assign dc_gnt_drop = ex_dc_req && dc_gnt_i && !ex_rd_usable;
  assign me_leave    = me_adv_i || flush_i;
  assign dc_abandon  = me_dc_q && !dc_rsp_mine && me_leave;
  assign dc_drop_rsp = dc_rsp_valid_i && (dc_drop_q != 2'd0);

  always_comb begin
    dc_out_d  = dc_out_q + {1'b0, dc_gnt} - {1'b0, dc_rsp_valid_i};
    dc_drop_d = dc_drop_q - {1'b0, dc_drop_rsp} + {1'b0, dc_abandon} + {1'b0, dc_gnt_drop};
    me_dc_d   = me_dc_q;
    if (dc_gnt_mine) me_dc_d = 1'b1;
    else if (dc_rsp_mine || me_leave) me_dc_d = 1'b0;
  end

  // A D-cache read answers one or more cycles after its grant: an entry that drains meanwhile
  // and overlaps the load is not in the read data and no longer in the buffer. Such a read is
  // marked stale; its response is dropped and the read is requested again.
  assign drain_hits_me = drain_valid_o && drain_gnt_i && (sb_drain_addr == me_addr_q[31:3])
                      && ((sb_drain_be & me_need) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_out_q      <= '0;
      dc_drop_q     <= '0;
      me_dc_q       <= 1'b0;
      me_dc_stale_q <= 1'b0;
    end else begin
      dc_out_q  <= dc_out_d;
      dc_drop_q <= dc_drop_d;
      me_dc_q   <= me_dc_d;
      if (dc_gnt_mine || !me_dc_d) me_dc_stale_q <= 1'b0;
      else if (me_dc_q && drain_hits_me) me_dc_stale_q <= 1'b1;
    end
  end

  // Device request payload from the ME register (held while ME stalls).
  always_comb begin
    dev_req_o       = '0;
    dev_req_o.addr  = me_addr_q;
    dev_req_o.we    = (me_op_q == MEM_STORE);
    dev_req_o.be    = me_lanes_q;
    dev_req_o.wdata = me_wdata_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Store buffer
  // ---------------------------------------------------------------------------------------------

  // Speculative entries are freed by a flush, or when the WB store does not commit (an older
  // slot trapped or an interrupt was taken: everything younger is dead as well).
  assign sb_commit = wb_vld_q && wb_sb_q && wb_valid_i && wb_commit_i;
  assign sb_flush  = flush_i || (wb_vld_q && wb_sb_q && !(wb_valid_i && wb_commit_i));
  assign sb_push   = me_live && (me_kind_q == LSK_STORE) && me_adv_i && !sb_flush && !sb_full;

  ib_store_buffer #(
      .Cfg(Cfg)
  ) u_sb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (sb_push),
      .push_addr_i  (me_addr_q[31:3]),
      .push_be_i    (me_need),
      .push_data_i  ({me_wdata_q, me_wdata_q}),
      .commit_i     (sb_commit),
      .flush_i      (sb_flush),
      .lookup_addr_i(me_addr_q[31:3]),
      .lookup_cov_o (sb_cov),
      .lookup_data_o(sb_data),
      .drain_valid_o(sb_drain_valid),
      .drain_addr_o (sb_drain_addr),
      .drain_be_o   (sb_drain_be),
      .drain_data_o (sb_drain_data),
      .drain_gnt_i  (drain_gnt_i),
      .full_o       (sb_full),
      .empty_o      (sb_empty)
  );

  always_comb begin
    drain_valid_o     = sb_drain_valid;
    drain_req_o       = '0;
    drain_req_o.addr  = {sb_drain_addr, 3'b000};
    drain_req_o.we    = 1'b1;
    drain_req_o.be    = sb_drain_be;
    drain_req_o.wdata = sb_drain_data;
  end

  assign sb_empty_o     = sb_empty;

  // ---------------------------------------------------------------------------------------------
  // WB register
  // ---------------------------------------------------------------------------------------------

  assign wb_load        = me_live && me_adv_i && !flush_i;
  assign me_is_dev_load = (me_kind_q == LSK_DEV) && (me_op_q != MEM_STORE);

  // Errors found in ME become access faults.
  always_comb begin
    unique case (me_kind_q)
      LSK_READ:         me_err = ld_err;
      LSK_DEV, LSK_AMO: me_err = seq_err;
      default:          me_err = 1'b0;
    endcase
    me_err_cause = ((me_kind_q == LSK_READ) || me_is_dev_load) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_vld_q <= 1'b0;
    end else begin
      wb_vld_q <= wb_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_op_q <= me_op_q;
      wb_size_q <= me_size_q;
      wb_unsigned_q <= me_unsigned_q;
      wb_addr_q <= me_addr_q;
      wb_lanes_q <= me_lanes_q;
      wb_rdata_q <= (me_kind_q == LSK_READ) ? ld_word : seq_rdata;
      wb_wdata_q <= (me_kind_q == LSK_AMO) ? seq_amo_new : me_wdata_q;
      wb_exc_q <= me_exc_q || me_err;
      wb_cause_q <= me_exc_q ? me_cause_q : me_err_cause;
      wb_memv_q     <= (me_kind_q == LSK_READ) || (me_kind_q == LSK_STORE)
                    || (me_kind_q == LSK_DEV) || (me_kind_q == LSK_AMO)
                    || ((me_kind_q == LSK_SC) && !seq_sc_fail);
      wb_we_q       <= (me_kind_q == LSK_STORE) || ((me_kind_q == LSK_DEV) && !me_is_dev_load)
                    || (me_kind_q == LSK_AMO) || ((me_kind_q == LSK_SC) && !seq_sc_fail);
      wb_rd_q <= (me_kind_q == LSK_READ) || me_is_dev_load || (me_kind_q == LSK_AMO);
      wb_sb_q <= sb_push;
      wb_noint_q    <= seq_performed
                    && ((me_kind_q == LSK_DEV) || (me_kind_q == LSK_AMO) || (me_kind_q == LSK_SC));
      wb_sc_fail_q <= seq_sc_fail;
      wb_dma_hit_q <= me_dma_hit_q || resv_me_dma_hit;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // WB stage outputs
  // ---------------------------------------------------------------------------------------------
  logic [31:0] wb_mask;

  ib_lsu_align u_align (
      .word_i    (wb_rdata_q),
      .offset_i  (wb_addr_q[1:0]),
      .size_i    (wb_size_q),
      .unsigned_i(wb_unsigned_q),
      .result_o  (wb_aligned)
  );

  always_comb begin
    if (wb_op_q == MEM_SC) wb_result_o = {31'd0, wb_sc_fail_q};
    else if (wb_rd_q) wb_result_o = wb_aligned;
    else wb_result_o = '0;
  end

  assign wb_mask = ib_lsu_bytemask(wb_lanes_q);
  assign wb_exc_o = wb_vld_q && wb_exc_q;
  assign wb_exc_cause_o = wb_cause_q;
  assign wb_exc_tval_o = wb_addr_q;
  assign wb_noint_o = wb_vld_q && wb_noint_q;
  assign wb_mem_valid_o = wb_vld_q && wb_memv_q && !wb_exc_q;
  assign wb_mem_we_o = wb_mem_valid_o && wb_we_q;
  assign wb_mem_addr_o = wb_addr_q;
  assign wb_mem_be_o = wb_lanes_q;
  assign wb_mem_wdata_o = wb_we_q ? (wb_wdata_q & wb_mask) : '0;
  assign wb_mem_rdata_o = wb_rd_q ? (wb_rdata_q & wb_mask) : '0;

  // An LR that commits replaces the reservation; it is valid unless a DMA write hit the granule
  // since the LR's read.
  assign resv_set = wb_vld_q && (wb_op_q == MEM_LR) && !wb_exc_q && wb_valid_i && wb_commit_i;
  assign resv_set_ok = !wb_dma_hit_q && !resv_wb_dma_hit;

  // ---------------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------------
  assign perf_sb_full_o = me_live && (me_kind_q == LSK_STORE) && sb_full;
  assign perf_dev_wait_o = seq_dev_wait;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  logic itcm_rd_gnt_q;
  logic dtcm_rd_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_rd_gnt_q <= 1'b0;
      dtcm_rd_gnt_q <= 1'b0;
    end else begin
      itcm_rd_gnt_q <= itcm_valid_o && itcm_gnt_i && !itcm_req_o.we;
      dtcm_rd_gnt_q <= dtcm_valid_o && dtcm_gnt_i && !dtcm_req_o.we;
    end
  end

  // Core contract: EX and ME do not advance while ME stalls; ME advances when it does not stall.
  a_ex_adv_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_valid_i && ex_adv_i && !flush_i |-> !me_stall_o);
  a_me_adv_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    me_live && me_adv_i && !flush_i |-> !me_stall_o);
  a_me_adv_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    me_live && !me_stall_o && !flush_i |-> me_adv_i);
  // One requester per port and cycle.
  a_itcm_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ex_itcm_req && me_rd_itcm));
  a_dtcm_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ex_dtcm_req, me_rd_dtcm, seq_dtcm_valid}
  ));
  a_dc_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ex_dc_req && me_rd_dc));
  // TCM responses come exactly one cycle after a granted read.
  a_itcm_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_rsp_valid_i == itcm_rd_gnt_q);
  a_dtcm_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtcm_rsp_valid_i == dtcm_rd_gnt_q);
  // D-cache: at most two reads outstanding, no response without one.
  a_dc_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_out_q <= DcMaxOut);
  a_dc_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_rsp_valid_i |-> dc_out_q != 2'd0);
  a_dc_drop_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_drop_q <= dc_out_q);
  // Device request payload stable until ready.
  a_dev_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dev_valid_o && !dev_ready_i |=> dev_valid_o && $stable(
      dev_req_o
  ));
  // While a DTCM sequence runs, only the sequencer uses the DTCM port.
  a_dtcm_seq_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dtcm_own |-> !ex_dtcm_req && !me_rd_dtcm);
  // A committing store to memory owns a store-buffer entry (device stores have performed
  // their access instead).
  a_store_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_vld_q && wb_valid_i && wb_commit_i && (wb_op_q == MEM_STORE) && !wb_exc_q && !wb_noint_q
    |-> wb_sb_q);
  // Every SC clears the reservation.
  a_sc_clears_resv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_sc_clear |=> !resv_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu
