// ib_commit: WB stage logic of both slots: result select, exceptions, interrupts, commit.
// Function: selects each WB slot's result (ALU/branch/divide, multiply, LSU, CSR read value
//   registered in ME), finds its exception (fetch/decode, illegal at WB, ECALL/EBREAK, LSU),
//   decides whether the registered interrupt or NMI request is taken before WB slot 0, commits
//   slot 0 then slot 1, writes the register file, drives the CSR write, trap entry and return,
//   keeps the architectural next pc, and registers the commit redirect, the retirement port and
//   the acknowledges for the interrupt controller.
// Latency: combinational decision in the WB cycle; the commit redirect, the reservation clear,
//   retire_o and the acknowledges are registered (asserted in the next cycle).
// Handshakes: none (WB never stalls). The commit redirect and the acknowledges are one-cycle
//   pulses per event.
module ib_commit
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_core_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_fetch_pkg::RdCmN;
  import ib_fetch_pkg::ib_rdst_cm_t;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // Static
    input  logic          [31:0]       boot_addr_i,
    // WB stage (flush applied)
    input  logic          [ 1:0]       wb_v_i,
    input  ib_pipe_t      [ 1:0]       wb_i,
    input  logic          [31:0]       wb_mul_i,
    input  logic          [31:0]       wb_fpu_i,                 // integer result, FU_FPU slot
    input  logic                       me_mem_valid_i,           // ME memory uop under way
    // LSU, WB side
    output logic                       lsu_wb_valid_o,
    output logic                       lsu_wb_commit_o,
    output logic                       lsu_resv_clear_o,         // registered: trap, MRET, MNRET
    input  logic                       lsu_wb_exc_i,
    input  ib_exc_cause_e              lsu_wb_exc_cause_i,
    input  logic          [31:0]       lsu_wb_exc_tval_i,
    input  logic          [31:0]       lsu_wb_result_i,
    input  logic                       lsu_wb_noint_i,
    input  logic                       lsu_wb_mem_valid_i,
    input  logic                       lsu_wb_mem_we_i,
    input  logic          [31:0]       lsu_wb_mem_addr_i,
    input  logic          [ 3:0]       lsu_wb_mem_be_i,
    input  logic          [31:0]       lsu_wb_mem_wdata_i,
    input  logic          [31:0]       lsu_wb_mem_rdata_i,
    // CSR file
    input  ib_priv_e                   priv_i,
    input  logic                       tw_i,
    input  logic          [31:0]       mtvec_i,
    input  logic          [31:0]       mepc_i,
    input  logic          [31:0]       mnepc_i,
    input  logic                       intr_valid_i,             // registered maskable request
    input  logic          [ 7:0]       intr_code_i,              // its mcause code
    input  logic          [ 4:0]       intr_cause_i,             // its mip bit
    input  logic          [ 6:0]       intr_ext_id_i,            // its ext_id (external)
    input  logic                       nmi_req_i,                // registered NMI request
    output logic                       csr_valid_o,
    output logic          [11:0]       csr_addr_o,
    output ib_csr_op_e                 csr_op_o,
    output logic                       csr_write_o,
    output logic          [31:0]       csr_src_o,
    output logic                       csr_commit_o,
    input  logic          [31:0]       csr_rdata_i,
    input  logic                       csr_illegal_i,
    input  logic                       csr_flush_i,              // the CSR write refetches
    output logic                       trap_valid_o,
    output logic          [31:0]       trap_cause_o,
    output logic          [31:0]       trap_epc_o,
    output logic          [31:0]       trap_tval_o,
    output logic                       nmi_valid_o,
    output logic          [31:0]       nmi_epc_o,
    output logic                       mret_o,
    output logic                       mnret_o,
    output logic          [ 1:0]       instret_o,
    // The WB slots commit (combinational; FP-unit commit, FLW write, FP retirement fields)
    output logic          [ 1:0]       commit_o,
    // Register-file write (also the WB forwarding values)
    output logic          [ 1:0]       rf_we_o,
    output logic          [ 1:0][ 4:0] rf_waddr_o,
    output logic          [ 1:0][31:0] rf_wdata_o,
    // Commit redirect (registered)
    output logic                       commit_redirect_valid_o,
    output ib_redirect_t               commit_redirect_o,
    // Copies of the registered redirect valid, one per destination (ib_fetch_pkg::Rdst*)
    output ib_rdst_cm_t                commit_redirect_dst_o,
    // Retirement port (registered)
    output ib_retire_t    [ 1:0]       retire_o,
    // Interrupt controller (registered one-cycle pulses)
    output logic                       irq_ack_o,                // maskable interrupt taken
    output logic          [ 6:0]       irq_ack_id_o,             // its ext_id (external), else 0
    output logic          [ 4:0]       irq_ack_cause_o,          // its mip bit
    output logic                       nmi_ack_o,                // NMI taken
    output logic                       mret_done_o,              // MRET committed
    output logic                       fence_i_o,                // FENCE.I commits (slot 0)
    // Predictor checkpoint of the instruction where the commit redirect restarts (with it)
    output logic                       redirect_ckpt_valid_o,
    output ib_bp_info_t                redirect_ckpt_o,
    // Performance events
    output logic                       perf_intr_o,
    output logic                       perf_exc_o,
    // Wait for interrupt and the controller's running-level stack
    output logic                       wfi_o,                    // WFI commits (slot 0)
    output logic                       exc_ack_o,                // registered: exception taken
    // menvcfg cache-block fields: which cache-block operations U-mode may execute
    input  logic          [ 1:0]       menvcfg_cbie_i,
    input  logic                       menvcfg_cbcfe_i,
    // Debug mode (ib_dbg_core): halt taken like an interrupt, EBREAK and end of a step enter
    // debug mode; a resume redirects to the resume PC
    input  logic                       dbg_halt_req_i,           // halt request (not halted)
    input  ib_dbg_cause_e              dbg_halt_cause_i,         // its cause
    input  logic                       dbg_resume_i,             // redirect to dbg_dpc_i
    input  logic          [31:0]       dbg_dpc_i,                // resume PC
    input  logic                       dbg_step_i,               // step: retire slot 0 only
    input  logic                       dbg_intr_mask_i,          // interrupts and NMI held off
    input  logic                       dbg_ebreak_en_i,          // EBREAK enters debug mode
    output logic                       dbg_enter_o,              // debug entry this cycle
    output ib_dbg_cause_e              dbg_enter_cause_o,
    output logic          [31:0]       dbg_enter_pc_o,           // the PC to resume at
    // Debug mode: WB holds only abstract-command instructions (ib_dbg_abs). They retire without
    // a record, instret, redirect or change of the architectural next pc; an exception is
    // reported instead of trapping.
    input  logic                       dbg_mode_i,
    output logic                       dbg_abs_wb_o,             // one leaves WB this cycle
    output logic                       dbg_abs_exc_o,            // with an exception
    // Debug triggers that fired on the instruction trapped or halted at WB (registered)
    output ib_trig_hit_t               dbg_trig_fire_o
);

  if (Cfg.NmiVector[0] != 1'b0) begin : g_chk_nmi_vector
    $error("ib_commit: NmiVector must be 2-byte aligned (an instruction address)");
  end

  // mcause / mncause fields: interrupt bit and the exception or interrupt code
  localparam int unsigned McauseIntrBit = 31;

  function automatic logic [31:0] intr_mcause(logic [7:0] code);
    logic [31:0] m;
    m                = 32'(code);
    m[McauseIntrBit] = 1'b1;
    return m;
  endfunction

  function automatic logic [31:0] exc_mcause(ib_exc_cause_e cause);
    return 32'(cause);
  endfunction

  localparam logic [31:0] NmiCause = intr_mcause(8'd0);  // mncause: no NMI cause codes

  // ---------------------------------------------------------------------------------------------
  // Memory slot and results
  // ---------------------------------------------------------------------------------------------
  logic             lslot;
  logic             wb_lsu;
  logic [1:0][31:0] rd_val;

  assign lslot          = wb_i[0].uop.fu != FU_LSU;
  assign wb_lsu         = wb_v_i[lslot] && (wb_i[lslot].uop.fu == FU_LSU);
  assign lsu_wb_valid_o = wb_lsu;

  for (genvar s = 0; s < 2; s++) begin : g_result
    always_comb begin
      unique case (wb_i[s].uop.fu)
        FU_LSU:  rd_val[s] = lsu_wb_result_i;
        FU_MUL:  rd_val[s] = wb_mul_i;
        FU_FPU:  rd_val[s] = wb_fpu_i;
        FU_CSR:  rd_val[s] = csr_rdata_i;
        default: rd_val[s] = wb_i[s].result;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CSR write (WB slot 0 only: CSR instructions issue alone; read and check were done in ME)
  // ---------------------------------------------------------------------------------------------
  assign csr_valid_o = wb_v_i[0] && (wb_i[0].uop.fu == FU_CSR) && !wb_i[0].uop.exc;
  assign csr_addr_o  = wb_i[0].uop.csr_addr;
  assign csr_op_o    = wb_i[0].uop.csr_op;
  assign csr_write_o = ib_csr_writes(wb_i[0].uop.csr_op, wb_i[0].uop.rs1);
  assign csr_src_o   = wb_i[0].result;

  // ---------------------------------------------------------------------------------------------
  // Exceptions per slot, in priority order
  // ---------------------------------------------------------------------------------------------
  logic          [1:0]       exc;
  ib_exc_cause_e [1:0]       exc_cause;
  logic          [1:0][31:0] exc_tval;

  function automatic logic is_cbo(ib_mem_op_e op);
    return (op == MEM_CBO_CLEAN) || (op == MEM_CBO_FLUSH) || (op == MEM_CBO_INVAL);
  endfunction

  // U-mode: cbo.clean and cbo.flush need menvcfg.CBCFE, cbo.inval needs CBIE 01 or 11.
  function automatic logic cbo_allowed_u(ib_mem_op_e op, logic [1:0] cbie, logic cbcfe);
    return (op == MEM_CBO_INVAL) ? (cbie != 2'b00) : cbcfe;
  endfunction

  for (genvar s = 0; s < 2; s++) begin : g_exc
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that decide the exception are read from this copy of the uop.
    ib_uop_t u;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    sys;
    logic    illegal;

    assign u = wb_i[s].uop;
    assign sys = u.fu == FU_SYS;
    // Privilege and CSR checks that decode cannot make.
    assign illegal = ((s == 0) && (u.fu == FU_CSR) && csr_illegal_i)
                  || (sys && ((u.sys_op == SYS_MRET) || (u.sys_op == SYS_MNRET))
                      && (priv_i == PRIV_U))
                  || (sys && (u.sys_op == SYS_WFI) && (priv_i == PRIV_U) && tw_i)
                  || ((u.fu == FU_LSU) && is_cbo(
        u.mem_op
    ) && (priv_i == PRIV_U) && !cbo_allowed_u(
        u.mem_op, menvcfg_cbie_i, menvcfg_cbcfe_i
    ));

    always_comb begin
      exc[s]       = 1'b1;
      exc_cause[s] = EXC_ILLEGAL_INSN;
      exc_tval[s]  = '0;
      if (u.exc) begin
        exc_cause[s] = u.exc_cause;
        exc_tval[s]  = u.exc_tval;
      end else if (illegal) begin
        exc_cause[s] = EXC_ILLEGAL_INSN;
        exc_tval[s]  = u.insn;
      end else if (sys && (u.sys_op == SYS_ECALL)) begin
        exc_cause[s] = (priv_i == PRIV_U) ? EXC_ECALL_U : EXC_ECALL_M;
      end else if (sys && (u.sys_op == SYS_EBREAK)) begin
        exc_cause[s] = EXC_BREAKPOINT;
        exc_tval[s]  = u.pc;
      end else if ((u.fu == FU_LSU) && lsu_wb_exc_i) begin
        exc_cause[s] = lsu_wb_exc_cause_i;
        exc_tval[s]  = lsu_wb_exc_tval_i;
      end else begin
        exc[s] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt decision and commit
  // ---------------------------------------------------------------------------------------------
  logic        arch_known_q;
  logic [31:0] arch_pc_q;
  logic [31:0] arch_pc;
  logic        intr_ok;
  logic        take_nmi;
  logic        take_intr;
  logic        intr;
  logic [31:0] intr_pc;
  logic        exc0;
  logic        commit0;
  logic        commit1;
  logic        trap1;
  logic        trap_exc;
  logic        exc_slot;
  logic        is_mret;
  logic        is_mnret;
  logic        refetch0;
  logic        is_wfi;
  logic        take_halt;  // debug halt before WB slot 0 (or between instructions)
  logic        intr_allow;
  logic        stop0;  // nothing in WB commits: interrupt or halt before slot 0
  logic        ebreak_dbg;  // EBREAK in WB slot 0 enters debug mode
  logic        step_done;  // the stepped instruction left WB: halt after it
  logic        trig_halt0;  // WB slot 0 stopped by a trigger whose action is a halt
  logic        trig_halt1;  // the same for slot 1, behind a retired slot 0

  assign arch_pc = arch_known_q ? arch_pc_q : boot_addr_i;

  // Before WB slot 0, unless a memory uop in WB already performed its device access or AMO; with
  // WB empty, unless the memory uop in ME has issued its device access, AMO or SC (one that is
  // still waiting for the store buffer is flushed and executed again after the handler).
  assign intr_ok = wb_v_i[0] ? !(wb_lsu && lsu_wb_noint_i) : !me_mem_valid_i;
  // A debug halt is taken where an interrupt would be, with priority over NMI and interrupts.
  assign take_halt = dbg_halt_req_i && intr_ok;
  assign intr_allow = intr_ok && !take_halt && !dbg_intr_mask_i;
  assign take_nmi = nmi_req_i && intr_allow;
  assign take_intr = intr_valid_i && !nmi_req_i && intr_allow;
  assign intr = take_nmi || take_intr;
  assign intr_pc = wb_v_i[0] ? wb_i[0].uop.pc : arch_pc;
  assign stop0 = intr || take_halt;
  assign ebreak_dbg = wb_v_i[0] && !stop0 && dbg_ebreak_en_i && !wb_i[0].uop.exc
                   && (wb_i[0].uop.fu == FU_SYS) && (wb_i[0].uop.sys_op == SYS_EBREAK);

  // A trigger with the halt action enters debug mode before its instruction (no record); one
  // with the exception action is the exception the uop carries.
  assign trig_halt0 = wb_v_i[0] && !stop0 && wb_i[0].uop.exc && wb_i[0].uop.trig_halt;
  assign exc0 = wb_v_i[0] && exc[0] && !stop0 && !ebreak_dbg && !trig_halt0;
  assign commit0 = wb_v_i[0] && !exc[0] && !stop0;
  // While stepping only slot 0 leaves WB (slot 1 is flushed and runs as the next step).
  assign trig_halt1 = commit0 && wb_v_i[1] && wb_i[1].uop.exc && wb_i[1].uop.trig_halt
                   && !dbg_step_i;
  assign trap1 = commit0 && wb_v_i[1] && exc[1] && !dbg_step_i && !trig_halt1;
  assign commit1 = commit0 && wb_v_i[1] && !exc[1] && !dbg_step_i;
  assign trap_exc = (exc0 || trap1) && !dbg_mode_i;
  assign exc_slot = !exc0;

  assign is_mret = (wb_i[0].uop.fu == FU_SYS) && (wb_i[0].uop.sys_op == SYS_MRET);
  assign is_mnret = (wb_i[0].uop.fu == FU_SYS) && (wb_i[0].uop.sys_op == SYS_MNRET);
  assign is_wfi = (wb_i[0].uop.fu == FU_SYS) && (wb_i[0].uop.sys_op == SYS_WFI);
  // A CSR write refetches only when it changes fetch, PMP, privilege or cache behaviour
  // (csr_flush_i); the others take effect in order. WFI refetches too: the instructions behind it
  // wait in fetch while the core waits.
  assign refetch0 = ((wb_i[0].uop.fu == FU_CSR) && csr_write_o && csr_flush_i)
                 || ((wb_i[0].uop.fu == FU_LSU) && (wb_i[0].uop.mem_op == MEM_FENCE_I))
                 || is_wfi;
  // A stepped WFI retires as a no-op: the core halts after it instead of waiting.
  assign wfi_o = commit0 && is_wfi && !dbg_step_i;

  // FENCE.I issues alone, so it is always in slot 0.
  assign fence_i_o = commit0 && (wb_i[0].uop.fu == FU_LSU) && (wb_i[0].uop.mem_op == MEM_FENCE_I);

  // Trap entry and return towards the CSR file.
  assign trap_valid_o = take_intr || trap_exc;
  assign trap_cause_o = take_intr ? intr_mcause(intr_code_i) : exc_mcause(exc_cause[exc_slot]);
  assign trap_epc_o = take_intr ? intr_pc : wb_i[exc_slot].uop.pc;
  assign trap_tval_o = take_intr ? 32'd0 : exc_tval[exc_slot];
  assign nmi_valid_o = take_nmi;
  assign nmi_epc_o = intr_pc;
  assign mret_o = commit0 && is_mret;
  assign mnret_o = commit0 && is_mnret;
  assign csr_commit_o = commit0 && (wb_i[0].uop.fu == FU_CSR);
  assign instret_o = dbg_mode_i ? 2'd0 : {1'b0, commit0} + {1'b0, commit1};
  assign commit_o = {commit1, commit0};

  // Register file and LSU commit.
  assign rf_we_o[0] = commit0 && wb_i[0].uop.rd_en;
  assign rf_we_o[1] = commit1 && wb_i[1].uop.rd_en;
  assign rf_waddr_o[0] = wb_i[0].uop.rd;
  assign rf_waddr_o[1] = wb_i[1].uop.rd;
  assign rf_wdata_o = rd_val;
  assign lsu_wb_commit_o = wb_lsu && (lslot ? commit1 : commit0);

  assign perf_intr_o = intr;
  assign perf_exc_o = trap_exc;

  // ---------------------------------------------------------------------------------------------
  // Commit redirect and architectural next pc
  // ---------------------------------------------------------------------------------------------
  logic               redirect;
  logic        [31:0] redirect_pc;
  logic        [31:0] vec_base;
  logic        [31:0] intr_vec;
  logic        [31:0] next_pc0;
  logic               redirect_q;
  logic        [31:0] redirect_pc_q;
  logic               ckpt_valid;
  ib_bp_info_t        ckpt;
  logic               ckpt_valid_q;
  ib_bp_info_t        ckpt_q;
  logic               resv_clear_q;
  logic               arch_known_d;
  logic        [31:0] arch_pc_d;

  assign vec_base = {mtvec_i[31:2], 2'b00};
  assign intr_vec = (mtvec_i[1:0] == MTVEC_VECTORED)
                  ? {mtvec_i[31:2] + {22'd0, intr_code_i}, 2'b00} : vec_base;
  assign next_pc0 = is_mret ? mepc_i : is_mnret ? mnepc_i : wb_i[0].next_pc;

  // The first retirement record of a step (instruction, exception or interrupt) ends it.
  assign step_done = dbg_step_i && (commit0 || trap_exc || intr);

  // In debug mode a CSR write does not refetch: no abstract-command sequence reads a CSR in ME
  // while a write of it is in WB (ib_dbg_abs orders them), and nothing else is in flight.
  assign redirect = intr || trap_exc
                 || (commit0 && !dbg_mode_i && (is_mret || is_mnret || refetch0))
                 || take_halt || ebreak_dbg || step_done || dbg_resume_i || trig_halt0
                 || trig_halt1;

  always_comb begin
    if (dbg_resume_i) begin
      redirect_pc = dbg_dpc_i;
    end else if (take_halt) begin
      redirect_pc = intr_pc;
    end else if (ebreak_dbg || trig_halt0) begin
      redirect_pc = wb_i[0].uop.pc;
    end else if (trig_halt1) begin
      redirect_pc = wb_i[1].uop.pc;
    end else if (take_nmi) begin
      redirect_pc = Cfg.NmiVector;
    end else if (take_intr) begin
      redirect_pc = intr_vec;
    end else if (trap_exc) begin
      redirect_pc = vec_base;
    end else begin
      redirect_pc = next_pc0;
    end
  end

  // Predictor checkpoint: history and return-stack pointer before the instruction that restarts
  // (an interrupt or a trap of slot 0: slot 0; a trap of slot 1: slot 1). A return or refetch
  // follows a slot-0 instruction that is no control transfer, so its checkpoint is the state
  // after it. With WB empty (an interrupt between instructions) there is none.
  // A step that ends after slot 0 restarts at slot 1: its checkpoint is the state after slot 0.
  logic step_after0;

  assign step_after0 = step_done && commit0 && !(is_mret || is_mnret || refetch0);
  assign ckpt_valid = step_after0 ? wb_v_i[1] : wb_v_i[0];
  assign ckpt = ((trap1 && !intr) || step_after0 || trig_halt1) ? wb_i[1].uop.bp : wb_i[0].uop.bp;

  // Debug entry: the resume PC is the redirect target (the halted instruction, the EBREAK, or
  // the next PC after the stepped record).
  assign dbg_enter_o = take_halt || ebreak_dbg || step_done || trig_halt0 || trig_halt1;
  assign dbg_enter_cause_o = take_halt ? dbg_halt_cause_i
                           : ebreak_dbg ? DBG_CAUSE_EBREAK
                           : (trig_halt0 || trig_halt1) ? DBG_CAUSE_TRIGGER : DBG_CAUSE_STEP;
  assign dbg_enter_pc_o = redirect_pc;

  // Abstract-command instructions issue one at a time in slot 0.
  assign dbg_abs_wb_o = dbg_mode_i && wb_v_i[0];
  assign dbg_abs_exc_o = exc[0];

  // Architectural next pc: the redirect target, else the next pc of the last committed slot.
  always_comb begin
    arch_known_d = arch_known_q;
    arch_pc_d    = arch_pc_q;
    if (redirect) begin
      arch_known_d = 1'b1;
      arch_pc_d    = redirect_pc;
    end else if (commit0 && !dbg_mode_i) begin
      arch_known_d = 1'b1;
      arch_pc_d    = commit1 ? wb_i[1].next_pc : next_pc0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redirect_q   <= 1'b0;
      resv_clear_q <= 1'b0;
      arch_known_q <= 1'b0;
      arch_pc_q    <= '0;
    end else begin
      redirect_q   <= redirect;
      resv_clear_q <= intr || trap_exc || mret_o || mnret_o;
      arch_known_q <= arch_known_d;
      arch_pc_q    <= arch_pc_d;
    end
  end

  // Datapath: valid only with redirect_q.
  always_ff @(posedge clk_i) begin
    if (redirect) begin
      redirect_pc_q <= redirect_pc;
      ckpt_q        <= ckpt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_valid_q <= 1'b0;
    end else if (redirect) begin
      ckpt_valid_q <= ckpt_valid;
    end
  end

  assign redirect_ckpt_valid_o   = redirect_q && ckpt_valid_q;
  assign redirect_ckpt_o         = ckpt_q;

  assign commit_redirect_valid_o = redirect_q;
  assign commit_redirect_o.pc    = redirect_pc_q;
  assign lsu_resv_clear_o        = resv_clear_q;

  // One copy of the redirect flop per destination: each drives one unit only. The keep
  // attribute stops synthesis from merging the copies back into one flop.
  logic [RdCmN-1:0] redirect_dst_q;

  for (genvar d = 0; d < RdCmN; d++) begin : g_redirect_dst
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        redirect_dst_q[d] <= 1'b0;
      end else begin
        redirect_dst_q[d] <= redirect;
      end
    end
  end

  assign commit_redirect_dst_o = redirect_dst_q;

  // Triggers that fired on the instruction whose exception or halt is taken (their HIT bits).
  ib_trig_hit_t trig_fire_q;
  ib_trig_vec_t trig_fire;

  always_comb begin
    trig_fire = '0;
    if (exc0 || trig_halt0) begin
      trig_fire = wb_i[0].uop.trig_hit;
    end else if (trap1 || trig_halt1) begin
      trig_fire = wb_i[1].uop.trig_hit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_fire_q <= '0;
    end else begin
      trig_fire_q.valid <= |trig_fire;
      trig_fire_q.hit   <= trig_fire;
    end
  end

  assign dbg_trig_fire_o = trig_fire_q;

  // ---------------------------------------------------------------------------------------------
  // Retirement port (registered)
  // ---------------------------------------------------------------------------------------------
  ib_retire_t   [1:0] ret;
  ib_ret_kind_e [1:0] ret_kind_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The kind field of this copy is not read: ret_kind_q holds the kind.
  ib_retire_t   [1:0] ret_data_q;
  /* verilator lint_on UNUSEDSIGNAL */
  ib_retire_t   [1:0] ret_q;

  for (genvar s = 0; s < 2; s++) begin : g_retire
    logic commit_s;
    logic trap_s;

    assign commit_s = (s == 0) ? commit0 : commit1;
    assign trap_s   = (s == 0) ? exc0 : trap1;

    always_comb begin
      ret[s]         = '0;
      ret[s].kind    = RET_NONE;
      ret[s].pc      = wb_i[s].uop.pc;
      ret[s].insn    = wb_i[s].uop.insn;
      ret[s].priv    = priv_i;
      ret[s].next_pc = (s == 0) ? next_pc0 : wb_i[1].next_pc;
      if ((s == 0) && intr) begin
        ret[s].kind    = RET_INTR;
        ret[s].pc      = intr_pc;
        ret[s].insn    = '0;
        ret[s].cause   = take_nmi ? NmiCause : intr_mcause(intr_code_i);
        ret[s].nmi     = take_nmi;
        ret[s].next_pc = redirect_pc;
      end else if (trap_s) begin
        ret[s].kind    = RET_EXC;
        ret[s].cause   = exc_mcause(exc_cause[s]);
        ret[s].tval    = exc_tval[s];
        ret[s].next_pc = redirect_pc;
      end else if (commit_s) begin
        ret[s].kind     = RET_INSN;
        ret[s].rd_we    = wb_i[s].uop.rd_en;
        ret[s].rd       = wb_i[s].uop.rd;
        ret[s].rd_wdata = rd_val[s];
        if (wb_lsu && (lslot == 1'(s))) begin
          ret[s].mem_valid = lsu_wb_mem_valid_i;
          ret[s].mem_we    = lsu_wb_mem_we_i;
          ret[s].mem_addr  = lsu_wb_mem_addr_i;
          ret[s].mem_be    = lsu_wb_mem_be_i;
          ret[s].mem_wdata = lsu_wb_mem_wdata_i;
          ret[s].mem_rdata = lsu_wb_mem_rdata_i;
        end
      end
    end

    // The kind is control (reset, loaded every cycle); the rest is datapath, loaded with each
    // record and meaningful only while the kind is not RET_NONE.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ret_kind_q[s] <= RET_NONE;
      end else begin
        ret_kind_q[s] <= dbg_mode_i ? RET_NONE : ret[s].kind;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ret[s].kind != RET_NONE) begin
        ret_data_q[s] <= ret[s];
      end
    end

    always_comb begin
      ret_q[s]      = ret_data_q[s];
      ret_q[s].kind = ret_kind_q[s];
    end
  end

  assign retire_o = ret_q;

  // ---------------------------------------------------------------------------------------------
  // Acknowledges toward the interrupt controller (registered)
  // ---------------------------------------------------------------------------------------------
  logic       irq_ack_q;
  logic [6:0] irq_ack_id_q;
  logic [4:0] irq_ack_cause_q;
  logic       nmi_ack_q;
  logic       mret_done_q;
  logic       exc_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_ack_q   <= 1'b0;
      nmi_ack_q   <= 1'b0;
      mret_done_q <= 1'b0;
      exc_ack_q   <= 1'b0;
    end else begin
      irq_ack_q   <= take_intr;
      nmi_ack_q   <= take_nmi;
      mret_done_q <= mret_o;
      exc_ack_q   <= trap_exc;
    end
  end

  // Datapath: valid with irq_ack_q.
  always_ff @(posedge clk_i) begin
    if (take_intr) begin
      irq_ack_id_q    <= intr_ext_id_i;
      irq_ack_cause_q <= intr_cause_i;
    end
  end

  assign irq_ack_o       = irq_ack_q;
  assign irq_ack_id_o    = irq_ack_id_q;
  assign irq_ack_cause_o = irq_ack_cause_q;
  assign nmi_ack_o       = nmi_ack_q;
  assign mret_done_o     = mret_done_q;
  assign exc_ack_o       = exc_ack_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // In-order, contiguous commit: WB slot 0 is the next instruction in program order, slot 1
  // follows it.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_v_i[0] && !dbg_mode_i |-> wb_i[0].uop.pc == arch_pc);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_v_i[1] |-> wb_v_i[0] && (wb_i[1].uop.pc == wb_i[0].next_pc));
  // WB never holds an instruction: a valid slot 0 leaves with a retire record (retired, trapped
  // or interrupted); a valid slot 1 behind a retired slot 0 too.
  // A debug halt or an EBREAK entering debug mode leaves no record (the instruction runs again
  // after the resume); a step retires slot 0 only.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_v_i[0] && !take_halt && !ebreak_dbg && !trig_halt0 |-> (ret[0].kind != RET_NONE));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_v_i[1] && (ret[0].kind == RET_INSN) && !dbg_step_i && !trig_halt1
      |-> (ret[1].kind != RET_NONE));
  // A trigger mark comes with the exception it stands for.
  for (genvar s = 0; s < 2; s++) begin : g_chk_trig
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wb_v_i[s] && ((wb_i[s].uop.trig_hit != '0) || wb_i[s].uop.trig_halt)
        |-> wb_i[s].uop.exc && (wb_i[s].uop.exc_cause == EXC_BREAKPOINT)
            && (wb_i[s].uop.trig_hit != '0));
  end
  // A resume comes only with WB empty and no other redirect source.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dbg_resume_i |-> !(|wb_v_i) && !take_halt && !intr);
  // Serializing work is handled in slot 0 only.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_v_i[1] |-> (wb_i[1].uop.fu != FU_CSR) && (wb_i[1].uop.fu != FU_SYS)
                    && (wb_i[1].uop.mem_op != MEM_FENCE_I || wb_i[1].uop.fu != FU_LSU));
  // Retirement port: slot 1 only behind a retired slot 0, contiguous pcs.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ret_q[1].kind != RET_NONE) |-> (ret_q[0].kind == RET_INSN)
                                      && (ret_q[1].pc == ret_q[0].next_pc));
  // At most one acknowledge per cycle, each with its commit redirect.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {irq_ack_q, nmi_ack_q, mret_done_q}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (irq_ack_q || nmi_ack_q || mret_done_q) |-> redirect_q);
  // The per-destination copies of the redirect valid equal it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_dst_q == {RdCmN{redirect_q}});
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {redirect_q, ret_q[0].kind, ret_q[1].kind, intr, commit0, commit1}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {irq_ack_q, nmi_ack_q, mret_done_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_commit
