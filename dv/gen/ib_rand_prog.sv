// ib_rand_prog: constrained-random program generator. Emits machine code (ib_insn_enc) into an
// ib_mem_image at the ITCM base, using $urandom (randomize() is too slow under Verilator).
// Layout: a jump over the trap handler; the handler, which skips the trapping instruction (2 or
// 4 bytes, from the low bits of the halfword at mepc) and returns; initialization of mtvec, the
// reserved base registers and every pool register; random segments; the end (a store of 1 to
// the tohost word, then a self-loop). Segments: ALU dependency chains (RAW distance 0..3),
// loads and stores in DTCM with load-use and store-to-load forwarding, multiplies with an
// immediate consumer and divides with zero, overflow, small and large operands, forward branches
// with random directions, bounded backward loops, calls and returns (nested through x1 and x5),
// indirect jumps, compressed mixes, CSR accesses, exceptions (ECALL, EBREAK, C.EBREAK, illegal
// 16- and 32-bit encodings, misaligned loads and stores, access faults, an instruction access
// fault in slot 1), pairing patterns, and pairs lined up in IS behind a CSR read (which issues
// alone) or a long divide (which holds EX): load or store + divide, store + multiply, jump +
// multiply or store.
// Slot 1 fetch fault: with itcm_end set, a stub in the last 16 bytes of the ITCM holds a long
// divide, a compressed move that reads its result (so it waits in IS slot 0) and the first half of
// a 32-bit instruction whose second half lies past the end; the instruction access fault (mtval =
// its pc + 2) pairs behind the move. The handler resumes a fetch fault at x28.
// FP (fp_en): FP-unit ops of every kind mixed into the stream (see the knobs).
// AXI memory (axi_base != 0): segments of loads, stores, AMOs, LR/SC, cache-block operations,
// fences and AXI device accesses on a working set larger than the D-cache: axi_aliases windows
// of axi_window bytes at a stride of one cache way (every window maps to the same sets, so the
// set overflows and dirty lines are evicted while later accesses hit or miss) and a linear
// region of axi_linear bytes; whole-cache clean, flush or invalidate with the DC_BUSY poll; a
// stretch with the D-cache disabled after a flush. The working set is initialized in the image
// (AXI memory model and reference model alike); the program ends with a whole-cache flush.
// Reserved registers: x8 and x31 hold the data base, x26/x27 belong to the handler, x28 holds the
// resume address of a fetch fault, x29 holds an unmapped address, x30 counts loops.
class ib_rand_prog;

  typedef ib_insn_enc E;

  // Knobs
  bit [31:0] base = 32'h0000_0000;  // ITCM address of the program
  bit [31:0] limit_bytes = 32'h2000;  // room for the program
  bit [31:0] data_base = 32'h1000_0800;  // x8 and x31; data accesses in +-2 KiB
  bit [31:0] tohost_addr = 32'h1000_1000;
  bit [31:0] fault_addr = 32'h3000_0000;  // unmapped: access fault
  bit [31:0] itcm_end = 32'h0;  // end of the ITCM: slot 1 fetch-fault stub (0: none)
  int unsigned n_segments = 200;
  bit allow_exc = 1'b1;
  bit allow_rvc = 1'b1;
  bit code_loads = 1'b1;  // loads from the code itself (ITCM programs)
  // Segment weights
  int unsigned w_alu = 20;
  int unsigned w_mem = 16;
  int unsigned w_muldiv = 8;
  int unsigned w_brfwd = 10;
  int unsigned w_loop = 5;
  int unsigned w_call = 4;
  int unsigned w_jalr = 3;
  int unsigned w_rvc = 10;
  int unsigned w_csr = 5;
  int unsigned w_exc = 5;
  int unsigned w_pair = 12;
  int unsigned w_lineup = 6;
  // AXI memory and the D-cache (axi_base = 0: none)
  bit [31:0] axi_base = 32'h0;
  bit [31:0] axi_dev = 32'h6000_0000;  // AXI device region (0: no device accesses)
  int unsigned axi_way = 32'h2000;  // bytes of one cache way (alias stride)
  int unsigned axi_aliases = 8;  // windows mapping to the same sets
  int unsigned axi_window = 512;  // bytes per window (< 2 KiB)
  int unsigned axi_linear = 32'hc000;  // linear region after the windows
  int unsigned w_axi = 0;  // loads and stores
  int unsigned w_axi_amo = 0;  // AMOs and LR/SC
  int unsigned w_cbo = 0;  // cache-block operations and fences
  int unsigned w_whole = 0;  // whole-cache operations, D-cache disabled stretches
  bit allow_inval = 1'b1;  // cbo.inval and invalidate-all (dirty data dropped)
  // Dense load-store segments (w_axi_dense, with axi_ptrs): back-to-back memory operations with
  // no filler between them on two data windows that map to the same sets and on a pointer area
  // of axi_ptrs bytes in every alias window (from window offset axi_window; every word holds the
  // address of a doubleword of some pointer area, so `lw p, 0(p)` chains are dependent loads
  // that hit and miss at random): chains, loads behind loads of the same set, stores followed by
  // loads of the same word (full and partial overlap), loads paired with a long divide or a
  // multiply in EX, loads behind a branch or a faulting load (flushed after their read), AMOs and
  // LR/SC with a load of their word right behind, cache-block operations and FENCE between a
  // store and a load of the block. Only pointer values are written into the pointer areas.
  int unsigned axi_ptrs = 0;
  int unsigned w_axi_dense = 0;
  // System features, all off by default (the programs of the base profiles do not change):
  // NMI handler (MNRET) at nmi_vector with mnstatus.NMIE set (0: none); random PMP entries at
  // the start (pmp_en, pmp_regions entries; entry 0 covers the program with R and X); segment
  // weights for AMOs and LR/SC in the data window, peripheral-port accesses, privilege
  // switches (M to U by MRET; ECALL from U returns in M), MPRV loads and stores, PMP rewrites.
  bit [31:0] nmi_vector = 32'h0;
  bit irq_en = 1'b0;  // the trap handler returns from interrupts unchanged
  bit pmp_en = 1'b0;
  int unsigned pmp_regions = 16;
  bit [31:0] periph_base = 32'h4000_0000;
  int unsigned w_amo = 0;
  int unsigned w_dev = 0;
  int unsigned w_priv = 0;
  int unsigned w_mprv = 0;
  int unsigned w_pmp = 0;
  // Smepmp (with pmp_en): mseccfg.MML and MMWP set at the start (sticky), RLB set at the start
  // and kept (sec_rlb) or cleared once the entries are set; entry 0 (the code) is then a locked
  // shared-code rule (M read/execute, U execute) and entry 1 a locked M-mode read/write NA4 on
  // tohost; random entries and rewrites use entries 2 and up. w_seccfg: segments that set or
  // clear RLB and try to clear MML and MMWP.
  bit sec_mml = 1'b0;
  bit sec_mmwp = 1'b0;
  bit sec_rlb = 1'b0;
  int unsigned w_seccfg = 0;
  // Interrupts (with irq_en): the interrupt-controller page at irq_page with irq_sources
  // sources, written at the start from irq_init (address, data pairs), then MER, mie.MEIE and
  // mstatus.MIE set; vectored mtvec with a jump table (irq_vectored); a nesting interrupt
  // handler that saves mepc and mstatus on a stack at irq_stack (x25) and re-enables MIE for
  // irq_window instructions (irq_nest); segments: register writes (source 0, the wake-up source,
  // keeps its enable, mode and priority), register reads, MIE off and on, WFI. The nesting
  // handler reads VECTOR, and HIGHEST after it with irq_rd_high (with MIE clear: the request
  // presented then is another source, above the level of the one taken).
  bit [31:0] irq_page = 32'h0;
  bit irq_rd_high = 1'b0;
  int unsigned irq_sources = 64;
  bit [31:0] irq_init[$];
  bit irq_vectored = 1'b0;
  bit irq_nest = 1'b0;
  bit [31:0] irq_stack = 32'h1000_1800;
  int unsigned irq_window = 6;
  bit [3:0] irq_prio0 = 4'd1;  // priority of source 0 (kept by the writes)
  bit irq_mode0 = 1'b0;
  int unsigned w_irqreg = 0;
  int unsigned w_irqread = 0;
  int unsigned w_mie = 0;
  int unsigned w_wfi = 0;
  // RV32F (fp_en, a configuration with the FP unit): mstatus.FS set to Initial, frm and every FP
  // register loaded with special or random values at the start; segment weights for FP-to-FP
  // chains beside integer work and around FDIV/FSQRT (w_fp), FP-to-integer and integer-to-FP
  // (w_fp_int), FLW into FP ops, FP results into FSW, C.FLW/C.FSW (w_fp_mem), fflags/frm/fcsr
  // accesses behind FP ops (w_fp_csr), FP registers reloaded with special values (w_fp_special),
  // FS Off, reserved-rm and reserved-frm traps (w_fp_exc, with allow_exc).
  bit fp_en = 1'b0;
  int unsigned w_fp = 0;
  int unsigned w_fp_int = 0;
  int unsigned w_fp_mem = 0;
  int unsigned w_fp_csr = 0;
  int unsigned w_fp_special = 0;
  int unsigned w_fp_exc = 0;

  ib_mem_image img;
  bit [31:0] pc;
  int unsigned n_insn;

  // Labels and fixups
  typedef enum int {
    FX_B,
    FX_J,
    FX_CB,
    FX_CJ,
    FX_PCREL
  } fx_e;
  typedef struct {
    fx_e       kind;
    bit [31:0] at;      // address of the instruction to patch (FX_PCREL: the addi)
    bit [31:0] ref_pc;  // FX_PCREL: the auipc address
    int        label;
    bit [2:0]  f3;
    bit [4:0]  ra;
    bit [4:0]  rb;
  } fix_t;
  local bit   [31:0] label_addr[int];
  local int          n_labels;
  local fix_t        fixes                                                     [$];
  local bit   [ 4:0] recent                                                    [$];
  local bit   [ 4:0] pool                                                      [$];
  local bit          no_link;  // inside a call: x1 and x5 are not destinations
  local int          l_stub;  // label of the slot 1 fetch-fault stub

  function new();
    for (int r = 1; r < 32; r++) begin
      if (!(r == 8 || r == 26 || r == 27 || r == 28 || r == 29 || r == 30 || r == 31)) begin
        pool.push_back(5'(r));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Emission
  // ---------------------------------------------------------------------------------------------
  local function void e32(bit [31:0] w);
    img.write32(pc, w);
    pc += 4;
    n_insn++;
  endfunction

  local function void e16(bit [15:0] h);
    img.write16(pc, h);
    pc += 2;
    n_insn++;
  endfunction

  local function int new_label();
    return n_labels++;
  endfunction

  local function void bind_label(int l);
    label_addr[l] = pc;
  endfunction

  local function void fix(fx_e kind, int l, bit [2:0] f3 = 0, bit [4:0] ra = 0, bit [4:0] rb = 0,
                          bit [31:0] ref_pc = 0);
    fix_t f;
    f.kind   = kind;
    f.at     = pc;
    f.label  = l;
    f.f3     = f3;
    f.ra     = ra;
    f.rb     = rb;
    f.ref_pc = ref_pc;
    fixes.push_back(f);
  endfunction

  local function void finalize();
    foreach (fixes[i]) begin
      fix_t f = fixes[i];
      int   off = int'(label_addr[f.label]) - int'(f.at);
      case (f.kind)
        FX_B: img.write32(f.at, E::branch(f.f3, f.ra, f.rb, off));
        FX_J: img.write32(f.at, E::jal(f.ra, off));
        FX_CB: img.write16(f.at, E::c_bz(f.f3[0], f.ra, off));
        FX_CJ: img.write16(f.at, E::c_j(off));
        default: img.write32(f.at, E::addi(f.ra, f.ra, int'(label_addr[f.label]) - int'(f.ref_pc)));
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operand choice
  // ---------------------------------------------------------------------------------------------
  local function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  local function bit [4:0] pick_pool();
    return pool[$urandom%pool.size()];
  endfunction

  // A source: most often one of the last four destinations (RAW distance 0..3).
  local function bit [4:0] src();
    if (recent.size() != 0 && $urandom % 100 < 60) begin
      int unsigned d = $urandom % ((recent.size() < 4) ? recent.size() : 4);
      return recent[recent.size()-1-d];
    end
    return pick_pool();
  endfunction

  local function bit [4:0] dst();
    bit [4:0] r;
    do r = pick_pool(); while (no_link && (r == 1 || r == 5));
    return r;
  endfunction

  local function void wrote(bit [4:0] r);
    recent.push_back(r);
    if (recent.size() > 8) void'(recent.pop_front());
  endfunction

  // x9..x15 (compressed destination registers other than the base x8)
  local function bit [4:0] cdst();
    bit [4:0] r;
    do r = 5'(9 + $urandom % 7); while (no_link && r == 5);
    return r;
  endfunction

  local function bit [4:0] csrc();
    return 5'(8 + $urandom % 8);
  endfunction

  local function void li(bit [4:0] rd, bit [31:0] v);
    e32(E::li_hi(rd, v));
    e32(E::li_lo(rd, v));
  endfunction

  local function bit [31:0] rand_value();
    case ($urandom % 8)
      0:       return 32'h0;
      1:       return 32'hffff_ffff;
      2:       return 32'h8000_0000;
      3:       return 32'(urange(0, 31));
      4:       return 32'h7fff_ffff;
      default: return $urandom;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Single instructions
  // ---------------------------------------------------------------------------------------------
  // A random ALU instruction (base, Zba, Zbb, Zbs, Zbkb, Zicond) writing rd.
  local function void alu_into(bit [4:0] rd);
    bit          [4:0] a = src();
    bit          [4:0] b = src();
    bit          [4:0] sh = 5'($urandom);
    int unsigned       k = $urandom % 48;
    case (k)
      0:  e32(E::op(7'b0000000, 3'b000, rd, a, b));  // add
      1:  e32(E::op(7'b0100000, 3'b000, rd, a, b));  // sub
      2:  e32(E::op(7'b0000000, 3'b001, rd, a, b));  // sll
      3:  e32(E::op(7'b0000000, 3'b010, rd, a, b));  // slt
      4:  e32(E::op(7'b0000000, 3'b011, rd, a, b));  // sltu
      5:  e32(E::op(7'b0000000, 3'b100, rd, a, b));  // xor
      6:  e32(E::op(7'b0000000, 3'b101, rd, a, b));  // srl
      7:  e32(E::op(7'b0100000, 3'b101, rd, a, b));  // sra
      8:  e32(E::op(7'b0000000, 3'b110, rd, a, b));  // or
      9:  e32(E::op(7'b0000000, 3'b111, rd, a, b));  // and
      10: e32(E::op(7'b0010000, 3'b010, rd, a, b));  // sh1add
      11: e32(E::op(7'b0010000, 3'b100, rd, a, b));  // sh2add
      12: e32(E::op(7'b0010000, 3'b110, rd, a, b));  // sh3add
      13: e32(E::op(7'b0100000, 3'b111, rd, a, b));  // andn
      14: e32(E::op(7'b0100000, 3'b110, rd, a, b));  // orn
      15: e32(E::op(7'b0100000, 3'b100, rd, a, b));  // xnor
      16: e32(E::op(7'b0000101, 3'b110, rd, a, b));  // max
      17: e32(E::op(7'b0000101, 3'b111, rd, a, b));  // maxu
      18: e32(E::op(7'b0000101, 3'b100, rd, a, b));  // min
      19: e32(E::op(7'b0000101, 3'b101, rd, a, b));  // minu
      20: e32(E::op(7'b0110000, 3'b001, rd, a, b));  // rol
      21: e32(E::op(7'b0110000, 3'b101, rd, a, b));  // ror
      22: e32(E::op(7'b0100100, 3'b001, rd, a, b));  // bclr
      23: e32(E::op(7'b0100100, 3'b101, rd, a, b));  // bext
      24: e32(E::op(7'b0110100, 3'b001, rd, a, b));  // binv
      25: e32(E::op(7'b0010100, 3'b001, rd, a, b));  // bset
      26: e32(E::op(7'b0000100, 3'b100, rd, a, b));  // pack
      27: e32(E::op(7'b0000100, 3'b111, rd, a, b));  // packh
      28: e32(E::op(7'b0000111, 3'b101, rd, a, b));  // czero.eqz
      29: e32(E::op(7'b0000111, 3'b111, rd, a, b));  // czero.nez
      30: e32(E::i_type(int'(urange(0, 4095)) - 2048, a, 3'b000, rd, E::OpImm));  // addi
      31: e32(E::i_type(int'(urange(0, 4095)) - 2048, a, 3'b010, rd, E::OpImm));  // slti
      32: e32(E::i_type(int'(urange(0, 4095)) - 2048, a, 3'b011, rd, E::OpImm));  // sltiu
      33: e32(E::i_type(int'(urange(0, 4095)) - 2048, a, 3'b100, rd, E::OpImm));  // xori
      34: e32(E::i_type(int'(urange(0, 4095)) - 2048, a, 3'b110, rd, E::OpImm));  // ori
      35: e32(E::i_type(int'(urange(0, 4095)) - 2048, a, 3'b111, rd, E::OpImm));  // andi
      36: e32(E::op_imm_f({7'b0000000, sh}, 3'b001, rd, a));  // slli
      37: e32(E::op_imm_f({7'b0000000, sh}, 3'b101, rd, a));  // srli
      38: e32(E::op_imm_f({7'b0100000, sh}, 3'b101, rd, a));  // srai
      39: e32(E::op_imm_f({7'b0110000, sh}, 3'b101, rd, a));  // rori
      40: begin  // bclri, bexti, binvi, bseti
        bit          [6:0] f7s              [4] = '{7'b0100100, 7'b0100100, 7'b0110100, 7'b0010100};
        bit          [2:0] f3s              [4] = '{3'b001, 3'b101, 3'b001, 3'b001};
        int unsigned       j = $urandom % 4;
        e32(E::op_imm_f({f7s[j], sh}, f3s[j], rd, a));
      end
      41: begin  // clz, ctz, cpop, sext.b, sext.h
        bit [11:0] f12s[5] = '{12'h600, 12'h601, 12'h602, 12'h604, 12'h605};
        e32(E::op_imm_f(f12s[$urandom%5], 3'b001, rd, a));
      end
      42: e32(E::op_imm_f(12'h698, 3'b101, rd, a));  // rev8
      43: e32(E::op_imm_f(12'h287, 3'b101, rd, a));  // orc.b
      44: e32(E::op_imm_f(12'h687, 3'b101, rd, a));  // brev8
      45: e32(E::op_imm_f(12'h08f, ($urandom % 2) ? 3'b001 : 3'b101, rd, a));  // zip, unzip
      46: e32(E::op(7'b0000100, 3'b100, rd, a, 5'd0));  // zext.h
      default: begin
        if ($urandom % 2) e32(E::lui(rd, 20'($urandom)));
        else e32(E::auipc(rd, 20'($urandom)));
      end
    endcase
    wrote(rd);
  endfunction

  local function void alu();
    alu_into(dst());
  endfunction

  // A random compressed instruction without control transfer or memory access.
  local function void rvc_alu();
    bit [4:0] rd;
    case ($urandom % 8)
      0: begin
        rd = dst();
        e16(E::c_addi(rd, int'(urange(1, 31)) * (($urandom % 2) ? 1 : -1)));
      end
      1: begin
        rd = dst();
        e16(E::c_li(rd, int'(urange(0, 63)) - 32));
      end
      2: begin
        rd = dst();
        e16(E::c_mv(rd, src()));
      end
      3: begin
        rd = dst();
        e16(E::c_add(rd, src()));
      end
      4: begin
        rd = dst();
        e16(E::c_slli(rd, int'(urange(1, 31))));
      end
      5: begin
        rd = cdst();
        e16(E::c_shift_andi(2'($urandom % 2), rd, int'(urange(1, 31))));
      end
      6: begin
        rd = cdst();
        e16(E::c_shift_andi(2'b10, rd, int'(urange(0, 63)) - 32));
      end
      default: begin
        rd = cdst();
        e16(E::c_alu(2'($urandom), rd, csrc()));
      end
    endcase
    wrote(rd);
  endfunction

  local function void filler();
    if (allow_rvc && $urandom % 3 == 0) rvc_alu();
    else alu();
  endfunction

  // Aligned offset from the data base for an access of nbytes.
  local function int data_off(int unsigned nbytes);
    return (int'(urange(0, 4095)) - 2048) & ~(int'(nbytes) - 1);
  endfunction

  local function void load_at(int off, int unsigned lsz, bit uns, bit [4:0] rd);
    bit [2:0] f3 = (lsz == 1) ? 3'b000 : (lsz == 2) ? 3'b001 : 3'b010;
    if (uns && lsz < 4) f3[2] = 1'b1;
    e32(E::load(f3, rd, 5'd31, off));
    wrote(rd);
  endfunction

  local function void store_at(int off, int unsigned ssz, bit [4:0] rs);
    bit [2:0] f3 = (ssz == 1) ? 3'b000 : (ssz == 2) ? 3'b001 : 3'b010;
    e32(E::store(f3, rs, 5'd31, off));
  endfunction

  local function int unsigned rand_size();
    int unsigned s[3] = '{1, 2, 4};
    return s[$urandom%3];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Segments
  // ---------------------------------------------------------------------------------------------
  local function void seg_alu();
    repeat (urange(3, 8)) filler();
  endfunction

  local function void seg_mem();
    int offs[$];
    repeat (urange(
        1, 3
    )) begin
      int unsigned sz = rand_size();
      int          off = data_off(sz);
      store_at(off, sz, src());
      offs.push_back(off & ~3);
      if ($urandom % 3 == 0) filler();
    end
    repeat (urange(
        1, 3
    )) begin
      int unsigned sz = rand_size();
      bit [4:0] rd = dst();
      int off = ($urandom % 2) ? offs[$urandom % offs.size()] + int'(($urandom % 4) & ~(sz - 1))
                               : data_off(
          sz
      );
      if (off > 2047 - int'(sz)) off = 2048 - int'(sz) - 4;
      load_at(off & ~(int'(sz) - 1), sz, $urandom % 2, rd);
      // Load-use: the next instruction reads the loaded register.
      if ($urandom % 2) begin
        bit [4:0] d = dst();
        e32(E::op(7'b0000000, 3'b000, d, rd, src()));
        wrote(d);
      end
    end
    if ($urandom % 4 == 0) begin  // compressed load and store on the base x8
      int uoff = int'(urange(0, 31)) * 4;
      e16(E::c_sw(csrc(), 5'd8, uoff));
      begin
        bit [4:0] rd = cdst();
        e16(E::c_lw(rd, 5'd8, uoff));
        wrote(rd);
      end
    end
    if (code_loads && $urandom % 8 == 0) begin  // load from ITCM: the code itself
      bit [4:0] rd = dst();
      e32(E::auipc(rd, 20'h0));
      e32(E::load(3'b010, rd, rd, 0));
      wrote(rd);
    end
  endfunction

  local function void seg_muldiv();
    bit [4:0] rd = dst();
    if ($urandom % 2) begin
      e32(E::op(7'b0000001, 3'($urandom % 4), rd, src(), src()));  // mul, mulh, mulhsu, mulhu
      wrote(rd);
      if ($urandom % 2) begin  // multiply-use
        bit [4:0] d = dst();
        e32(E::op(7'b0000000, 3'b000, d, rd, src()));
        wrote(d);
      end else if ($urandom % 2) begin  // back-to-back multiplies
        bit [4:0] d = dst();
        e32(E::op(7'b0000001, 3'b000, d, src(), src()));
        wrote(d);
      end
    end else begin
      bit [4:0] a = dst();
      bit [4:0] b = dst();
      case ($urandom % 4)
        0: begin  // division by zero
          li(a, rand_value());
          e32(E::addi(b, 5'd0, 0));
        end
        1: begin  // overflow
          li(a, 32'h8000_0000);
          e32(E::addi(b, 5'd0, -1));
        end
        2: begin  // small operands: early out
          li(a, 32'(urange(0, 1000)));
          li(b, 32'(urange(1, 50)));
        end
        default: begin
          li(a, $urandom);
          li(b, rand_value());
        end
      endcase
      e32(E::op(7'b0000001, 3'(4 + $urandom % 4), rd, a, b));  // div, divu, rem, remu
      wrote(rd);
      if ($urandom % 2) begin
        bit [4:0] d = dst();
        e32(E::op(7'b0000000, 3'b000, d, rd, src()));
        wrote(d);
      end
    end
  endfunction

  local function void seg_brfwd();
    int l = new_label();
    bit [2:0] f3s[6] = '{3'b000, 3'b001, 3'b100, 3'b101, 3'b110, 3'b111};
    bit [4:0] a = src();
    bit [4:0] b = ($urandom % 5 == 0) ? a : src();
    if (allow_rvc && $urandom % 4 == 0) begin
      bit [4:0] c = csrc();
      fix(FX_CB, l, {2'b00, 1'($urandom)}, c);
      e16(16'h0);
    end else begin
      fix(FX_B, l, f3s[$urandom%6], a, b);
      e32(32'h0);
    end
    repeat (urange(1, 4)) filler();
    bind_label(l);
  endfunction

  local function void seg_loop();
    int l = new_label();
    e32(E::addi(5'd30, 5'd0, int'(urange(2, 6))));
    bind_label(l);
    repeat (urange(1, 5)) filler();
    if ($urandom % 3 == 0) seg_brfwd();
    e32(E::addi(5'd30, 5'd30, -1));
    fix(FX_B, l, 3'b001, 5'd30, 5'd0);  // bne x30, x0
    e32(32'h0);
  endfunction

  local function void seg_call();
    int l_sub = new_label();
    int l_after = new_label();
    bit save = no_link;
    no_link = 1'b1;
    fix(FX_J, l_sub, 0, 5'd1);  // call
    e32(32'h0);
    if (allow_rvc && $urandom % 2) begin
      fix(FX_CJ, l_after);
      e16(16'h0);
    end else begin
      fix(FX_J, l_after, 0, 5'd0);
      e32(32'h0);
    end
    bind_label(l_sub);
    repeat (urange(1, 3)) filler();
    if ($urandom % 2) begin  // nested call through x5
      int l_sub2 = new_label();
      int l_mid = new_label();
      fix(FX_J, l_sub2, 0, 5'd5);
      e32(32'h0);
      fix(FX_J, l_mid, 0, 5'd0);
      e32(32'h0);
      bind_label(l_sub2);
      repeat (urange(1, 3)) filler();
      e32(E::jalr(5'd0, 5'd5, 0));  // return
      bind_label(l_mid);
    end
    e32(E::jalr(5'd0, 5'd1, 0));  // return
    bind_label(l_after);
    no_link = save;
  endfunction

  local function void seg_jalr();
    int        l = new_label();
    bit [ 4:0] r = dst();
    bit [31:0] at = pc;
    e32(E::auipc(r, 20'h0));
    fix(FX_PCREL, l, 0, r, 0, at);
    e32(32'h0);
    e32(E::jalr(($urandom % 2) ? dst() : 5'd0, r, 0));
    repeat (urange(0, 3)) filler();
    bind_label(l);
  endfunction

  local function void seg_rvc();
    repeat (urange(
        3, 8
    )) begin
      if ($urandom % 6 == 0) begin
        int l = new_label();
        fix(FX_CJ, l);
        e16(16'h0);
        rvc_alu();
        bind_label(l);
      end else begin
        rvc_alu();
      end
    end
  endfunction

  local function void seg_csr();
    bit [ 4:0] rd = dst();
    bit [11:0] ro         [6] = '{12'hb00, 12'hb02, 12'hc00, 12'hc02, 12'hf14, 12'h301};
    case ($urandom % 4)
      0:       e32(E::csr(3'(1 + $urandom % 3), rd, 12'h340, src()));  // csrrw/s/c mscratch
      1:       e32(E::csr(3'(5 + $urandom % 3), rd, 12'h340, 5'($urandom)));  // immediate forms
      2:       e32(E::csr(3'b010, rd, ro[$urandom%6], 5'd0));  // counter and ID reads
      default: e32(E::csr(3'b010, rd, 12'h300, 5'd0));  // read mstatus
    endcase
    wrote(rd);
  endfunction

  local function void seg_exc();
    case ($urandom % 10)
      0: e32(E::ecall());
      1: e32(E::ebreak());
      2:
      if (allow_rvc) e16(E::c_ebreak());
      else e32(E::ebreak());
      3: e16(16'h0000);  // illegal (all-zero compressed encoding)
      4: e32(E::op(7'b1111111, 3'b000, dst(), src(), src()));  // reserved funct7 of OP
      5: e32(E::load(($urandom % 2) ? 3'b010 : 3'b001, dst(), 5'd31, 1));  // misaligned load
      6: e32(E::store(($urandom % 2) ? 3'b010 : 3'b001, src(), 5'd31, 3));  // misaligned store
      7: e32(E::load(3'b010, dst(), 5'd29, 0));  // load access fault
      8: e32(E::store(3'b010, src(), 5'd29, 0));  // store access fault
      default: e32(E::csr(3'b001, dst(), 12'h180, src()));  // satp: no S-mode, illegal
    endcase
  endfunction

  // Short patterns that pair in one issue cycle when aligned so: independent ALU pairs, intra-pair
  // RAW, memory + ALU either way, two memory operations, two multiplies, branch + ALU either way.
  local function void seg_pair();
    bit [4:0] a = dst();
    bit [4:0] b;
    do b = dst(); while (b == a);
    case ($urandom % 12)
      0: begin
        alu_into(a);
        alu_into(b);
      end
      1: begin
        alu_into(a);
        e32(E::op(7'b0000000, 3'b000, b, a, src()));  // reads slot 0's result
        wrote(b);
      end
      2: begin
        load_at(data_off(4), 4, 0, a);
        alu_into(b);
      end
      3: begin
        alu_into(a);
        store_at(data_off(4), 4, src());
      end
      4: begin
        store_at(data_off(4), 4, src());
        load_at(data_off(4), 4, 0, a);
      end
      5: begin
        e32(E::op(7'b0000001, 3'b000, a, src(), src()));
        wrote(a);
        e32(E::op(7'b0000001, 3'b001, b, src(), src()));
        wrote(b);
      end
      6: begin
        int l = new_label();
        fix(FX_B, l, 3'b001, a, a);  // bne a, a: never taken
        e32(32'h0);
        bind_label(l);
        alu_into(b);
      end
      7: begin
        int l = new_label();
        alu_into(a);
        fix(FX_B, l, 3'b000, b, b);  // beq b, b: always taken, over one instruction
        e32(32'h0);
        alu();
        bind_label(l);
      end
      8: begin  // divide with an ALU, a load or a store on either side
        bit [4:0] q = dst();
        case ($urandom % 4)
          0:       alu_into(a);
          1:       load_at(data_off(4), 4, 0, a);
          2:       store_at(data_off(4), 4, src());
          default: ;
        endcase
        e32(E::op(7'b0000001, 3'(4 + $urandom % 4), q, src(), src()));
        wrote(q);
        case ($urandom % 3)
          0:       alu_into(b);
          1:       load_at(data_off(4), 4, 0, b);
          default: store_at(data_off(4), 4, src());
        endcase
      end
      9: begin  // jump to the next instruction, then a multiply, store or divide
        int l = new_label();
        fix(FX_J, l, 0, 5'd0);
        e32(32'h0);
        bind_label(l);
        case ($urandom % 3)
          0:       e32(E::op(7'b0000001, 3'b000, a, src(), src()));
          1:       store_at(data_off(4), 4, src());
          default: e32(E::op(7'b0000001, 3'b101, a, src(), src()));
        endcase
        wrote(a);
      end
      10: begin  // multiply, then a load
        e32(E::op(7'b0000001, 3'b011, a, src(), src()));
        wrote(a);
        load_at(data_off(4), 4, 0, b);
      end
      default: begin
        if (allow_exc) begin  // misaligned store after an ALU instruction (slot 1)
          alu_into(a);
          e32(E::store(3'b010, src(), 5'd31, 2));
        end else begin
          alu_into(a);
          alu_into(b);
        end
      end
    endcase
  endfunction

  // A pool register other than the ones given.
  local function bit [4:0] other(bit [4:0] x0, bit [4:0] x1 = 0, bit [4:0] x2 = 0);
    bit [4:0] r;
    do r = pick_pool(); while (r == x0 || r == x1 || r == x2 || (no_link && (r == 1 || r == 5)));
    return r;
  endfunction

  // A divide of a large dividend by 3 (no early out): about 30 cycles in EX.
  local function void long_div(bit [4:0] q, bit [4:0] a, bit [4:0] b);
    li(a, 32'h8000_0000 | 32'($urandom));
    e32(E::addi(b, 5'd0, 3));
    e32(E::op(7'b0000001, 3'b101, q, a, b));  // divu
    wrote(q);
  endfunction

  // Pairs lined up in IS. A CSR read issues alone, so the two instructions behind it enter IS
  // together: load or store + divide, store + multiply (independent operands). A long divide
  // holds EX while a jump waits in IS slot 0 for its target, which joins it in slot 1: jump +
  // multiply or store.
  local function void seg_lineup();
    bit [4:0] c = dst();
    bit [4:0] d = other(c);
    bit [4:0] m1 = other(c, d);
    bit [4:0] m2 = other(c, d, m1);
    bit [4:0] q = other(c, d);
    case ($urandom % 4)
      0: begin  // load + divide
        e32(E::csr(3'b010, c, 12'h340, 5'd0));  // csrr c, mscratch
        load_at(data_off(4), 4, 0, d);
        e32(E::op(7'b0000001, 3'(4 + $urandom % 4), q, m1, m2));
        wrote(q);
      end
      1: begin  // store + divide
        e32(E::csr(3'b010, c, 12'h340, 5'd0));
        store_at(data_off(4), 4, other(c));
        e32(E::op(7'b0000001, 3'(4 + $urandom % 4), q, m1, m2));
        wrote(q);
      end
      2: begin  // store + multiply
        e32(E::csr(3'b010, c, 12'h340, 5'd0));
        store_at(data_off(4), 4, other(c));
        e32(E::op(7'b0000001, 3'($urandom % 4), q, m1, m2));
        wrote(q);
      end
      default: begin  // jump + multiply or store
        int l = new_label();
        e32(E::csr(3'b010, c, 12'h340, 5'd0));
        long_div(q, m1, m2);
        alu_into(d);  // pairs with the divide
        fix(FX_J, l, 0, 5'd0);
        e32(32'h0);
        filler();  // skipped
        bind_label(l);
        if ($urandom % 2) begin
          e32(E::op(7'b0000001, 3'b000, d, other(q), other(q)));
          wrote(d);
        end else begin
          store_at(data_off(4), 4, other(q));
        end
      end
    endcase
  endfunction

  // A call of the slot 1 fetch-fault stub; the handler resumes at x28 (the label after it).
  local function void seg_fetch_fault();
    int        l = new_label();
    bit [31:0] at = pc;
    e32(E::auipc(5'd28, 20'h0));
    fix(FX_PCREL, l, 0, 5'd28, 0, at);
    e32(32'h0);
    fix(FX_J, l_stub, 0, 5'd0);
    e32(32'h0);
    bind_label(l);
  endfunction

  // The stub in the last 16 bytes of the ITCM (see the header).
  local function void emit_stub();
    bit [31:0] save = pc;
    pc = itcm_end - 16;
    bind_label(l_stub);
    e32(E::lui(5'd27, 20'h80000));
    e32(E::addi(5'd26, 5'd0, 3));
    e32(E::op(7'b0000001, 3'b101, 5'd27, 5'd27, 5'd26));  // divu x27, x27, x26
    e16(E::c_mv(5'd26, 5'd27));  // reads the quotient: waits in IS slot 0
    e16(16'h0013);  // first half of addi x0, x0, 0; the second half is past the ITCM end
    pc = save;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AXI memory and the D-cache
  // ---------------------------------------------------------------------------------------------
  // Base of a random window of the working set: an alias window or a linear chunk; the offsets
  // used from it stay below axi_window.
  local function bit [31:0] axi_pick_base();
    if ($urandom % 3 != 0 || axi_linear < 2 * axi_window) begin
      return axi_base + axi_way * ($urandom % axi_aliases);
    end
    return axi_base + axi_way * axi_aliases +
        ((32'($urandom) % (axi_linear - axi_window)) & ~32'h3);
  endfunction

  local function int axi_off(int unsigned nbytes);
    return int'(urange(0, axi_window - 4)) & ~(int'(nbytes) - 1);
  endfunction

  // Random initial contents of the working set (image bytes go to both memory models).
  local function void axi_init();
    for (int unsigned k = 0; k < axi_aliases; k++) begin
      for (int unsigned b = 0; b < axi_window; b += 4)
      img.write32(axi_base + axi_way * k + b, $urandom);
    end
    for (int unsigned b = 0; b < axi_linear; b += 4) begin
      img.write32(axi_base + axi_way * axi_aliases + b, $urandom);
    end
    for (int unsigned k = 0; k < axi_aliases && axi_ptrs != 0; k++) begin
      for (int unsigned b = 0; b < axi_ptrs; b += 4)
      img.write32(axi_base + axi_way * k + axi_window + b, ptr_pick());
    end
  endfunction

  // Loads and stores from one or two windows: store then load back (forwarding and the drain),
  // loads of two windows (miss under miss), load-use, byte and halfword stores (read-modify-write
  // in the cache).
  local function void seg_axi();
    bit [4:0] ra = dst();
    bit [4:0] rb = other(ra);
    li(ra, axi_pick_base());
    li(rb, axi_pick_base());
    repeat (urange(
        2, 6
    )) begin
      bit          [4:0] base = ($urandom % 2) ? ra : rb;
      int unsigned       sz = rand_size();
      int                off = axi_off(sz);
      bit          [2:0] f3 = (sz == 1) ? 3'b000 : (sz == 2) ? 3'b001 : 3'b010;
      case ($urandom % 5)
        0, 1: e32(E::store(f3, other(ra, rb), base, off));
        2: begin  // store, then load the same word
          bit [4:0] d = other(ra, rb);
          e32(E::store(3'b010, other(ra, rb), base, off & ~3));
          e32(E::load(3'b010, d, base, off & ~3));
          wrote(d);
        end
        default: begin
          bit [4:0] d = other(ra, rb);
          if ($urandom % 2) f3[2] = (sz < 4);
          e32(E::load(f3, d, base, off));
          wrote(d);
          if ($urandom % 2) begin  // load-use
            bit [4:0] u = other(ra, rb, d);
            e32(E::op(7'b0000000, 3'b000, u, d, src()));
            wrote(u);
          end
        end
      endcase
      if ($urandom % 4 == 0) alu_into(other(ra, rb));  // the bases stay
    end
    if (allow_exc && $urandom % 16 == 0) e32(E::load(3'b010, other(ra, rb), ra, 2));  // misaligned
    if (axi_dev != 0 && $urandom % 6 == 0) begin  // AXI device load and store
      bit [4:0] d = other(ra, rb);
      li(ra, axi_dev + (32'($urandom % 256) << 2));
      e32(E::store(3'b010, other(ra, rb, d), ra, 0));
      e32(E::load(($urandom % 2) ? 3'b010 : 3'b100, d, ra, 4 * int'(urange(0, 3))));
      wrote(d);
    end
    wrote(ra);
    wrote(rb);
  endfunction

  // AMOs and LR/SC on the working set; an SC sometimes after a cache-block operation on the
  // reserved block (which clears the reservation).
  local function void seg_axi_amo();
    bit [4:0] ra = dst();
    bit [4:0] f5s        [9] = '{5'd1, 5'd0, 5'd4, 5'd12, 5'd8, 5'd16, 5'd20, 5'd24, 5'd28};
    li(ra, axi_pick_base() + 32'(axi_off(4)));
    if ($urandom % 2) begin
      repeat (urange(
          1, 3
      )) begin
        bit [4:0] d = ($urandom % 8 == 0) ? 5'd0 : other(ra);
        e32(E::amo(f5s[$urandom%9], d, ra, other(ra)));
        if (d != 0) wrote(d);
      end
    end else begin
      bit [4:0] d = other(ra);
      bit [4:0] q = other(ra, d);
      e32(E::amo(5'd2, d, ra, 5'd0));  // lr.w
      wrote(d);
      case ($urandom % 4)
        0:       e32(E::op(7'b0000000, 3'b000, d, d, src()));
        1:       e32(E::cbo((allow_inval && $urandom % 2) ? 2'd0 : 2'd2, ra));  // evicted: lost
        2:       e32(E::store(3'b010, d, ra, 0));
        default: ;
      endcase
      e32(E::amo(5'd3, q, ra, d));  // sc.w
      wrote(q);
    end
    wrote(ra);
  endfunction

  // Cache-block operations on a written block, fences.
  local function void seg_cbo();
    bit [4:0] ra = dst();
    li(ra, axi_pick_base() + 32'(axi_off(4)));
    if ($urandom % 2) e32(E::store(3'b010, other(ra), ra, 0));
    case ($urandom % 6)
      0, 1:    e32(E::cbo(2'd1, ra));  // clean
      2, 3:    e32(E::cbo(2'd2, ra));  // flush
      4:       if (allow_inval) e32(E::cbo(2'd0, ra));
 else e32(E::cbo(2'd2, ra));
      default: e32(E::fence());
    endcase
    if ($urandom % 2) begin
      bit [4:0] d = other(ra);
      e32(E::load(3'b010, d, ra, 0));
      wrote(d);
    end
    wrote(ra);
  endfunction

  // Whole D-cache operation (op 2 clean, 3 invalidate, 4 flush) and the DC_BUSY poll; with both
  // caches left enabled (dc_en) or the D-cache disabled.
  local function void whole_op(bit [4:0] t, int unsigned op, bit dc_en = 1'b1);
    int l = new_label();
    e32(E::addi(t, 5'd0, int'(op << 4) | (dc_en ? 3 : 1)));
    e32(E::csr(3'b001, 5'd0, 12'h7c0, t));  // csrw mcachectl, t
    bind_label(l);
    e32(E::csr(3'b010, t, 12'h7c0, 5'd0));  // csrr t, mcachectl
    e32(E::i_type(12'h200, t, 3'b111, t, E::OpImm));  // andi t, t, DC_BUSY
    fix(FX_B, l, 3'b001, t, 5'd0);  // bnez t, poll
    e32(32'h0);
  endfunction

  local function void seg_whole();
    bit [4:0] t = dst();
    case ($urandom % 4)
      0: whole_op(t, 2);
      1: whole_op(t, 4);
      2: whole_op(t, allow_inval ? 3 : 4);
      default: begin  // flush, D-cache off, uncached accesses, D-cache on
        bit [4:0] ra = other(t);
        whole_op(t, 4, 1'b0);
        li(ra, axi_pick_base());
        repeat (urange(
            1, 4
        )) begin
          bit [4:0] d = other(t, ra);
          int       off = axi_off(4);
          if ($urandom % 2) e32(E::store(3'(urange(0, 2)), other(t, ra), ra, off & ~3));
          e32(E::load(3'b010, d, ra, off & ~3));
          wrote(d);
        end
        e32(E::addi(t, 5'd0, 3));
        e32(E::csr(3'b001, 5'd0, 12'h7c0, t));
        wrote(ra);
      end
    endcase
    wrote(t);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Dense load-store segments (w_axi_dense)
  // ---------------------------------------------------------------------------------------------
  local bit [31:0] dense_keep;  // registers a dense segment must not overwrite (bit per register)

  // A doubleword of the pointer area of a random alias window.
  local function bit [31:0] ptr_pick();
    return axi_base + axi_way * ($urandom % axi_aliases) + axi_window +
        8 * ($urandom % (axi_ptrs / 8));
  endfunction

  // A destination outside dense_keep (and not x1/x5 inside a call).
  local function bit [4:0] dense_dst();
    bit [4:0] r;
    do r = dst(); while (dense_keep[r]);
    return r;
  endfunction

  // An offset in the data window: most often in four hot lines (hits, same-line follow-ups), else
  // anywhere in the window.
  local int dense_hot;
  local function int dense_off(int unsigned nbytes);
    if ($urandom % 3 != 0) return (dense_hot + int'(urange(0, 127))) & ~(int'(nbytes) - 1);
    return axi_off(nbytes);
  endfunction

  local function bit [2:0] size_f3(int unsigned sz, bit uns);
    bit [2:0] f3 = (sz == 1) ? 3'b000 : (sz == 2) ? 3'b001 : 3'b010;
    if (uns && sz < 4) f3[2] = 1'b1;
    return f3;
  endfunction

  local function void dense_load(bit [4:0] base, int off, int unsigned sz);
    bit [4:0] d = dense_dst();
    e32(E::load(size_f3(sz, $urandom % 2), d, base, off));
    wrote(d);
  endfunction

  // One back-to-back step; p and q hold pointers, ra and rb data windows of the same sets.
  local function void dense_step(bit [4:0] p, bit [4:0] q, bit [4:0] ra, bit [4:0] rb);
    int off = dense_off(4);
    case ($urandom % 16)
      0, 1: e32(E::load(3'b010, p, p, ($urandom % 2) ? 4 : 0));  // chain: lw p, 0/4(p)
      2: begin  // two chains: miss under miss, the second load in EX behind the first in ME
        e32(E::load(3'b010, q, q, 0));
        e32(E::load(3'b010, p, p, 4));
      end
      3: begin  // a chain load, then a data load behind it, then a load through the new pointer
        e32(E::load(3'b010, p, p, 0));
        dense_load(ra, off, 4);
        dense_load(p, 4 * int'(urange(0, 1)), 4);
      end
      4: begin  // same set, other tag, back to back; then the first line again
        int unsigned sz = rand_size();
        int          o = dense_off(sz);
        dense_load(ra, o, sz);
        dense_load(rb, o, sz);
        dense_load(ra, o ^ 8, sz);  // the other row of the line
      end
      5: begin  // store, then a load of the same word (full coverage) or part of it
        int unsigned sz = rand_size();
        e32(E::store(3'b010, src(), ra, off));
        dense_load(ra, off + (int'($urandom % 4) & ~(int'(sz) - 1)), sz);
      end
      6: begin  // partial store, then a wider load of its word (partial overlap), then the other
        // half of the 64-bit word
        int unsigned ssz = ($urandom % 2) ? 1 : 2;
        int          so = off + (int'($urandom % 4) & ~(int'(ssz) - 1));
        e32(E::store(size_f3(ssz, 0), src(), ra, so));
        dense_load(ra, off, ($urandom % 2) ? 4 : 2);
        dense_load(ra, off ^ 4, 4);
      end
      7: begin  // a byte store, a load of another byte of the word (no overlap), the word
        int b = int'($urandom % 4);
        e32(E::store(3'b000, src(), rb, off + b));
        dense_load(rb, off + ((b + 1 + int'($urandom % 3)) % 4), 1);
        dense_load(rb, off, 4);
      end
      8: begin  // a pointer stored into the area, loaded back at once, then followed
        e32(E::store(3'b010, p, q, ($urandom % 2) ? 4 : 0));
        e32(E::load(3'b010, q, q, 0));
        e32(E::load(3'b010, q, q, 0));
      end
      9: begin  // a load (older one in ME) and a load paired with a long divide or a multiply
        bit [4:0] c = dense_dst();
        bit [4:0] z = dense_dst();
        bit [4:0] m1 = dense_dst();
        bit [4:0] m2;
        do m2 = dense_dst(); while (m2 == m1);
        if ($urandom % 2) begin
          li(m1, 32'h8000_0000 | 32'($urandom));
          e32(E::addi(m2, 5'd0, 3));
        end
        e32(E::load(3'b010, p, p, 0));
        e32(E::csr(3'b010, c, 12'h340, 5'd0));  // issues alone: the next two pair
        wrote(c);
        if ($urandom % 2) begin
          dense_load(ra, off, 4);
          e32(E::op(7'b0000001, 3'(($urandom % 3 == 0) ? $urandom % 4 : 5), z, m1, m2));
        end else begin
          e32(E::op(7'b0000001, 3'(($urandom % 3 == 0) ? $urandom % 4 : 5), z, m1, m2));
          dense_load(rb, off, 4);
        end
        wrote(z);
        dense_load(p, 0, 4);  // through the pointer, behind the divide
      end
      10: begin  // a load behind a branch (flushed on a mispredict after its read), and at the
        // target
        int       l = new_label();
        bit [2:0] f3s             [4] = '{3'b000, 3'b001, 3'b100, 3'b101};
        fix(FX_B, l, f3s[$urandom%4], src(), src());
        e32(32'h0);
        dense_load(ra, off, 4);
        e32(E::load(3'b010, p, p, 0));
        bind_label(l);
        dense_load(rb, off, 4);
      end
      11: begin  // a faulting load (misaligned or access fault) with AXI loads right behind
        if (allow_exc) begin
          if ($urandom % 2) e32(E::load(3'b010, dense_dst(), ra, off + 2));
          else e32(E::load(3'b010, dense_dst(), 5'd29, 0));
        end
        dense_load(rb, off, 4);
        e32(E::load(3'b010, p, p, 0));
      end
      12: begin  // AMO or LR/SC on a pointer word (pointer operands), its word loaded right after
        bit [4:0] d = dense_dst();
        if ($urandom % 2) begin
          e32(E::amo(($urandom % 2) ? 5'd8 : 5'd0, d, q, 5'd0));  // amoor/amoadd of x0
          e32(E::amo(5'd1, d, q, p));  // amoswap: the old pointer into d
        end else begin
          e32(E::amo(5'd2, d, q, 5'd0));  // lr.w
          if ($urandom % 3 == 0) e32(E::load(3'b010, p, p, 0));
          e32(E::amo(5'd3, dense_dst(), q, p));  // sc.w of a pointer
        end
        wrote(d);
        e32(E::load(3'b010, q, q, 0));
      end
      13: begin  // AMO on a data word, a load of it and of its line right behind
        bit [4:0] d = dense_dst();
        bit [4:0] f5s[9] = '{5'd1, 5'd0, 5'd4, 5'd12, 5'd8, 5'd16, 5'd20, 5'd24, 5'd28};
        e32(E::amo(f5s[$urandom%9], d, ra, src()));
        wrote(d);
        dense_load(ra, 0, 4);
        dense_load(ra, 4 * int'(urange(1, 7)), 4);
      end
      14: begin  // store, cache-block operation or FENCE, load of the block at once
        e32(E::store(3'b010, src(), ra, 0));
        case ($urandom % 4)
          0:       e32(E::cbo(2'd1, ra));
          1:       e32(E::cbo(2'd2, ra));
          2:       e32(E::cbo((allow_inval && $urandom % 2) ? 2'd0 : 2'd2, ra));
          default: e32(E::fence());
        endcase
        dense_load(ra, 4 * int'(urange(0, 7)), 4);
        dense_load(rb, 0, 4);
      end
      default: begin  // load-use into a store's data and into an address
        bit [4:0] d = dense_dst();
        e32(E::load(3'b010, d, ra, off));
        wrote(d);
        e32(E::store(3'b010, d, rb, dense_off(4)));
        e32(E::load(3'b010, p, p, 0));
        dense_load(p, 4, 4);
      end
    endcase
  endfunction

  local function void seg_axi_dense();
    bit          [4:0] p = dst();
    bit          [4:0] q = other(p);
    bit          [4:0] ra = other(p, q);
    bit          [4:0] rb = other(p, q, ra);
    int unsigned       ka = $urandom % axi_aliases;
    int unsigned       kb = (ka + 1 + $urandom % (axi_aliases - 1)) % axi_aliases;
    dense_keep     = '0;
    dense_keep[p]  = 1'b1;
    dense_keep[q]  = 1'b1;
    dense_keep[ra] = 1'b1;
    dense_keep[rb] = 1'b1;
    dense_hot      = int'(urange(0, axi_window / 32 - 4)) * 32;
    li(p, ptr_pick());
    li(q, ptr_pick());
    li(ra, axi_base + axi_way * ka);
    li(rb, axi_base + axi_way * kb);
    repeat (urange(4, 12)) dense_step(p, q, ra, rb);
    dense_keep = '0;
    wrote(p);
    wrote(ra);
  endfunction

  local function void segment();
    int unsigned w_dc = (axi_base != 0) ? w_axi + w_axi_amo + w_cbo + w_whole : 0;
    int unsigned tot = w_alu + w_mem + w_muldiv + w_brfwd + w_loop + w_call + w_jalr + w_rvc
                       + w_csr + (allow_exc ? w_exc : 0) + w_pair + w_lineup + w_dc;
    int unsigned k;
    if (sys_segment(tot)) return;
    if (fp_segment(tot)) return;
    if (dense_segment(tot)) return;
    k = $urandom % tot;
    if (k < w_dc) begin
      if (k < w_axi) seg_axi();
      else if (k < w_axi + w_axi_amo) seg_axi_amo();
      else if (k < w_axi + w_axi_amo + w_cbo) seg_cbo();
      else seg_whole();
      return;
    end
    k -= w_dc;
    if (k < w_alu) begin
      seg_alu();
      return;
    end
    k -= w_alu;
    if (k < w_mem) begin
      seg_mem();
      return;
    end
    k -= w_mem;
    if (k < w_muldiv) begin
      seg_muldiv();
      return;
    end
    k -= w_muldiv;
    if (k < w_brfwd) begin
      seg_brfwd();
      return;
    end
    k -= w_brfwd;
    if (k < w_loop) begin
      seg_loop();
      return;
    end
    k -= w_loop;
    if (k < w_call) begin
      seg_call();
      return;
    end
    k -= w_call;
    if (k < w_jalr) begin
      seg_jalr();
      return;
    end
    k -= w_jalr;
    if (k < w_rvc) begin
      if (allow_rvc) seg_rvc();
      else seg_alu();
      return;
    end
    k -= w_rvc;
    if (k < w_csr) begin
      seg_csr();
      return;
    end
    k -= w_csr;
    if (k < w_pair) begin
      seg_pair();
      return;
    end
    k -= w_pair;
    if (k < w_lineup) begin
      seg_lineup();
      return;
    end
    if (itcm_end != 0 && allow_rvc && $urandom % 8 == 0) seg_fetch_fault();
    else seg_exc();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // System segments: AMOs and LR/SC, peripheral-port accesses, NMI handler, PMP and privilege
  // ---------------------------------------------------------------------------------------------
  local bit [7:0] pmp_cfg_sh[16];  // pmpcfg bytes as written (locks kept)

  // Picks a system segment with the share of its weights; 0 when none was emitted. Without
  // system weights it draws no random number (the base profiles' programs stay the same).
  local function bit sys_segment(int unsigned base_tot);
    int unsigned wi = irq_en ? w_irqreg + w_irqread + w_mie + w_wfi : 0;
    int unsigned ws = w_amo + w_dev + (pmp_en ? w_priv + w_mprv + w_pmp + w_seccfg : 0) + wi;
    int unsigned k;
    if (ws == 0) return 1'b0;
    k = $urandom % (ws + base_tot);
    if (k >= ws) return 1'b0;
    if (k < w_amo) begin
      seg_amo();
      return 1'b1;
    end
    k -= w_amo;
    if (k < w_dev) begin
      seg_dev();
      return 1'b1;
    end
    k -= w_dev;
    if (irq_en) begin
      if (k < w_irqreg) begin
        if (irq_page != 0) seg_irq_reg();
        return 1'b1;
      end
      k -= w_irqreg;
      if (k < w_irqread) begin
        if (irq_page != 0) seg_irq_read();
        return 1'b1;
      end
      k -= w_irqread;
      if (k < w_mie) begin
        seg_mie();
        return 1'b1;
      end
      k -= w_mie;
      if (k < w_wfi) begin
        e32(E::wfi());
        return 1'b1;
      end
      k -= w_wfi;
    end
    if (k < w_priv) seg_to_user();
    else if (k < w_priv + w_mprv) seg_mprv();
    else if (k < w_priv + w_mprv + w_pmp) seg_pmp_rewrite();
    else seg_seccfg();
    return 1'b1;
  endfunction

  // Trap handler, after reading mcause into x26: an NMI handler may interrupt the handler, so
  // x26/x27 are the handler's only registers. An interrupt (mcause bit 31) returns without
  // skipping an instruction.
  local function void handler_sys_entry();
    int l_exc = new_label();
    fix(FX_B, l_exc, 3'b101, 5'd26, 5'd0);  // bge x26, x0: an exception
    e32(32'h0);
    bind_label(l_intr);
    if (irq_nest) begin  // the body lies after the NMI handler (emit_irq_body)
      l_nest = new_label();
      fix(FX_J, l_nest, 0, 5'd0);
      e32(32'h0);
    end else begin
      e32(E::mret());
    end
    bind_label(l_exc);
  endfunction

  local int l_intr = -1;  // interrupt path of the handler (vector table target)
  local int l_nest = -1;  // nesting interrupt handler body

  local function void emit_irq_body();
    bind_label(l_nest);
    emit_irq_nest();
    e32(E::mret());
  endfunction

  // Interrupt handler body: read VECTOR (into x0), save mepc and mstatus on the stack (x25), MIE = 1 for
  // irq_window instructions (a higher-priority source preempts here), MIE = 0, restore.
  local function void emit_irq_nest();
    e32(E::addi(5'd25, 5'd25, -16));
    e32(E::csr(3'b010, 5'd27, 12'h341, 5'd0));  // csrr x27, mepc
    e32(E::store(3'b010, 5'd27, 5'd25, 4));
    e32(E::csr(3'b010, 5'd27, 12'h300, 5'd0));  // csrr x27, mstatus
    e32(E::store(3'b010, 5'd27, 5'd25, 8));
    if (irq_page != 0) begin
      li(5'd27, irq_page);
      e32(E::load(3'b010, 5'd0, 5'd27, 'h48));  // VECTOR (checked on the bus by the testbench)
      if (irq_rd_high) e32(E::load(3'b010, 5'd0, 5'd27, 'h4c));  // HIGHEST (also checked)
    end
    e32(E::csr(3'b110, 5'd0, 12'h300, 5'd8));  // csrsi mstatus, MIE
    repeat (irq_window) e32(E::addi(5'd27, 5'd27, 1));
    e32(E::csr(3'b111, 5'd0, 12'h300, 5'd8));  // csrci mstatus, MIE
    e32(E::load(3'b010, 5'd27, 5'd25, 8));
    e32(E::csr(3'b001, 5'd0, 12'h300, 5'd27));  // csrw mstatus
    e32(E::load(3'b010, 5'd27, 5'd25, 4));
    e32(E::csr(3'b001, 5'd0, 12'h341, 5'd27));  // csrw mepc
    e32(E::addi(5'd25, 5'd25, 16));
  endfunction

  // Vector table (vectored mtvec): entry 0 (exceptions) to the handler, the others to the
  // interrupt path; aligned to 64 bytes.
  local function bit [31:0] emit_vector_table(bit [31:0] handler);
    bit [31:0] tb;
    while (pc % 64 != 0) begin
      img.write32(pc, 32'h0);
      pc += 4;
    end
    tb = pc;
    e32(E::jal(5'd0, int'(handler) - int'(pc)));
    for (int unsigned c = 1; c < 16 + irq_sources; c++) begin
      fix(FX_J, l_intr, 0, 5'd0);
      e32(32'h0);
    end
    return tb;
  endfunction

  // Start: controller registers, then mie.MEIE and mstatus.MIE.
  local function void irq_start();
    for (int i = 0; i + 1 < irq_init.size(); i += 2) begin
      li(5'd26, irq_init[i]);
      li(5'd27, irq_init[i+1]);
      e32(E::store(3'b010, 5'd27, 5'd26, 0));
    end
    li(5'd25, irq_stack);
    e32(E::lui(5'd27, 20'h1));
    e32(E::addi(5'd27, 5'd27, -2048));  // 0x800: MEIE
    e32(E::csr(3'b010, 5'd0, 12'h304, 5'd27));  // csrs mie
    e32(E::csr(3'b110, 5'd0, 12'h300, 5'd8));  // csrsi mstatus, MIE
  endfunction

  // A write to the interrupt-controller page; source 0 keeps its enable, mode and priority.
  local function void seg_irq_reg();
    bit          [ 4:0] a = dst();
    bit          [ 4:0] d = other(a);
    bit          [31:0] v = $urandom;
    int unsigned        k = $urandom % 9;
    int unsigned        w = (irq_sources > 32) ? $urandom % 2 : 0;
    int unsigned        off;
    if ($urandom % 2) v &= $urandom;  // sparse
    case (k)
      0: off = 'h010 + 4 * w;  // ENABLE
      1: off = 'h020 + 4 * w;  // SET
      2: off = 'h028 + 4 * w;  // CLR
      3: off = 'h030 + 4 * w;  // PSET
      4: off = 'h038 + 4 * w;  // PCLR
      5: off = 'h018 + 4 * w;  // ACK
      6: off = 'h040 + 4 * w;  // MODE
      7: off = 'h080 + 4 * (w * 4 + $urandom % 4) % (4 * ((irq_sources + 7) / 8));  // PRIO
      default: begin  // LEVEL: clear OVF / UNF
        off = 'h054;
        v   = 32'h3_0000;
      end
    endcase
    if (w == 0) begin
      if (k == 0) v[0] = 1'b1;
      if (k == 2) v[0] = 1'b0;
      if (k == 6) v[0] = irq_mode0;
    end
    if (off == 'h080) v[3:0] = irq_prio0;
    li(a, irq_page + off);
    li(d, v);
    e32(E::store(3'b010, d, a, 0));
    wrote(a);
    wrote(d);
  endfunction

  local function void seg_irq_read();
    bit [4:0] a = dst();
    bit [4:0] rd = 5'd0;  // the value is checked on the bus by the testbench's model
    int unsigned offs[10] = '{'h000, 'h008, 'h010, 'h040, 'h048, 'h04c, 'h050, 'h054, 'h080, 'h004};
    int unsigned off = offs[$urandom%10];
    if (off == 'h004 && irq_sources <= 32) off = 'h000;
    li(a, irq_page + off);
    e32(E::load(3'b010, rd, a, 0));
    wrote(a);
  endfunction

  local function void seg_mie();
    e32(E::csr(3'b111, 5'd0, 12'h300, 5'd8));  // csrci mstatus, MIE
    repeat (urange(1, 6)) filler();
    e32(E::csr(3'b110, 5'd0, 12'h300, 5'd8));  // csrsi mstatus, MIE
  endfunction

  // Trap handler: an ECALL from U-mode returns in M-mode (MPP = M), after the ECALL.
  local function void handler_ecall_user();
    int l_no = new_label();
    e32(E::addi(5'd27, 5'd0, 8));
    fix(FX_B, l_no, 3'b001, 5'd26, 5'd27);  // bne x26, x27
    e32(32'h0);
    e32(E::lui(5'd27, 20'h2));
    e32(E::addi(5'd27, 5'd27, -2048));  // 0x1800: MPP
    e32(E::csr(3'b010, 5'd0, 12'h300, 5'd27));  // csrs mstatus, x27
    bind_label(l_no);
  endfunction

  // NMI handler at nmi_vector: MNRET to the interrupted instruction (mnepc); it touches no
  // register, so it may interrupt the trap handler.
  local function void emit_nmi_handler();
    if (pc > nmi_vector) begin
      $fatal(1, "ib_rand_prog: the trap handler reaches past the NMI vector %h", nmi_vector);
    end
    while (pc < nmi_vector) begin
      img.write32(pc, 32'h0);
      pc += 4;
    end
    e32(E::mnret());
  endfunction

  // AMO, LR/SC on a word of the data window; with exceptions allowed also misaligned AMOs and
  // AMOs outside the DTCM (access faults).
  local function void seg_amo();
    bit [4:0] f5s               [9] = '{5'd1, 5'd0, 5'd4, 5'd12, 5'd8, 5'd16, 5'd20, 5'd24, 5'd28};
    bit [4:0] a = dst();
    bit [4:0] rd = other(a);
    int       off = data_off(4);
    case ($urandom % 8)
      0, 1, 2, 3: begin
        e32(E::addi(a, 5'd31, off));
        e32(E::amo(f5s[$urandom%9], rd, a, src()));
        wrote(rd);
      end
      4, 5: begin  // LR, a few instructions, SC to the same or another granule
        bit [4:0] r2 = other(a, rd);
        e32(E::addi(a, 5'd31, off));
        e32(E::amo(5'd2, rd, a, 5'd0));
        wrote(rd);
        repeat (urange(0, 2)) filler();
        case ($urandom % 4)
          0: store_at(off, 4, src());  // own store to the reserved word: the SC still succeeds
          1: begin
            e32(E::addi(a, 5'd31, data_off(4)));  // another address
          end
          default: ;
        endcase
        e32(E::amo(5'd3, r2, a, src()));
        wrote(r2);
      end
      6: begin  // SC without a fresh LR
        e32(E::addi(a, 5'd31, off));
        e32(E::amo(5'd3, rd, a, src()));
        wrote(rd);
      end
      default: begin
        if (allow_exc) begin
          case ($urandom % 3)
            0:       e32(E::addi(a, 5'd31, off + 2));  // misaligned
            1:       e32(E::auipc(a, 20'h0));  // ITCM: not an atomic region
            default: e32(E::addi(a, 5'd29, 0));  // unmapped
          endcase
          e32(E::amo(f5s[$urandom%9], rd, a, src()));
        end else begin
          e32(E::addi(a, 5'd31, off));
          e32(E::amo(5'd0, rd, a, src()));
        end
        wrote(a);
        wrote(rd);
      end
    endcase
  endfunction

  // A load or store on the peripheral port (a word of its first 1 KiB, any size and lane).
  local function void seg_dev();
    bit          [ 4:0] a = dst();
    int unsigned        sz = rand_size();
    bit          [31:0] addr = periph_base + 4 * urange(0, 255) + (urange(0, 3) & ~(sz - 1));
    bit          [ 2:0] f3 = (sz == 1) ? 3'b000 : (sz == 2) ? 3'b001 : 3'b010;
    li(a, addr);
    wrote(a);
    repeat (urange(
        1, 3
    )) begin
      if ($urandom % 2) begin
        e32(E::store(f3, src(), a, 0));
      end else begin
        bit [4:0] rd = other(a);
        if (sz < 4 && $urandom % 2) f3[2] = 1'b1;
        e32(E::load(f3, rd, a, 0));
        wrote(rd);
        f3[2] = 1'b0;
      end
    end
  endfunction

  // One random PMP entry: OFF, TOR or NA4/NAPOT over the data window (NAPOT 8 bytes to 2 KiB, or
  // 4 GiB / all addresses), random R, W, X (W without R is legalized by the core). Locked only
  // with lock_ok, for NA4 and NAPOT inside the data window (never over the code or tohost).
  local function void pmp_random_entry(bit lock_ok, output bit [31:0] addr, output bit [7:0] cfg);
    bit [31:0] lo = data_base - 32'd2048;
    bit [ 1:0] mode = 2'($urandom % 4);
    bit        lock = 1'b0;
    case (mode)
      2'd0: addr = $urandom;
      2'd1: addr = (lo + 4 * urange(0, 1024)) >> 2;
      2'd2: begin
        addr = (lo + 4 * urange(0, 1023)) >> 2;
        lock = lock_ok && ($urandom % 6 == 0);
      end
      default: begin
        int unsigned sl = urange(3, 11);
        if ($urandom % 8 == 0) begin
          addr = ($urandom % 2) ? 32'h1fff_ffff : 32'hffff_ffff;
        end else begin
          addr = ((lo + (urange(0, (4096 >> sl) - 1) << sl)) >> 2) | ((32'h1 << (sl - 3)) - 1);
          lock = lock_ok && ($urandom % 6 == 0);
        end
      end
    endcase
    cfg = {lock, 2'b00, mode, 3'($urandom % 8)};
  endfunction

  local function void pmp_write_cfg_reg(int unsigned r);
    li(5'd26, {pmp_cfg_sh[4*r+3], pmp_cfg_sh[4*r+2], pmp_cfg_sh[4*r+1], pmp_cfg_sh[4*r]});
    e32(E::csr(3'b001, 5'd0, 12'h3a0 + 12'(r), 5'd26));  // csrw pmpcfg<r>
  endfunction

  // Smepmp setting in use: entries 0 and 1 reserved (see sec_mml).
  local function bit sec_on();
    return sec_mml || sec_mmwp || sec_rlb;
  endfunction

  // Entry 0: the ITCM with R and X (TOR from 0, or NAPOT); the others random. With Smepmp: RLB
  // first, entry 0 locked with R and X (an M-mode rule under either MML value), entry 1 locked
  // R/W NA4 on tohost, MML and MMWP, then entry 0 as a locked shared-code rule (W and X, R = 0:
  // stored only under MML, written while RLB is set), then RLB cleared unless sec_rlb.
  local function void pmp_init();
    bit          [31:0] bytes = itcm_end - base;
    int unsigned        first = sec_on() ? 2 : 1;
    foreach (pmp_cfg_sh[e]) pmp_cfg_sh[e] = 8'h0;
    if (sec_on()) e32(E::csr(3'b101, 5'd0, 12'h747, 5'd4));  // csrwi mseccfg, RLB
    if ($urandom % 2) begin
      li(5'd26, itcm_end >> 2);
      pmp_cfg_sh[0] = 8'h0d | {6'b0, 1'($urandom), 1'b0};  // TOR, X, R, W random
    end else begin
      li(5'd26, (base >> 2) | ((bytes >> 3) - 1));
      pmp_cfg_sh[0] = 8'h1d | {6'b0, 1'($urandom), 1'b0};  // NAPOT, X, R, W random
    end
    if (sec_on()) pmp_cfg_sh[0] = (pmp_cfg_sh[0] & 8'h18) | 8'h85;  // L, X, R
    e32(E::csr(3'b001, 5'd0, 12'h3b0, 5'd26));
    if (sec_on()) begin
      li(5'd26, tohost_addr >> 2);
      e32(E::csr(3'b001, 5'd0, 12'h3b1, 5'd26));
      pmp_cfg_sh[1] = 8'h93;  // L, NA4, W, R
    end
    for (int unsigned e = first; e < pmp_regions; e++) begin
      bit [31:0] addr;
      bit [ 7:0] cfg;
      pmp_random_entry(1'b1, addr, cfg);
      li(5'd26, addr);
      e32(E::csr(3'b001, 5'd0, 12'h3b0 + 12'(e), 5'd26));
      pmp_cfg_sh[e] = cfg;
    end
    for (int unsigned r = 0; r < (pmp_regions + 3) / 4; r++) pmp_write_cfg_reg(r);
    if (sec_on()) begin
      bit [4:0] sec = {3'b0, sec_mmwp, sec_mml};
      if (sec != 0) e32(E::csr(3'b110, 5'd0, 12'h747, sec));  // csrsi mseccfg, MML/MMWP
      if (sec_mml) begin
        pmp_cfg_sh[0] = (pmp_cfg_sh[0] & 8'h18) | 8'h86;  // L, X, W: shared code
        pmp_write_cfg_reg(0);
      end
      if (!sec_rlb) e32(E::csr(3'b111, 5'd0, 12'h747, 5'd4));  // csrci mseccfg, RLB
    end
  endfunction

  // Rewrites one random entry other than the reserved ones (never locking it; a locked entry
  // ignores the writes unless mseccfg.RLB is set).
  local function void seg_pmp_rewrite();
    int unsigned        e = urange(sec_on() ? 2 : 1, pmp_regions - 1);
    bit          [31:0] addr;
    bit          [ 7:0] cfg;
    pmp_random_entry(1'b0, addr, cfg);
    li(5'd26, addr);
    e32(E::csr(3'b001, 5'd0, 12'h3b0 + 12'(e), 5'd26));
    if (!pmp_cfg_sh[e][7]) pmp_cfg_sh[e] = cfg;
    pmp_write_cfg_reg(e / 4);
  endfunction

  // mseccfg: set or clear RLB (refused once it is 0 with an entry locked), or try to clear the
  // sticky MML and MMWP. In U-mode these trap and are skipped.
  local function void seg_seccfg();
    bit [4:0] rd = dst();
    case ($urandom % 3)
      0:       e32(E::csr(3'b110, 5'd0, 12'h747, 5'd4));  // csrsi mseccfg, RLB
      1:       e32(E::csr(3'b111, 5'd0, 12'h747, 5'd4));  // csrci mseccfg, RLB
      default: e32(E::csr(3'b111, 5'd0, 12'h747, 5'd3));  // csrci mseccfg, MML | MMWP
    endcase
    e32(E::csr(3'b010, rd, 12'h747, 5'd0));  // csrr rd, mseccfg
    wrote(rd);
  endfunction

  // M to U: mepc = the next label, MPP = U, MRET (in U-mode these trap and are skipped).
  local function void seg_to_user();
    int        l = new_label();
    bit [31:0] at = pc;
    e32(E::auipc(5'd26, 20'h0));
    fix(FX_PCREL, l, 0, 5'd26, 0, at);
    e32(32'h0);
    e32(E::csr(3'b001, 5'd0, 12'h341, 5'd26));  // csrw mepc, x26
    e32(E::lui(5'd27, 20'h2));
    e32(E::addi(5'd27, 5'd27, -2048));
    e32(E::csr(3'b011, 5'd0, 12'h300, 5'd27));  // csrc mstatus, MPP
    e32(E::mret());
    bind_label(l);
  endfunction

  // M-mode loads and stores with MPRV = 1 and MPP = U, then MPRV cleared.
  local function void seg_mprv();
    e32(E::lui(5'd26, 20'h20));  // 0x20000: MPRV
    e32(E::csr(3'b010, 5'd0, 12'h300, 5'd26));
    e32(E::lui(5'd27, 20'h2));
    e32(E::addi(5'd27, 5'd27, -2048));
    e32(E::csr(3'b011, 5'd0, 12'h300, 5'd27));  // MPP = U
    repeat (urange(
        1, 3
    )) begin
      int unsigned sz = rand_size();
      if ($urandom % 2) store_at(data_off(sz), sz, src());
      else load_at(data_off(sz), sz, $urandom % 2, dst());
    end
    e32(E::lui(5'd26, 20'h20));
    e32(E::csr(3'b011, 5'd0, 12'h300, 5'd26));  // csrc mstatus, MPRV
  endfunction

  // ---------------------------------------------------------------------------------------------
  // RV32F segments (fp_en): FP register recency, operand values, rounding modes
  // ---------------------------------------------------------------------------------------------
  local bit [4:0] frecent[$];

  // Single-precision values biased to the classes and corners: a class drawn first (signed
  // zeros, subnormals, the corner normals of the table, infinities, quiet and signalling NaNs with
  // random payloads, tiny and huge normals for underflow and overflow, random exponents near 1,
  // random bits), then a value of it.
  local function bit [31:0] fp_value();
    bit [31:0] v[16] = '{
        32'h3f80_0000,
        32'hbf80_0000,
        32'h3f00_0000,
        32'h4000_0000,
        32'h4040_0000,
        32'h3eaa_aaab,
        32'h7f7f_ffff,
        32'h0080_0000,
        32'h3f80_0001,
        32'h4b80_0000,
        32'h4f00_0000,
        32'hcf00_0000,
        32'h4eff_ffff,
        32'h4020_0000,
        32'h3f7f_ffff,
        32'h0080_0001
    };
    bit s = 1'($urandom);
    case ($urandom % 10)
      0:       return {s, 31'h0};
      1:       return {s, 8'h00, 23'(($urandom % 2) ? 1 : $urandom)};  // subnormal (never zero)
      2:       return {s, 8'hff, 23'h0};
      3:       return {s, 8'hff, 1'b1, 22'($urandom)};  // quiet NaN
      4:       return {s, 8'hff, 1'b0, 22'($urandom | 1)};  // signalling NaN (payload not zero)
      5:       return {s, 8'(urange(1, 40)), 23'($urandom)};  // tiny normal: products underflow
      6:       return {s, 8'(urange(200, 254)), 23'($urandom)};  // huge normal: products overflow
      7:       return {s, 8'(urange(100, 154)), 23'($urandom)};
      8:       return $urandom;
      default: return v[$urandom%16] ^ {s, 31'h0};
    endcase
  endfunction

  // FP sources: one of the last four FP destinations (RAW distance 0..3), one of f24 .. f31
  // (special and random values, reloaded by w_fp_special segments; never a destination
  // otherwise), or any of f0 .. f23.
  local function bit [4:0] fsrc();
    int unsigned k = $urandom % 100;
    if (frecent.size() != 0 && k < 35) begin
      int unsigned d = $urandom % ((frecent.size() < 4) ? frecent.size() : 4);
      return frecent[frecent.size()-1-d];
    end
    if (k < 70) return 5'(24 + $urandom % 8);
    return fdst();
  endfunction

  local function bit [4:0] fdst();
    return 5'(urange(0, 23));
  endfunction

  local function void fwrote(bit [4:0] r);
    frecent.push_back(r);
    if (frecent.size() > 8) void'(frecent.pop_front());
  endfunction

  // A static rounding mode, or DYN (frm holds a legal mode outside seg_fp_exc)
  local function bit [2:0] fp_rm();
    return ($urandom % 10 < 3) ? 3'b111 : 3'($urandom % 5);
  endfunction

  // f[rd] = a special or random value (through an integer register)
  local function void fp_load_value(bit [4:0] rd);
    bit [4:0] t = dst();
    li(t, fp_value());
    e32(E::fp_op(7'h78, 3'b000, rd, t, 5'd0));  // fmv.w.x
    wrote(t);
    fwrote(rd);
  endfunction

  // An FP-unit op with an FP destination: k selects the class (0..2 FMA pipe, 3 FMA fused,
  // 4 divide / square root, 5 sign injection / min / max, 6 from an integer register)
  local function void fp_to_fp(bit [4:0] rd, int unsigned k);
    bit [4:0] a = fsrc();
    bit [4:0] b = fsrc();
    case (k)
      0, 1, 2: begin
        bit [6:0] f7s[3] = '{7'h00, 7'h04, 7'h08};  // fadd, fsub, fmul
        e32(E::fp_op(f7s[$urandom%3], fp_rm(), rd, a, b));
      end
      3: e32(E::fp_r4($urandom % 4, fp_rm(), rd, a, b, fsrc()));
      4: begin
        if ($urandom % 2) e32(E::fp_op(7'h0c, fp_rm(), rd, a, b));  // fdiv
        else e32(E::fp_op(7'h2c, fp_rm(), rd, a, 5'd0));  // fsqrt
      end
      5: begin
        if ($urandom % 2) e32(E::fp_op(7'h10, 3'($urandom % 3), rd, a, b));  // fsgnj[n,x]
        else e32(E::fp_op(7'h14, 3'($urandom % 2), rd, a, b));  // fmin, fmax
      end
      default: begin
        bit [4:0] x = src();
        case ($urandom % 3)
          0:       e32(E::fp_op(7'h78, 3'b000, rd, x, 5'd0));  // fmv.w.x
          1:       e32(E::fp_op(7'h68, fp_rm(), rd, x, 5'd0));  // fcvt.s.w
          default: e32(E::fp_op(7'h68, fp_rm(), rd, x, 5'd1));  // fcvt.s.wu
        endcase
      end
    endcase
    fwrote(rd);
  endfunction

  // An FP-unit op with an integer destination: compare, classify, move, convert
  local function void fp_to_int(bit [4:0] rd);
    bit [4:0] a = fsrc();
    case ($urandom % 6)
      0:       e32(E::fp_op(7'h50, 3'($urandom % 3), rd, a, fsrc()));  // fle, flt, feq
      1:       e32(E::fp_op(7'h70, 3'b001, rd, a, 5'd0));  // fclass
      2:       e32(E::fp_op(7'h70, 3'b000, rd, a, 5'd0));  // fmv.x.w
      3:       e32(E::fp_op(7'h60, fp_rm(), rd, a, 5'd1));  // fcvt.wu.s
      default: e32(E::fp_op(7'h60, fp_rm(), rd, a, 5'd0));  // fcvt.w.s
    endcase
    wrote(rd);
  endfunction

  // FP-to-FP chains (RAW distance 0..3 through frecent), integer work beside (pairs), a long
  // divide or square root with independent and dependent FMA-pipe ops behind it
  local function void seg_fp();
    if ($urandom % 5 == 0) begin
      bit [4:0] q = fdst();
      fp_to_fp(q, 4);
      repeat (urange(
          1, 4
      )) begin
        fp_to_fp(fdst(), urange(0, 3));
        if ($urandom % 2) filler();
      end
      if ($urandom % 2) begin
        bit [4:0] d = fdst();
        e32(E::fp_op(7'h00, fp_rm(), d, q, fsrc()));  // reads the quotient
        fwrote(d);
      end
      return;
    end
    repeat (urange(
        1, 5
    )) begin
      fp_to_fp(fdst(), urange(0, 6));
      if ($urandom % 3 == 0) filler();
    end
  endfunction

  // FP-to-integer (an integer consumer right behind) and integer-to-FP (forwarded sources)
  local function void seg_fp_int();
    bit [4:0] rd = dst();
    if ($urandom % 2) begin
      fp_to_int(rd);
      if ($urandom % 3 != 0) begin
        bit [4:0] d = dst();
        e32(E::op(7'b0000000, 3'b000, d, rd, src()));
        wrote(d);
      end
    end else begin
      bit [4:0] f = fdst();
      alu_into(rd);
      wrote(rd);
      fp_to_fp(f, 6);
      if ($urandom % 2) fp_to_int(dst());
    end
  endfunction

  // FLW into an FP op (load-to-FP), an FP result into FSW (FP-to-store) and a load of it, the
  // compressed forms on the base x8
  local function void seg_fp_mem();
    case ($urandom % 3)
      0: begin
        bit [4:0] f = fdst();
        bit [4:0] d = fdst();
        e32(E::flw(f, 5'd31, data_off(4)));
        fwrote(f);
        e32(E::fp_op(7'h08, fp_rm(), d, f, fsrc()));
        fwrote(d);
      end
      1: begin
        bit [4:0] f = fdst();
        int       off = data_off(4);
        fp_to_fp(f, urange(0, 5));
        e32(E::fsw(f, 5'd31, off));
        if ($urandom % 2) begin
          bit [4:0] rd = dst();
          e32(E::load(3'b010, rd, 5'd31, off));
          wrote(rd);
        end
      end
      default: begin
        int       uoff = int'(urange(0, 31)) * 4;
        bit [4:0] fs = 5'(8 + $urandom % 8);
        bit [4:0] fl = 5'(8 + $urandom % 8);
        if (allow_rvc) begin
          e16(E::c_fsw(fs, 5'd8, uoff));
          e16(E::c_flw(fl, 5'd8, uoff));
        end else begin
          e32(E::fsw(fs, 5'd8, uoff));
          e32(E::flw(fl, 5'd8, uoff));
        end
        fwrote(fl);
      end
    endcase
  endfunction

  // fflags, frm and fcsr accesses right behind FP ops (they wait for the FP unit to drain)
  local function void seg_fp_csr();
    bit [4:0] rd = dst();
    repeat (urange(1, 3)) fp_to_fp(fdst(), urange(0, 5));
    case ($urandom % 6)
      0: e32(E::csr(3'b010, rd, 12'h001, 5'd0));  // csrr fflags
      1: e32(E::csr(3'b010, rd, 12'h003, 5'd0));  // csrr fcsr
      2: e32(E::csr(3'b001, rd, 12'h001, 5'd0));  // csrrw rd, fflags, x0: read and clear
      3: e32(E::csr(3'b101, rd, 12'h002, 5'($urandom % 5)));  // csrrwi rd, frm, 0..4
      4: e32(E::csr(3'b010, rd, 12'h002, 5'd0));  // csrr frm
      default: begin  // fcsr written with a legal frm and random flags
        li(rd, {24'h0, 3'($urandom % 5), fdst()});
        e32(E::csr(3'b001, 5'd0, 12'h003, rd));
      end
    endcase
    wrote(rd);
  endfunction

  // Illegal F instructions: with mstatus.FS = Off (then set to Initial again), a reserved rm, DYN
  // with a reserved frm (then a legal frm again)
  local function void seg_fp_exc();
    bit [4:0] t = dst();
    case ($urandom % 3)
      0: begin
        li(t, 32'h6000);
        e32(E::csr(3'b011, 5'd0, 12'h300, t));  // csrc mstatus, FS
        case ($urandom % 4)
          0:       fp_to_fp(fdst(), urange(0, 6));
          1:       fp_to_int(dst());
          2:       e32(E::flw(fdst(), 5'd31, data_off(4)));
          default: e32(E::csr(3'b010, dst(), 12'h001, 5'd0));  // csrr fflags
        endcase
        li(t, 32'h2000);
        e32(E::csr(3'b010, 5'd0, 12'h300, t));  // csrs mstatus, FS = Initial
      end
      1: e32(E::fp_op(7'h00, 3'(5 + $urandom % 2), fdst(), fsrc(), fsrc()));
      default: begin
        e32(E::csr(3'b101, 5'd0, 12'h002, 5'(5 + $urandom % 3)));  // csrwi frm, 5..7
        e32(E::fp_op(7'h08, 3'b111, fdst(), fsrc(), fsrc()));  // fmul, DYN: illegal
        e32(E::csr(3'b101, 5'd0, 12'h002, 5'($urandom % 5)));  // csrwi frm, 0..4
      end
    endcase
    wrote(t);
  endfunction

  // Picks a dense load-store segment with the share of its weight; without the weight (or
  // without the pointer areas) it draws no random number.
  local function bit dense_segment(int unsigned base_tot);
    if (axi_base == 0 || axi_ptrs == 0 || w_axi_dense == 0) return 1'b0;
    if ($urandom % (w_axi_dense + base_tot) >= w_axi_dense) return 1'b0;
    seg_axi_dense();
    return 1'b1;
  endfunction

  // Picks an FP segment with the share of its weights; 0 when none was emitted. Without FP
  // weights it draws no random number (the other profiles' programs stay the same).
  local function bit fp_segment(int unsigned base_tot);
    int unsigned wf = fp_en ? w_fp + w_fp_int + w_fp_mem + w_fp_csr + w_fp_special +
        (allow_exc ? w_fp_exc : 0) : 0;
    int unsigned k;
    if (wf == 0) return 1'b0;
    k = $urandom % (wf + base_tot);
    if (k >= wf) return 1'b0;
    if (k < w_fp) seg_fp();
    else if (k < w_fp + w_fp_int) seg_fp_int();
    else if (k < w_fp + w_fp_int + w_fp_mem) seg_fp_mem();
    else if (k < w_fp + w_fp_int + w_fp_mem + w_fp_csr) seg_fp_csr();
    else if (k < w_fp + w_fp_int + w_fp_mem + w_fp_csr + w_fp_special)
      repeat (urange(1, 4)) fp_load_value(5'(24 + $urandom % 8));
    else seg_fp_exc();
    return 1'b1;
  endfunction

  // Start of a program with fp_en: FS = Initial, frm and every FP register set
  local function void fp_init();
    bit [4:0] t = 5'd27;
    frecent.delete();
    li(t, 32'h2000);
    e32(E::csr(3'b010, 5'd0, 12'h300, t));  // csrs mstatus, FS = Initial
    e32(E::csr(3'b101, 5'd0, 12'h002, 5'($urandom % 5)));  // csrwi frm
    for (int r = 0; r < 32; r++) begin
      li(t, fp_value());
      e32(E::fp_op(7'h78, 3'b000, 5'(r), t, 5'd0));  // fmv.w.x
    end
    frecent.delete();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Whole program
  // ---------------------------------------------------------------------------------------------
  function ib_mem_image generate_program();
    int        l_init;
    bit [31:0] handler;
    img    = new();
    pc     = base;
    n_insn = 0;
    fixes.delete();
    label_addr.delete();
    n_labels = 0;
    l_init   = new_label();
    recent.delete();
    no_link = 1'b0;
    l_stub  = new_label();
    if (irq_en) begin
      int idx[$];
      idx = pool.find_first_index(r) with (r == 5'd25);
      if (idx.size() != 0) pool.delete(idx[0]);  // x25: interrupt stack
      l_intr = new_label();
    end
    fix(FX_J, l_init, 0, 5'd0);
    e32(32'h0);
    // Trap handler: resume a fetch fault at x28; otherwise skip the instruction at mepc.
    handler = pc;
    begin
      int l_skip = new_label();
      int l_other = new_label();
      e32(E::csr(3'b010, 5'd26, 12'h342, 5'd0));  // csrr x26, mcause
      if (irq_en) handler_sys_entry();
      e32(E::addi(5'd27, 5'd0, 1));
      fix(FX_B, l_other, 3'b001, 5'd26, 5'd27);  // bne x26, x27: not a fetch fault
      e32(32'h0);
      e32(E::csr(3'b001, 5'd0, 12'h341, 5'd28));  // csrw mepc, x28
      e32(E::mret());
      bind_label(l_other);
      if (pmp_en) handler_ecall_user();
      e32(E::csr(3'b010, 5'd26, 12'h341, 5'd0));  // csrr x26, mepc
      e32(E::load(3'b101, 5'd27, 5'd26, 0));  // lhu x27, 0(x26)
      e32(E::i_type(3, 5'd27, 3'b111, 5'd27, E::OpImm));  // andi x27, x27, 3
      e32(E::addi(5'd26, 5'd26, 2));
      e32(E::addi(5'd27, 5'd27, -3));
      fix(FX_B, l_skip, 3'b001, 5'd27, 5'd0);  // bne x27, x0: compressed
      e32(32'h0);
      e32(E::addi(5'd26, 5'd26, 2));
      bind_label(l_skip);
      e32(E::csr(3'b001, 5'd0, 12'h341, 5'd26));  // csrw mepc, x26
      e32(E::mret());
    end
    if (nmi_vector != 0) emit_nmi_handler();
    if (irq_en && irq_nest) emit_irq_body();
    if (irq_en && irq_vectored) handler = emit_vector_table(handler) | 32'h1;
    bind_label(l_init);
    li(5'd26, handler);
    e32(E::csr(3'b001, 5'd0, 12'h305, 5'd26));  // csrw mtvec, x26
    li(5'd31, data_base);
    li(5'd8, data_base);
    li(5'd29, fault_addr);
    e32(E::addi(5'd30, 5'd0, 0));
    if (nmi_vector != 0) e32(E::csr(3'b110, 5'd0, 12'h744, 5'd8));  // csrsi mnstatus, NMIE
    if (pmp_en) pmp_init();
    foreach (pool[i]) li(pool[i], rand_value());
    if (axi_base != 0) axi_init();
    if (fp_en) fp_init();
    if (irq_en) irq_start();
    for (int s = 0; s < n_segments && pc < base + limit_bytes - 256; s++) segment();
    // End (from U-mode an ECALL returns in M-mode): every dirty line written back, then
    // tohost = 1, then spin. The DC_BUSY poll and the tohost value use x30 (the loop counter,
    // free here), not a handler register: a handler (x26/x27) taken between two of these
    // instructions leaves x30 as it was.
    if (pmp_en) e32(E::ecall());
    if (axi_base != 0) whole_op(5'd30, 4);
    li(5'd29, tohost_addr);
    e32(E::addi(5'd30, 5'd0, 1));
    e32(E::store(3'b010, 5'd30, 5'd29, 0));
    e32(E::jal(5'd0, 0));
    if (itcm_end != 0) emit_stub();
    finalize();
    img.syms["_start"] = base;
    img.syms["tohost"] = tohost_addr;
    return img;
  endfunction

endclass : ib_rand_prog
