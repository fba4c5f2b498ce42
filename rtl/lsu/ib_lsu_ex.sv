// ib_lsu_ex: EX stage and ME register of the load-store unit.
// Function: EX: address generation (with the D-cache row address from a narrow add) and region
//   decode (ib_lsu_agu), the ME action of the uop (exceptions, cache-block operations U-mode
//   may not perform), the PMP match vector of the
//   address (ib_pmp_match) and the per-entry PMP grants (ib_pmp_grant). ME register: the memory
//   uop as ME uses it, loaded when EX advances; the PMP decision in ME from the registered match
//   and grants (ib_pmp_sel).
// Latency: the EX outputs are combinational from the forwarded operands and the uop; the ME
//   outputs come from the ME register, except me_pmp_fault_o (the pick behind it).
// Handshakes: none; the ME register follows the core's advance and flush.
module ib_lsu_ex
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_lsu_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg           = IbCfgDefault,
    parameter  type         dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t,
    localparam int unsigned PmpW          = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // EX stage: the memory uop and its forwarded operands, the pipeline's advance and flush
    input  logic                     ex_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the memory fields of the uop are used here.
    input  ib_uop_t                  ex_uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    31:0] ex_rs1_i,
    input  logic          [    31:0] ex_rs2_i,
    input  logic                     ex_adv_i,
    input  logic                     me_adv_i,
    input  logic                     flush_i,
    // Privilege and configuration: U-mode, menvcfg CBO fields, PMP
    input  logic                     priv_user_i,
    input  logic          [     1:0] menvcfg_cbie_i,
    input  logic                     menvcfg_cbcfe_i,
    input  ib_priv_e                 data_priv_i,
    input  ib_pmp_entry_t [PmpW-1:0] pmp_entry_i,
    // EX results: address, base region, the uop reads (load, LR without an exception known in
    // EX's first gates), the read is usable in ME,
    // the ME register is loaded in this cycle
    output logic          [    31:0] ex_addr_o,
    output logic          [    31:0] ex_req_addr_o,     // the same for the request ports
    output dc_row_addr_t             ex_dc_row_addr_o,  // its D-cache set and row (narrow add)
    output ib_region_e               ex_base_region_o,
    output logic                     ex_base_itcm_o,    // the base register in the ITCM window
    output logic                     ex_base_dtcm_o,    // ... in the DTCM window
    output logic                     ex_base_axim_o,    // ... in the AXI memory window
    output logic                     ex_read_o,
    // ex_read_o without the LR's ITCM term, for each value of rs1[1:0]
    output logic          [     3:0] ex_rd_ok_o,
    output logic                     ex_lr_o,           // ... an LR
    output logic                     ex_rd_usable_o,
    output logic                     ex_load_o,
    // ME register
    output logic                     me_vld_o,
    output ib_lsu_me_t               me_o,
    // ME: the PMP denies the access (no access, the uop completes with an access fault)
    output logic                     me_pmp_fault_o
);

  // ---------------------------------------------------------------------------------------------
  // EX stage
  // ---------------------------------------------------------------------------------------------
  logic          [31:0] ex_addr;
  ib_region_e           ex_base_region;
  logic                 ex_base_itcm;
  ib_region_e           ex_region;
  ib_mem_size_e         ex_size;
  logic          [ 3:0] ex_lanes;
  logic                 ex_agu_exc;
  ib_exc_cause_e        ex_agu_cause;
  ib_lsu_kind_e         ex_agu_kind;
  ib_lsu_kind_e         ex_kind;
  logic                 ex_exc;
  logic                 ex_load;

  ib_lsu_agu #(
      .Cfg          (Cfg),
      .dc_row_addr_t(dc_row_addr_t)
  ) u_agu (
      .op_i         (ex_uop_i.mem_op),
      .size_i       (ex_uop_i.mem_size),
      .imm_i        (ex_uop_i.imm),
      .rs1_i        (ex_rs1_i),
      .addr_o       (ex_addr),
      .req_addr_o   (ex_req_addr_o),
      .dc_row_addr_o(ex_dc_row_addr_o),
      .base_region_o(ex_base_region),
      .base_itcm_o  (ex_base_itcm),
      .base_dtcm_o  (ex_base_dtcm_o),
      .base_axim_o  (ex_base_axim_o),
      .region_o     (ex_region),
      .size_o       (ex_size),
      .lanes_o      (ex_lanes),
      .exc_o        (ex_agu_exc),
      .exc_cause_o  (ex_agu_cause),
      .kind_o       (ex_agu_kind)
  );

  // A uop that carries an exception from fetch or decode does nothing here. LR, SC and AMOs on
  // AXI memory are performed in the D-cache whether it is enabled or not (on non-cacheable AXI
  // memory as exclusive accesses). A cache-block operation that U-mode may not execute is not
  // performed (commit raises illegal instruction); in U-mode with menvcfg.CBIE = 01 a cbo.inval
  // is performed as a flush.
  logic ex_cbo_denied;
  logic ex_cbo_as_flush;

  assign ex_cbo_denied = priv_user_i && ((ex_uop_i.mem_op == MEM_CBO_INVAL) ? !menvcfg_cbie_i[0]
                                                                            : !menvcfg_cbcfe_i);
  assign ex_cbo_as_flush = priv_user_i && (ex_uop_i.mem_op == MEM_CBO_INVAL)
                        && (menvcfg_cbie_i == 2'b01);

  assign ex_exc = ex_agu_exc && !ex_uop_i.exc;
  always_comb begin
    ex_kind = ex_uop_i.exc ? LSK_NONE : ex_agu_kind;
    if ((ex_agu_kind == LSK_DCOP) && ex_cbo_denied) ex_kind = LSK_NONE;
  end

  // The EX read is not made for a load or LR whose exception is known early: misaligned (from
  // the two low address bits, a two-bit sum) or an LR with its base (its address: LR has no
  // offset) in the ITCM. Its read could not be used, and an ECC error of the word it read would be
  // reported for an access the program does not make. Reads whose address leaves the base's TCM
  // (known only from the adder's carry) are made and dropped by the TCM controller. The
  // misalignment comes from a table over the four values of the base register's two low bits
  // (each entry from the uop and its offset, early; kept nets, a cut point in synthesis),
  // selected by those bits, not from the sum: ex_rd_ok_o, the read without the LR's ITCM term
  // per value, which the request valids select themselves behind the base register's window
  // hit (ib_lsu_port).
  logic       ex_rd_any;
  logic       ex_rd_op;  // a load or LR without an earlier exception
  (* keep *)logic [3:0] ex_rd_ok;  // ... not misaligned, for each value of rs1[1:0]

  assign ex_rd_op = ex_valid_i && !ex_uop_i.exc
                 && ((ex_uop_i.mem_op == MEM_LOAD) || (ex_uop_i.mem_op == MEM_LR));

  for (genvar k = 0; k < 4; k++) begin : g_rd_ok
    assign ex_rd_ok[k] = ex_rd_op && !ib_lsu_misaligned(ex_size, 2'(k) + ex_uop_i.imm[1:0]);
  end

  assign ex_rd_any        = ex_rd_ok[ex_rs1_i[1:0]];

  assign ex_addr_o        = ex_addr;
  assign ex_base_region_o = ex_base_region;
  assign ex_base_itcm_o   = ex_base_itcm;
  assign ex_rd_ok_o       = ex_rd_ok;
  assign ex_read_o        = ex_rd_any && !((ex_uop_i.mem_op == MEM_LR) && ex_base_itcm);
  assign ex_lr_o          = (ex_uop_i.mem_op == MEM_LR);
  // The read is usable in ME when the address stayed in the base region and has no exception.
  assign ex_rd_usable_o   = (ex_region == ex_base_region) && !ex_exc;

  // The ME register is loaded when EX advances with a valid memory uop.
  assign ex_load          = ex_valid_i && ex_adv_i && !flush_i;
  assign ex_load_o        = ex_load;

  // PMP match vector of the address (one comparator level behind the adder) and the per-entry
  // grants (from the entries, the effective privilege and the access type: registered state
  // and the uop only), both registered into ME; the priority pick is in ME (ib_pmp_sel below).
  // The grants may be taken in EX because every change of what they read refetches: writes of
  // the PMP registers, mseccfg, mstatus.MPP/MPRV and mnstatus, traps, returns and debug entry
  // and exit flush EX and ME (the CSR chapter), so a uop sees in EX the values it would see in ME.
  logic        [PmpW-1:0] ex_pmp_match;
  ib_pmp_acc_e            ex_pmp_acc;
  logic        [PmpW-1:0] ex_pmp_grant;
  logic                   ex_pmp_nomatch_ok;
  logic                   ex_pmp_bypass;

  ib_pmp_match #(
      .Cfg(Cfg)
  ) u_pmp_match (
      .entry_i(pmp_entry_i),
      .addr_i (ex_addr),
      .match_o(ex_pmp_match)
  );

  always_comb begin
    unique case (ex_uop_i.mem_op)
      MEM_LOAD, MEM_LR:                            ex_pmp_acc = PMP_ACC_R;
      MEM_STORE, MEM_SC:                           ex_pmp_acc = PMP_ACC_W;
      MEM_AMO:                                     ex_pmp_acc = PMP_ACC_RW;
      MEM_CBO_CLEAN, MEM_CBO_FLUSH, MEM_CBO_INVAL: ex_pmp_acc = PMP_ACC_ANY;
      default:                                     ex_pmp_acc = PMP_ACC_NONE;
    endcase
  end

  ib_pmp_grant #(
      .Cfg(Cfg)
  ) u_pmp_grant (
      .entry_i     (pmp_entry_i),
      .priv_i      (data_priv_i),
      .acc_i       (ex_pmp_acc),
      .grant_o     (ex_pmp_grant),
      .nomatch_ok_o(ex_pmp_nomatch_ok),
      .bypass_o    (ex_pmp_bypass)
  );

  // ---------------------------------------------------------------------------------------------
  // ME register
  // ---------------------------------------------------------------------------------------------
  logic                  me_vld_q;
  ib_lsu_me_t            me_q;
  logic       [PmpW-1:0] me_pmp_match_q;  // PMP match vector of the address
  logic       [PmpW-1:0] me_pmp_grant_q;  // PMP per-entry grants of the access
  logic                  me_pmp_nomatch_ok_q;  // allowed when no PMP entry matches
  logic                  me_pmp_bypass_q;  // no PMP permission needed
  logic                  me_pmp_chk_q;  // the uop is PMP-checked (no earlier exception)

  logic                  me_vld_d;

  always_comb begin
    me_vld_d = me_vld_q;
    if (flush_i) me_vld_d = 1'b0;
    else if (ex_adv_i) me_vld_d = ex_valid_i;
    else if (me_adv_i) me_vld_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_vld_q <= 1'b0;
    end else begin
      me_vld_q <= me_vld_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_load) begin
      me_q.kind           <= ex_kind;
      me_q.op             <= ex_uop_i.mem_op;
      me_q.size           <= ex_size;
      me_q.mem_unsigned   <= ex_uop_i.mem_unsigned;
      me_q.amo_op         <= ex_uop_i.amo_op;
      me_q.addr           <= ex_addr;
      me_q.lanes          <= ex_lanes;
      me_q.wdata          <= ib_lsu_replicate(ex_size, ex_rs2_i);
      me_q.region         <= ex_region;
      me_q.exc            <= ex_exc;
      me_q.cause          <= ex_agu_cause;  // read only with me_q.exc, which is the AGU's exception
      me_q.cbo_flush      <= ex_cbo_as_flush;
      me_pmp_match_q      <= ex_pmp_match;
      me_pmp_grant_q      <= ex_pmp_grant;
      me_pmp_nomatch_ok_q <= ex_pmp_nomatch_ok;
      me_pmp_bypass_q     <= ex_pmp_bypass;
      me_pmp_chk_q        <= !ex_uop_i.exc && !ex_exc;
    end
  end

  assign me_vld_o = me_vld_q;
  assign me_o     = me_q;

  // ---------------------------------------------------------------------------------------------
  // ME stage: PMP decision (registered match vector and grants)
  // ---------------------------------------------------------------------------------------------
  logic me_pmp_allow;

  ib_pmp_sel #(
      .Cfg(Cfg)
  ) u_pmp_sel (
      .match_i     (me_pmp_match_q),
      .grant_i     (me_pmp_grant_q),
      .nomatch_ok_i(me_pmp_nomatch_ok_q),
      .bypass_i    (me_pmp_bypass_q),
      .allow_o     (me_pmp_allow)
  );

  assign me_pmp_fault_o = me_pmp_chk_q && !me_pmp_allow;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The ME register holds a uop only after an EX advance with a valid uop.
  a_me_vld_after_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !me_vld_q && !ex_load |=> !me_vld_q);
  // The read flag from the table equals the one from the sum's low bits.
  a_rd_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_rd_any == (ex_rd_op && !ib_lsu_misaligned(
      ex_size, ex_addr[1:0]
  )));
  // No PMP fault for a uop that carries an exception from an earlier stage.
  a_pmp_only_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_pmp_fault_o |-> me_pmp_chk_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_ex
