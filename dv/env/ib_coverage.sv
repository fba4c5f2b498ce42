// ib_coverage: functional coverage of the retired instruction stream (Verilator --coverage-user;
// plain crosses; read from the coverage data file by dv/scripts/ib_cov_report.py).
//  - cg_pair:   class of slot 0 and slot 1 of every pair retired in one cycle, one bin per pair
//               the pairing rules allow (ALU, conditional branch, jump, load, store, multiply,
//               divide; serializing instructions never pair); branch or jump + divide are
//               illegal bins
//  - cg_hazard: RAW distance (0..3 instructions between producer and consumer) x producer class
//  - cg_fwd:    forwarding source x consumer slot, inferred from the retirement cycles: a
//               producer retired 1 cycle before the consumer was in ME when the consumer was in
//               EX, 2 cycles in WB, more in the register file (exact when the back end does not
//               stall between them)
//  - cg_branch: conditional branch direction x target direction, and direction x redirect (a
//               retirement gap of at least 3 cycles after the branch, the refetch of a
//               mispredict), per slot
//  - cg_trap:   synchronous exception cause and slot (ECALL and EBREAK issue alone: slot 0)
//  - cg_rvc:    compressed or not x slot
//  - cg_dc:     D-cache operations on AXI memory: load, store, AMO, LR, SC succeeded or failed,
//               cbo.clean/flush/inval, whole-cache clean/invalidate/flush (mcachectl writes);
//               register operands are read from the reference model before the record's check
//  - cg_lsu_dc: AXI-memory loads next to the instruction retired before them (program order):
//               a load whose base is the previous AXI-memory load's result (pointer chain) and
//               an independent load behind an AXI-memory load, each retired within two cycles
//               of it (the load-use distance of a chain of hits) or eight or more cycles later
//               (a miss or fill wait between them); a load of
//               the word the previous store wrote, fully covered or partly; a load retired in
//               one cycle with a divide (paired with it); a load of the word of the AMO, LR or
//               SC before it and of the block of the cache-block operation before it; a load
//               executed again after an interrupt was taken at it
//  - cg_sys:    AMOs, LR, SC success and failure; NMI taken right after a device access or an
//               AMO retired (it waited for the performed access) or elsewhere; external
//               interrupts, nested external interrupts, an interrupt ending WFI, PMP access
//               faults in U-mode (fetch, load, store) and with MPRV; the bins of features whose
//               RTL is not in this tree yet are ignore_bins (see the test plan)
//  - cg_smepmp, cg_smepmp_nomatch: Smepmp encodings under MML per privilege and access kind,
//               accesses without a matching entry under MML and MMWP (ib_smepmp_cov)
//  - cg_ifetch: events of the AXI instruction master (ib_ifetch_monitor): line fill, uncached
//               transfer from the device region and from AXI memory (I-cache disabled), error
//               on the critical and on a later beat, a response overtaking an older read, two
//               or more reads outstanding, expiry, first beat in the expiry cycle, late
//               response ended
class ib_coverage;

  typedef enum int {
    FWD_ME0 = 0,
    FWD_ME1 = 1,
    FWD_WB0 = 2,
    FWD_WB1 = 3,
    FWD_RF  = 4
  } fwd_e;

  // Sampled values
  int slot;
  int raw_dist;
  int prod_cls;
  int fwd_src;
  int taken;
  int backward;
  int redirect;
  int rvc;

  // Pair code: 16 * class of slot 0 + class of slot 1 (ib_insn_info classes: 1 ALU, 2 branch,
  // 3 jump, 4 load, 5 store, 6 multiply, 7 divide).
  int pair_code;

  ib_smepmp_cov smepmp;  // cg_smepmp, cg_smepmp_nomatch

  covergroup cg_pair;
    cp_pair: coverpoint pair_code {
      bins alu_alu = {8'h11};
      bins alu_br = {8'h12};
      bins alu_jmp = {8'h13};
      bins alu_load = {8'h14};
      bins alu_store = {8'h15};
      bins alu_mul = {8'h16};
      bins alu_div = {8'h17};
      bins br_alu = {8'h21};
      bins br_load = {8'h24};
      bins br_store = {8'h25};
      bins br_mul = {8'h26};
      bins jmp_alu = {8'h31};
      bins jmp_load = {8'h34};
      bins jmp_store = {8'h35};
      bins jmp_mul = {8'h36};
      bins load_alu = {8'h41};
      bins load_br = {8'h42};
      bins load_jmp = {8'h43};
      bins load_mul = {8'h46};
      bins load_div = {8'h47};
      bins store_alu = {8'h51};
      bins store_br = {8'h52};
      bins store_jmp = {8'h53};
      bins store_mul = {8'h56};
      bins store_div = {8'h57};
      bins mul_alu = {8'h61};
      bins mul_br = {8'h62};
      bins mul_jmp = {8'h63};
      bins mul_load = {8'h64};
      bins mul_store = {8'h65};
      bins div_alu = {8'h71};
      bins div_br = {8'h72};
      bins div_jmp = {8'h73};
      bins div_load = {8'h74};
      bins div_store = {8'h75};
      // Impossible by the pairing rules: a divide is not paired behind a control transfer (or a
      // predicted-taken slot 0), because it holds EX while it iterates and the transfer beside
      // it would resolve only when the divide ends. A hit stops the test.
      illegal_bins br_div = {8'h27};
      illegal_bins jmp_div = {8'h37};
    }
  endgroup

  covergroup cg_hazard;
    cp_dist: coverpoint raw_dist {bins d[] = {[0 : 3]};}
    cp_prod: coverpoint prod_cls {
      bins alu = {1};
      bins jmp = {3};
      bins load = {4};
      bins mul = {6};
      bins div = {7};
      bins csr = {8};
    }
    x_hazard: cross cp_dist, cp_prod;
  endgroup

  covergroup cg_fwd;
    cp_src: coverpoint fwd_src {bins s[] = {[0 : 4]};}
    cp_slot: coverpoint slot {bins s[] = {[0 : 1]};}
    x_fwd: cross cp_src, cp_slot;
  endgroup

  covergroup cg_branch;
    cp_taken: coverpoint taken {bins t[] = {[0 : 1]};}
    cp_back: coverpoint backward {bins b[] = {[0 : 1]};}
    cp_redirect: coverpoint redirect {bins r[] = {[0 : 1]};}
    cp_slot: coverpoint slot {bins s[] = {[0 : 1]};}
    x_dir: cross cp_taken, cp_back;
    x_redirect: cross cp_taken, cp_redirect;
    x_slot: cross cp_taken, cp_slot;
  endgroup

  // Trap code: 2 * cause + slot.
  int trap_code;

  covergroup cg_trap;
    cp_trap: coverpoint trap_code {
      bins fetch_access_s0 = {2};
      bins fetch_access_s1 = {3};
      bins illegal_s0 = {4};
      bins illegal_s1 = {5};
      bins breakpoint_s0 = {6};
      bins load_misaligned_s0 = {8};
      bins load_misaligned_s1 = {9};
      bins load_access_s0 = {10};
      bins load_access_s1 = {11};
      bins store_misaligned_s0 = {12};
      bins store_misaligned_s1 = {13};
      bins store_access_s0 = {14};
      bins store_access_s1 = {15};
      bins ecall_u_s0 = {16};
      bins ecall_m_s0 = {22};
    }
  endgroup

  // D-cache operation code (see the header)
  int dc_op;

  covergroup cg_dc;
    cp_dc: coverpoint dc_op {
      bins load = {1};
      bins store = {2};
      bins amo = {3};
      bins lr = {4};
      bins sc_ok = {5};
      bins sc_fail = {6};
      bins cbo_clean = {7};
      bins cbo_flush = {8};
      bins cbo_inval = {9};
      bins whole_clean = {10};
      bins whole_inval = {11};
      bins whole_flush = {12};
    }
  endgroup

  // AXI-memory load cases (cg_lsu_dc, see the header).
  typedef enum int {
    LSU_CHAIN_NEAR = 1,
    LSU_CHAIN_FAR  = 2,
    LSU_LDLD_NEAR  = 3,
    LSU_LDLD_FAR   = 4,
    LSU_ST_FULL    = 5,
    LSU_ST_PART    = 6,
    LSU_DIV_PAIR   = 7,
    LSU_AMO_LD     = 8,
    LSU_CBO_LD     = 9,
    LSU_INTR_LD    = 10
  } lsu_e;
  int                           lsu_code;

  // The instruction retired before (cg_lsu_dc): an AXI-memory load (its rd and cycle), a store
  // (word and lanes), an AMO/LR/SC (word) or cache-block operation (block) on AXI memory, a
  // divide in slot 0 of this cycle; the pcs before which interrupts were taken.
  local bit                     pv_load;
  local bit              [ 4:0] pv_rd;
  local longint unsigned        pv_cycle;
  local bit                     pv_store;
  local bit              [31:0] pv_word;
  local bit              [ 3:0] pv_be;
  local bit                     pv_amo;
  local bit                     pv_cbo;
  local bit                     div_s0;
  local longint unsigned        div_cycle;
  local bit                     intr_pcs[int unsigned];  // interrupts taken before these pcs

  covergroup cg_lsu_dc;
    cp_lsu: coverpoint lsu_code {
      bins chain_near = {LSU_CHAIN_NEAR};
      bins chain_far = {LSU_CHAIN_FAR};
      bins ld_ld_near = {LSU_LDLD_NEAR};
      bins ld_ld_far = {LSU_LDLD_FAR};
      bins st_ld_full = {LSU_ST_FULL};
      bins st_ld_partial = {LSU_ST_PART};
      bins div_pair = {LSU_DIV_PAIR};
      bins amo_ld = {LSU_AMO_LD};
      bins cbo_ld = {LSU_CBO_LD};
      bins intr_ld = {LSU_INTR_LD};
    }
  endgroup

  // System events (cg_sys).
  typedef enum int {
    SYS_AMO           = 1,
    SYS_LR            = 2,
    SYS_SC_OK         = 3,
    SYS_SC_FAIL       = 4,
    SYS_NMI_AFTER_DEV = 5,
    SYS_NMI_AFTER_AMO = 6,
    SYS_NMI_OTHER     = 7,
    SYS_EXT_INTR      = 10,
    SYS_EXT_NESTED    = 11,
    SYS_WFI_WAKE      = 12,
    SYS_PMP_U_FETCH   = 13,
    SYS_PMP_U_LOAD    = 14,
    SYS_PMP_U_STORE   = 15,
    SYS_PMP_MPRV      = 16
  } sys_e;
  int sys_code;

  covergroup cg_sys;
    cp_sys: coverpoint sys_code {
      bins amo = {SYS_AMO};
      bins lr = {SYS_LR};
      bins sc_ok = {SYS_SC_OK};
      bins sc_fail = {SYS_SC_FAIL};
      bins nmi_after_dev = {SYS_NMI_AFTER_DEV};
      bins nmi_after_amo = {SYS_NMI_AFTER_AMO};
      bins nmi_other = {SYS_NMI_OTHER};
      // Interrupt controller and PMP checks: not in this RTL yet (irq_rand and rand_pmp are
      // known failing); these become bins when they are.
      ignore_bins ext_intr = {SYS_EXT_INTR};
      ignore_bins ext_nested = {SYS_EXT_NESTED};
      ignore_bins wfi_wake = {SYS_WFI_WAKE};
      ignore_bins pmp_u_fetch = {SYS_PMP_U_FETCH};
      ignore_bins pmp_u_load = {SYS_PMP_U_LOAD};
      ignore_bins pmp_u_store = {SYS_PMP_U_STORE};
      ignore_bins pmp_mprv = {SYS_PMP_MPRV};
    }
  endgroup

  local bit [31:0] sys_prev_pc;  // last retired instruction: next pc, kind of access
  local bit sys_prev_dev;
  local bit sys_prev_amo;
  local bit sys_prev_wfi;
  local int sys_open[$];  // open traps: 1 external interrupt, 0 other

  local function void sys(int code);
    sys_code = code;
    cg_sys.sample();
  endfunction

  local function void sample_sys(ib_pkg::ib_retire_t r);
    if (r.kind == ib_pkg::RET_INTR) begin
      if (r.nmi) begin
        if (r.pc == sys_prev_pc && sys_prev_dev) sys(SYS_NMI_AFTER_DEV);
        else if (r.pc == sys_prev_pc && sys_prev_amo) sys(SYS_NMI_AFTER_AMO);
        else sys(SYS_NMI_OTHER);
      end else begin
        bit ext = r.cause[30:0] >= 16;
        if (ext) sys((sys_open.size() != 0 && sys_open[$] == 1) ? SYS_EXT_NESTED : SYS_EXT_INTR);
        if (r.pc == sys_prev_pc && sys_prev_wfi) sys(SYS_WFI_WAKE);
        sys_open.push_back(ext);
      end
      sys_prev_dev = 1'b0;
      sys_prev_amo = 1'b0;
      return;
    end
    if (r.kind == ib_pkg::RET_EXC) begin
      if (r.priv == ib_isa_pkg::PRIV_U && r.cause == 1) sys(SYS_PMP_U_FETCH);
      if (r.priv == ib_isa_pkg::PRIV_U && r.cause == 5) sys(SYS_PMP_U_LOAD);
      if (r.priv == ib_isa_pkg::PRIV_U && r.cause == 7) sys(SYS_PMP_U_STORE);
      sys_open.push_back(0);
      return;
    end
    if (r.kind != ib_pkg::RET_INSN) return;
    sys_prev_pc = r.next_pc;
    sys_prev_wfi = r.insn == 32'h1050_0073;
    sys_prev_amo = r.insn[6:0] == 7'h2f && r.insn[31:27] != 5'h02 && r.insn[31:27] != 5'h03;
    sys_prev_dev = r.mem_valid && ib_pkg::ib_region(ib_pkg::IbCfgDefault, r.mem_addr)
        inside {ib_pkg::REGION_PERIPH, ib_pkg::REGION_LOCAL};
    if (r.insn == 32'h3020_0073 && sys_open.size() != 0) void'(sys_open.pop_back());
    if (r.insn[6:0] == 7'h2f) begin
      case (r.insn[31:27])
        5'h02:   sys(SYS_LR);
        5'h03:   sys(r.mem_valid ? SYS_SC_OK : SYS_SC_FAIL);
        default: sys(SYS_AMO);
      endcase
    end
  endfunction

  // Instruction-master event (ib_ifetch_monitor), one of IF_* below.
  int ifetch_ev;

  typedef enum int {
    IF_FILL         = 0,
    IF_UNC_DEV      = 1,
    IF_UNC_MEM      = 2,
    IF_ERR_CRIT     = 3,
    IF_ERR_LATER    = 4,
    IF_REORDER      = 5,
    IF_OUTSTANDING2 = 6,
    IF_EXPIRY       = 7,
    IF_EXPIRY_BEAT  = 8,
    IF_LATE_DONE    = 9
  } ifetch_ev_e;

  covergroup cg_ifetch;
    cp_ev: coverpoint ifetch_ev {
      bins fill = {IF_FILL};
      bins uncached_dev = {IF_UNC_DEV};
      bins uncached_mem = {IF_UNC_MEM};
      bins err_crit = {IF_ERR_CRIT};
      bins err_later = {IF_ERR_LATER};
      bins reorder = {IF_REORDER};
      bins outstanding2 = {IF_OUTSTANDING2};
      bins expiry = {IF_EXPIRY};
      bins expiry_beat = {IF_EXPIRY_BEAT};
      bins late_done = {IF_LATE_DONE};
    }
  endgroup

  covergroup cg_rvc;
    cp_rvc: coverpoint rvc {bins r[] = {[0 : 1]};}
    cp_slot: coverpoint slot {bins s[] = {[0 : 1]};}
    x_rvc: cross cp_rvc, cp_slot;
  endgroup

  // Producer of each register: retirement index, cycle, slot and class.
  local longint unsigned wr_idx     [32];
  local longint unsigned wr_cycle   [32];
  local int              wr_slot    [32];
  local int              wr_cls     [32];
  local bit              wr_valid   [32];
  local longint unsigned idx;
  // Last conditional branch, waiting for the next retirement to see the gap.
  local bit              br_pending;
  local longint unsigned br_cycle;
  local int              br_slot;
  local int              br_taken;
  local int              br_back;
  // Classes of slot 0 retired this cycle
  local longint unsigned s0_cycle;
  local int              s0_cls;
  local bit              s0_valid;

  local function bit is_axi(bit [31:0] a);
    return ib_pkg::ib_region(ib_pkg::IbCfgDefault, a) == ib_pkg::REGION_AXIMEM;
  endfunction

  local function void lsu_sample(int c);
    lsu_code = c;
    cg_lsu_dc.sample();
  endfunction

  // One retired instruction (after dc_code, before its own record is applied to the model).
  local function void sample_lsu(int s, ib_pkg::ib_retire_t r, ib_insn_info d,
                                 longint unsigned cyc);
    bit ld = (d.cls == ib_insn_info::CL_LOAD) && r.mem_valid && !r.mem_we && is_axi(r.mem_addr);
    bit [31:0] rs1 = ib_ref_dpi_pkg::ib_ref_get_reg(32'(r.insn[19:15]));
    if (ld) begin
      bit [31:0] w = r.mem_addr & ~32'h3;
      if (pv_load && !d.rvc && r.insn[19:15] == pv_rd && pv_rd != 0)
        lsu_sample(
            (cyc - pv_cycle <= 2) ? LSU_CHAIN_NEAR : (cyc - pv_cycle >= 8) ? LSU_CHAIN_FAR : 0);
      else if (pv_load)
        lsu_sample(
            (cyc - pv_cycle <= 2) ? LSU_LDLD_NEAR : (cyc - pv_cycle >= 8) ? LSU_LDLD_FAR : 0);
      if (pv_store && pv_word == w && (pv_be & r.mem_be) != 0)
        lsu_sample(((r.mem_be & ~pv_be) == 0) ? LSU_ST_FULL : LSU_ST_PART);
      if (pv_amo && pv_word == w) lsu_sample(LSU_AMO_LD);
      if (pv_cbo && pv_word == (w & ~32'h1f)) lsu_sample(LSU_CBO_LD);
      if (s == 1 && div_s0 && div_cycle == cyc) lsu_sample(LSU_DIV_PAIR);
      if (intr_pcs.exists(int'(r.pc))) begin
        lsu_sample(LSU_INTR_LD);
        intr_pcs.delete(int'(r.pc));
      end
    end
    if (s == 0 && d.cls == ib_insn_info::CL_DIV) begin
      div_s0    = 1'b1;
      div_cycle = cyc;
    end else if (s == 1 && d.cls == ib_insn_info::CL_DIV && pv_load && pv_cycle == cyc) begin
      lsu_sample(LSU_DIV_PAIR);
    end
    pv_load  = ld;
    pv_rd    = r.rd;
    pv_cycle = cyc;
    pv_store = (d.cls == ib_insn_info::CL_STORE) && r.mem_valid && r.mem_we && is_axi(r.mem_addr);
    pv_word  = r.mem_addr & ~32'h3;
    pv_be    = r.mem_be;
    pv_amo   = (dc_op >= 3 && dc_op <= 6);
    pv_cbo   = (dc_op >= 7 && dc_op <= 9);
    if (pv_amo) pv_word = rs1 & ~32'h3;
    if (pv_cbo) pv_word = rs1 & ~32'h1f;
  endfunction

  function new();
    cg_lsu_dc = new();
    cg_pair   = new();
    cg_hazard = new();
    cg_fwd    = new();
    cg_branch = new();
    cg_trap   = new();
    cg_rvc    = new();
    cg_dc     = new();
    cg_sys    = new();
    smepmp    = new();
    cg_ifetch = new();
  endfunction

  // D-cache operation of a retired instruction, or 0.
  local function int dc_code(ib_pkg::ib_retire_t r);
    bit [31:0] rs1 = ib_ref_dpi_pkg::ib_ref_get_reg(32'(r.insn[19:15]));
    bit        axi_rs1 = ib_pkg::ib_region(ib_pkg::IbCfgDefault, rs1) == ib_pkg::REGION_AXIMEM;
    bit [ 4:0] f5 = r.insn[31:27];
    if (r.insn[1:0] == 2'b11 && r.insn[6:0] == 7'h2f && r.insn[14:12] == 3'b010 && axi_rs1) begin
      if (f5 == 5'h02) return 4;
      if (f5 == 5'h03) return (r.rd_wdata == 0) ? 5 : 6;
      return 3;
    end
    if (r.insn[6:0] == 7'h0f && r.insn[14:12] == 3'b010 && axi_rs1) begin
      case (r.insn[31:20])
        12'h001: return 7;
        12'h002: return 8;
        12'h000: return 9;
        default: return 0;
      endcase
    end
    if (r.insn[6:0] == 7'h73 && r.insn[31:20] == 12'h7c0 && r.insn[14:12] == 3'b001) begin
      case (rs1[6:4])
        3'd2:    return 10;
        3'd3:    return 11;
        3'd4:    return 12;
        default: return 0;
      endcase
    end
    if (r.mem_valid && ib_pkg::ib_region(ib_pkg::IbCfgDefault, r.mem_addr) == ib_pkg::REGION_AXIMEM)
      return r.mem_we ? 2 : 1;
    return 0;
  endfunction

  function void sample_ifetch(ifetch_ev_e e);
    ifetch_ev = e;
    cg_ifetch.sample();
  endfunction

  function void reset();
    for (int r = 0; r < 32; r++) wr_valid[r] = 1'b0;
    br_pending = 1'b0;
    s0_valid   = 1'b0;
    pv_load    = 1'b0;
    pv_store   = 1'b0;
    pv_amo     = 1'b0;
    pv_cbo     = 1'b0;
    div_s0     = 1'b0;
    intr_pcs.delete();
    sys_open.delete();
    sys_prev_dev = 1'b0;
    sys_prev_amo = 1'b0;
    sys_prev_wfi = 1'b0;
  endfunction

  local function void sample_src(bit [4:0] r, longint unsigned cyc, int s);
    if (r == 0 || !wr_valid[r]) return;
    if (idx - wr_idx[r] - 1 <= 3) begin
      raw_dist = int'(idx - wr_idx[r] - 1);
      prod_cls = wr_cls[r];
      cg_hazard.sample();
    end
    slot = s;
    case (cyc - wr_cycle[r])
      0:       return;  // same cycle: not a forwarding case
      1:       fwd_src = (wr_slot[r] == 0) ? FWD_ME0 : FWD_ME1;
      2:       fwd_src = (wr_slot[r] == 0) ? FWD_WB0 : FWD_WB1;
      default: fwd_src = FWD_RF;
    endcase
    cg_fwd.sample();
  endfunction

  // One retirement record of slot s in cycle cyc.
  function void sample (int s, ib_pkg::ib_retire_t r, longint unsigned cyc);
    ib_insn_info d;
    smepmp.sample(r);
    sample_sys(r);
    if (br_pending && cyc != br_cycle) begin
      redirect = (cyc - br_cycle >= 3);
      slot     = br_slot;
      taken    = br_taken;
      backward = br_back;
      cg_branch.sample();
      br_pending = 1'b0;
    end
    if (r.kind == ib_pkg::RET_EXC) begin
      trap_code = 2 * int'(r.cause) + s;
      cg_trap.sample();
      pv_load  = 1'b0;
      pv_store = 1'b0;
      pv_amo   = 1'b0;
      pv_cbo   = 1'b0;
      return;
    end
    if (r.kind == ib_pkg::RET_INTR) begin
      if (!r.nmi) intr_pcs[int'(r.pc)] = 1'b1;
      pv_load  = 1'b0;
      pv_store = 1'b0;
      pv_amo   = 1'b0;
      pv_cbo   = 1'b0;
    end
    if (r.kind != ib_pkg::RET_INSN) return;
    d = ib_insn_info::decode(r.insn);
    idx++;
    slot = s;
    rvc  = d.rvc;
    cg_rvc.sample();
    dc_op = dc_code(r);
    if (dc_op != 0) cg_dc.sample();
    sample_lsu(s, r, d, cyc);
    if (s == 0) begin
      s0_cycle = cyc;
      s0_cls   = d.cls;
      s0_valid = 1'b1;
    end else if (s0_valid && s0_cycle == cyc) begin
      pair_code = 16 * s0_cls + int'(d.cls);
      cg_pair.sample();
    end
    if (d.rs1_used) sample_src(d.rs1, cyc, s);
    if (d.rs2_used && d.rs2 != d.rs1) sample_src(d.rs2, cyc, s);
    if (d.cls == ib_insn_info::CL_BR) begin
      bit [31:0] fall = r.pc + (d.rvc ? 2 : 4);
      br_taken   = (r.next_pc != fall);
      br_back    = d.backward;
      br_slot    = s;
      br_pending = 1'b1;
      br_cycle   = cyc;
    end
    if (r.rd_we && r.rd != 0) begin
      wr_valid[r.rd] = 1'b1;
      wr_idx[r.rd]   = idx;
      wr_cycle[r.rd] = cyc;
      wr_slot[r.rd]  = s;
      wr_cls[r.rd]   = d.cls;
    end
  endfunction

endclass : ib_coverage
