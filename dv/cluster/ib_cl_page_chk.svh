// ib_cl_page_chk: an independent model of the cluster page (cluster chapter, cluster page;
// interrupt chapter, machine timer) driven by both cores' retirement records, checking what the
// cores read there, the timer and software interrupt requests each core's pipeline sees, the
// interrupts the cores take and the cluster's event counters. A device access is performed
// before its record, so a register access took effect in the Skew cycles up to its record.
//   reads: CL_INFO from the configuration, CL_CORE the reading core, MTIME/MTIMEH and the time
//     CSR from the timer model, the RW registers as last written (reset values where the chapter
//     gives them; a write of the other core within Skew cycles allows either value), L2STS and
//     HALTSTS reserved bits zero and HALTSTS of the reading core not halted;
//   timer: mtime counts one per cycle from an unknown start t0 (PRESCALE and MTIME are not
//     written by the programs that use it); each read narrows [t0_lo, t0_hi] and must leave it
//     non-empty; core c's MTIP must be 1 once mtime >= MTIMECMPc has held for Margin cycles
//     and 0 while mtime < MTIMECMPc (chapter: registered, one cycle after the registers), MSIP
//     the written MSIPc bit, both outside Margin cycles around a write;
//   takes: each interrupt record's cause is MSIP, MTIP or an external source; the takes are
//     counted per core and cause, and the latency is measured from the event (the record of the
//     last store of 1 to MSIPc before the handler's first instruction, mtime reaching the
//     compare) to the record of the handler's first instruction;
//   counters: each read of L2CNT_AXIRD, L2CNT_AXIWR and L2CNT_SNOOP must lie between the bench's
//     counts of AR, AW and snoop handshakes over the enabled time since the last clear, taken
//     with the access skews inward and outward; L2CNT_MISS against the line reads (IDs 0 to 7),
//     whose AR may follow the miss by up to MissLag cycles; L2CNT_VICTWB at most the line writes
//     (IDs 8 to 11); L2CNT_ECCFIX zero (no error is injected). Checked at the end of the test;
//   maintenance (programs with the symbol cl_l2op_memchk): after a clean or flush by address
//     of core c, the first L2STS read of c with BUSY clear: the memory behind the L2 holds core
//     c's model value of the line's word at L2OPADDR (L2 chapter: when BUSY falls the dirty
//     data are in memory).
class ib_cl_page_chk;

  localparam int unsigned Skew = 8;  // access performed at most this many cycles before its record
  localparam int unsigned Margin = 8;  // register to interrupt input
  localparam int unsigned CntLag = 4;  // event to counter
  localparam int unsigned MissLag = 256;  // miss to its line read's AR
  localparam int unsigned Delay = 24;  // interrupt inputs are checked this many cycles late

  localparam bit [11:0] O_INFO = 12'h000, O_CORE = 12'h004, O_MTIME = 12'h010, O_MTIMEH = 12'h014;
  localparam bit [11:0] O_PRESCALE = 12'h018, O_CMP0 = 12'h020, O_CMP0H = 12'h024;
  localparam bit [11:0] O_CMP1 = 12'h028, O_CMP1H = 12'h02C, O_MSIP0 = 12'h030, O_MSIP1 = 12'h034;
  localparam bit [11:0] O_HALTGRP = 12'h040, O_HALTSTS = 12'h044, O_L2CTRL = 12'h080;
  localparam bit [11:0] O_L2OP = 12'h084, O_L2OPADDR = 12'h088, O_L2STS = 12'h08C;
  localparam bit [11:0] O_L2INJ = 12'h090, O_INJMASK = 12'h094, O_INJMASKH = 12'h098;
  localparam bit [11:0] O_CLNMI = 12'h0A0, O_CNTCTL = 12'h0C0;
  localparam bit [11:0] O_LOOKUP = 12'h0D0, O_HIT = 12'h0D4, O_MISS = 12'h0D8, O_SNOOP = 12'h0DC;
  localparam bit [11:0] O_BINV = 12'h0E0, O_VICTWB = 12'h0E4, O_ECCFIX = 12'h0E8;
  localparam bit [11:0] O_AXIRD = 12'h0EC, O_AXIWR = 12'h0F0;

  typedef struct {
    longint unsigned cyc;
    int              core;
    bit [31:0]       val;
  } acc_t;

  virtual ib_cl_if vif;
  ib_pkg::ib_cfg_t cfg;
  ib_cl_axi_cnt cnt;
  bit [31:0] page;
  // RW registers: value, implemented bits, known (reset value given or written), writes
  bit [31:0] rv[bit [11:0]];
  bit [31:0] rmask[bit [11:0]];
  bit rknown[bit [11:0]];
  longint unsigned rlast_wr[bit [11:0]];
  int rlast_core[bit [11:0]];
  bit [31:0] rprev[bit [11:0]];
  bit [31:0] l2op_written[$];
  // timer model
  longint t0_lo = 0;
  longint t0_hi = 64'sh3FFF_FFFF_FFFF_FFFF;
  bit timer_lost;  // PRESCALE or MTIME written: no timer checks
  int unsigned n_time_reads;
  // compare and MSIP histories per core: record cycles and values after each write
  longint unsigned cmp_cyc[2][$];
  bit [63:0] cmp_val[2][$];
  longint unsigned msip_cyc[2][$];
  bit msip_val[2][$];
  bit obs_mtip[2][$];  // observed at cycle cyc0 + i
  bit obs_msip[2][$];
  longint unsigned obs_cyc0;
  bit obs_started;
  longint unsigned n_irq_checked;
  // takes
  int unsigned n_take_tmr[2];
  int unsigned n_take_sw[2];
  int unsigned n_take_ext[2][int];
  int take_order[$];  // software takes: core
  bit pend_take[2];
  int pend_kind[2];  // 3 software, 7 timer, 16 + n external
  longint unsigned pend_start[2];
  bit [31:0] pend_vec[2];
  longint unsigned msip_set_cyc[2];  // record of the last store of 1 to MSIPc
  int unsigned lat_sw[$];
  int unsigned lat_tmr[$];
  longint unsigned rise_sw[2];  // last rise of the core's MSIP input, MTIP input
  longint unsigned rise_tmr[2];
  bit prev_sw[2];
  bit prev_tmr[2];
  int unsigned lat_sw_in[$];  // from the input's rise
  int unsigned lat_tmr_in[$];
  // counters
  acc_t cnt_rd[bit [11:0]][$];
  acc_t cntctl_wr[$];
  // maintenance memory checks
  ib_axi_mem_pkg::ib_axi_mem ram;
  bit memchk;
  bit op_pending[2];
  bit [31:0] op_addr[2];
  int unsigned n_memchk;
  bit trace;  // +CL_TRACE: each take
  bit failed;
  string fail_msg;

  function new(virtual ib_cl_if vif, ib_pkg::ib_cfg_t cfg, ib_cl_axi_cnt cnt);
    this.vif = vif;
    this.cfg = cfg;
    this.cnt = cnt;
    page     = cfg.LocalBase + 32'hF000;
    trace    = $test$plusargs("CL_TRACE");
    def(O_PRESCALE, 32'h0000_FFFF, 1'b1, 32'h0);
    def(O_CMP0, 32'hFFFF_FFFF, 1'b1, 32'hFFFF_FFFF);
    def(O_CMP0H, 32'hFFFF_FFFF, 1'b1, 32'hFFFF_FFFF);
    def(O_CMP1, 32'hFFFF_FFFF, 1'b1, 32'hFFFF_FFFF);
    def(O_CMP1H, 32'hFFFF_FFFF, 1'b1, 32'hFFFF_FFFF);
    def(O_MSIP0, 32'h1, 1'b1, 32'h0);
    def(O_MSIP1, 32'h1, 1'b1, 32'h0);
    def(O_HALTGRP, 32'h3, 1'b1, 32'h0);
    def(O_L2CTRL, 32'h1, 1'b1, 32'h1);
    def(O_L2OPADDR, 32'hFFFF_FFFF, 1'b0, 32'h0);
    def(O_INJMASK, 32'hFFFF_FFFF, 1'b0, 32'h0);
    def(O_INJMASKH, 32'h7F, 1'b0, 32'h0);
    def(O_CLNMI, 32'h1, 1'b1, 32'h0);
    for (int c = 0; c < 2; c++) begin
      cmp_cyc[c].push_back(0);
      cmp_val[c].push_back('1);
      msip_cyc[c].push_back(0);
      msip_val[c].push_back(1'b0);
    end
  endfunction

  local function void def(bit [11:0] o, bit [31:0] mask, bit known, bit [31:0] rst);
    rv[o]         = rst & mask;
    rmask[o]      = mask;
    rknown[o]     = known;
    rlast_wr[o]   = 0;
    rlast_core[o] = -1;
    rprev[o]      = rst & mask;
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[cl] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  local function bit [31:0] info_exp();
    return {16'(cfg.L2Bytes / 1024), 8'(cfg.L2Ways), 4'h0, 4'd2};
  endfunction

  local function void timer_read(int c, longint unsigned r, bit [31:0] v, string what);
    longint lo = longint'(r) - Skew - longint'(v);
    longint hi = longint'(r) - longint'(v);
    if (timer_lost) return;
    n_time_reads++;
    if (lo > t0_lo) t0_lo = lo;
    if (hi < t0_hi) t0_hi = hi;
    if (t0_lo > t0_hi) begin
      fail($sformatf(
           "core %0d: %s read %0d at cycle %0d: not one count per cycle (mtime start %0d .. %0d)",
           c,
           what,
           v,
           r,
           hi,
           lo
           ));
    end
  endfunction

  local function bit [63:0] cmp_now(int c);
    return cmp_val[c][$];
  endfunction

  local function void store(int c, ib_pkg::ib_retire_t r);
    bit [11:0] o = r.mem_addr[11:0] & 12'hFFC;
    bit [31:0] m = {{8{r.mem_be[3]}}, {8{r.mem_be[2]}}, {8{r.mem_be[1]}}, {8{r.mem_be[0]}}};
    if (o == O_MTIME || o == O_MTIMEH || o == O_PRESCALE) timer_lost = 1'b1;
    if (o == O_L2OP) begin
      l2op_written.push_back(r.mem_wdata & 32'h13);
      if (memchk && !r.mem_wdata[4] && r.mem_wdata[1:0] inside {2'd1, 2'd2} &&
          rknown[O_L2OPADDR]) begin
        op_pending[c] = 1'b1;
        op_addr[c]    = {rv[O_L2OPADDR][31:2], 2'b00};
      end
    end
    if (o == O_CNTCTL) cntctl_wr.push_back('{vif.cycle, c, r.mem_wdata});
    if (!rv.exists(o)) return;
    rprev[o]      = rv[o];
    rv[o]         = ((rv[o] & ~m) | (r.mem_wdata & m)) & rmask[o];
    rknown[o]     = rknown[o] || m == '1;
    rlast_wr[o]   = vif.cycle;
    rlast_core[o] = c;
    for (int k = 0; k < 2; k++) begin
      if (o == (k ? O_CMP1 : O_CMP0) || o == (k ? O_CMP1H : O_CMP0H)) begin
        cmp_cyc[k].push_back(vif.cycle);
        cmp_val[k].push_back({rv[k?O_CMP1H : O_CMP0H], rv[k?O_CMP1 : O_CMP0]});
      end
      if (o == (k ? O_MSIP1 : O_MSIP0)) begin
        msip_cyc[k].push_back(vif.cycle);
        msip_val[k].push_back(rv[o][0]);
        if (rv[o][0]) msip_set_cyc[k] = vif.cycle;
      end
    end
  endfunction

  local function void load(int c, ib_pkg::ib_retire_t r);
    bit    [11:0] o = r.mem_addr[11:0] & 12'hFFC;
    bit    [31:0] v = r.mem_rdata;
    string        n = $sformatf("core %0d: cluster page offset %h read %h", c, o, v);
    case (o)
      O_INFO: if (v != info_exp()) fail($sformatf("%s, CL_INFO expected %h", n, info_exp()));
      O_CORE: if (v != 32'(c)) fail($sformatf("%s, CL_CORE expected %0d", n, c));
      O_MTIME: timer_read(c, vif.cycle, v, "MTIME");
      O_MTIMEH: if (!timer_lost && v != 0) fail($sformatf("%s, MTIMEH expected 0", n));
      O_HALTSTS: begin
        if ((v & ~32'h0000_0303) != 0) fail($sformatf("%s, HALTSTS reserved bits set", n));
        if (v[c]) fail($sformatf("%s, HALTSTS: the reading core halted", n));
      end
      O_L2STS: begin
        if ((v & ~32'h3) != 0) fail($sformatf("%s, L2STS reserved bits set", n));
        if (!v[0] && op_pending[c]) begin
          bit [31:0] m, w;
          op_pending[c] = 1'b0;
          void'(ib_ref_dpi_pkg::ib_ref_select(c));
          for (int b = 0; b < 4; b++) m[8*b+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(op_addr[c] + b);
          void'(ib_ref_dpi_pkg::ib_ref_select(0));
          w = ram.read32(op_addr[c]);
          n_memchk++;
          if (w != m) begin
            fail($sformatf(
                 "%s: BUSY clear after the clean/flush of %h, memory holds %h, the model %h",
                 n,
                 op_addr[c],
                 w,
                 m
                 ));
          end
        end
      end
      O_L2OP: begin
        bit ok = 1'b0;
        foreach (l2op_written[i]) if ((v & 32'h13) == l2op_written[i]) ok = 1'b1;
        if (l2op_written.size() != 0 && !ok) fail($sformatf("%s, L2OP: no operation written", n));
      end
      O_LOOKUP, O_HIT, O_MISS, O_SNOOP, O_BINV, O_VICTWB, O_ECCFIX, O_AXIRD, O_AXIWR:
      cnt_rd[o].push_back('{vif.cycle, c, v});
      O_CNTCTL: begin
        // EN as last written (reset 1); CLR reads are not specified
        bit en = 1'b1;
        foreach (cntctl_wr[i]) en = cntctl_wr[i].val[0];
        if (v[0] != en && !(cntctl_wr.size() != 0 && vif.cycle - cntctl_wr[$].cyc <= Skew &&
                            cntctl_wr[$].core != c)) begin
          fail($sformatf("%s, L2CNTCTL.EN expected %0d", n, en));
        end
      end
      default: begin
        if (rv.exists(o) && rknown[o]) begin
          bit other = rlast_core[o] >= 0 && rlast_core[o] != c &&
                      vif.cycle - rlast_wr[o] <= 2 * Skew;
          if ((v & rmask[o]) != rv[o] && !(other && (v & rmask[o]) == rprev[o])) begin
            fail($sformatf("%s, expected %h (as written, bits %h)", n, rv[o], rmask[o]));
          end
          if ((v & ~rmask[o]) != 0) fail($sformatf("%s, unimplemented bits set", n));
        end
      end
    endcase
  endfunction

  local function void take(int c, ib_pkg::ib_retire_t r);
    int k;
    if (r.nmi) return;
    if (r.cause == 32'h8000_0003) begin
      n_take_sw[c]++;
      take_order.push_back(c);
      k = 3;
    end else if (r.cause == 32'h8000_0007) begin
      n_take_tmr[c]++;
      k = 7;
    end else if (r.cause[31] && r.cause[30:0] >= 16) begin
      k = int'(r.cause[30:0]);
      if (!n_take_ext[c].exists(k - 16)) n_take_ext[c][k-16] = 0;
      n_take_ext[c][k-16]++;
    end else begin
      fail($sformatf("core %0d: interrupt with cause %h at pc %h", c, r.cause, r.pc));
      return;
    end
    pend_take[c] = 1'b1;
    pend_kind[c] = k;
    pend_vec[c]  = r.next_pc;
    // The MSIP store is performed before its record, which may come after the take: the
    // start of a software take is set at the handler's first record (below).
    if (k == 7) pend_start[c] = longint'(cmp_now(c)) + (t0_lo + t0_hi) / 2;
    else pend_start[c] = vif.cycle;
  endfunction

  // One record of core c.
  function void record(int c, ib_pkg::ib_retire_t r);
    if (r.kind == ib_pkg::RET_INTR) begin
      take(c, r);
      return;
    end
    if (r.kind != ib_pkg::RET_INSN) return;
    if (pend_take[c] && r.pc == pend_vec[c]) begin
      pend_take[c] = 1'b0;
      if (pend_kind[c] == 3) pend_start[c] = msip_set_cyc[c];
      if (trace) begin
        $display("[cl] cycle %0d core %0d: handler of cause %0d, event at cycle %0d", vif.cycle, c,
                 pend_kind[c], pend_start[c]);
      end
      if (pend_kind[c] == 3) begin
        lat_sw.push_back(int'(vif.cycle - pend_start[c]));
        lat_sw_in.push_back(int'(vif.cycle - rise_sw[c]));
      end
      if (pend_kind[c] == 7) begin
        lat_tmr.push_back(int'(vif.cycle - pend_start[c]));
        lat_tmr_in.push_back(int'(vif.cycle - rise_tmr[c]));
      end
    end
    // time and timeh CSR reads (csrrs/csrrc/csrrw... of 0xC01, 0xC81 with rd written)
    if (r.insn[6:0] == 7'h73 && r.insn[14:12] != 3'b000 && r.rd_we) begin
      if (r.insn[31:20] == 12'hC01) timer_read(c, vif.cycle, r.rd_wdata, "time CSR");
      if (r.insn[31:20] == 12'hC81 && !timer_lost && r.rd_wdata != 0) begin
        fail($sformatf("core %0d: timeh read %h, expected 0", c, r.rd_wdata));
      end
    end
    if (!r.mem_valid || r.mem_addr < page || r.mem_addr >= page + 32'h800) return;
    if (r.mem_we) store(c, r);
    else load(c, r);
  endfunction

  // The value of a history (record cycles cyc, values val) at cycle u, and whether a write
  // lies too close to u to decide.
  local function bit hist_at(const ref longint unsigned cyc[$], input longint unsigned u,
                             output int idx);
    idx = 0;
    foreach (cyc[i]) begin
      if (i == 0) continue;
      if (cyc[i] + Margin >= u && cyc[i] <= u + Skew) return 1'b1;
      if (cyc[i] < u) idx = i;
    end
    return 1'b0;
  endfunction

  // Once per cycle after the records: the interrupt inputs observed now; the inputs of Delay
  // cycles ago are checked against the model.
  function void sample ();
    longint unsigned u;
    if (!obs_started) begin
      obs_started = 1'b1;
      obs_cyc0    = vif.cycle;
    end
    for (int c = 0; c < 2; c++) begin
      bit t = vif.core_irq[c].mtip === 1'b1;
      bit m = vif.core_irq[c].msip === 1'b1;
      obs_mtip[c].push_back(t);
      obs_msip[c].push_back(m);
      if (t && !prev_tmr[c]) rise_tmr[c] = vif.cycle;
      if (m && !prev_sw[c]) rise_sw[c] = vif.cycle;
      prev_tmr[c] = t;
      prev_sw[c]  = m;
    end
    if (vif.cycle < obs_cyc0 + Delay) return;
    u = vif.cycle - Delay;
    for (int c = 0; c < 2; c++) begin
      int i;
      bit o_t = obs_mtip[c][u-obs_cyc0];
      bit o_s = obs_msip[c][u-obs_cyc0];
      if (!hist_at(msip_cyc[c], u, i)) begin
        n_irq_checked++;
        if (o_s != msip_val[c][i]) begin
          fail($sformatf(
               "core %0d: MSIP input %0d at cycle %0d, MSIP%0d is %0d", c, o_s, u, c, msip_val[c][i]
               ));
        end
      end
      if (!timer_lost && !hist_at(cmp_cyc[c], u, i)) begin
        bit     [63:0] cmp = cmp_val[c][i];
        longint        mt_hi = longint'(u) - t0_lo;  // largest mtime at u
        longint        mt_lo = longint'(u) - Margin - t0_hi;  // smallest mtime Margin cycles before
        if (mt_lo >= 0 && cmp[63:62] == 0 && mt_lo >= longint'(cmp) && !o_t) begin
          fail($sformatf(
               "core %0d: MTIP low at cycle %0d, mtime >= %0d >= MTIMECMP%0d %0d",
               c,
               u,
               mt_lo,
               c,
               cmp
               ));
        end
        if ((cmp[63:62] != 0 || mt_hi < longint'(cmp)) && o_t) begin
          fail(
              $sformatf(
              "core %0d: MTIP high at cycle %0d, mtime <= %0d < MTIMECMP%0d %h", c, u, mt_hi, c, cmp
              ));
        end
      end
    end
  endfunction

  // The bounds of a counter read at r: the enabled time since its last clear, each point of it
  // (a clear, an EN write, the read) somewhere in the Skew cycles up to its record. An event of
  // the bench's kind e happens dmin to dmax cycles after the counter counts it: the lower bound
  // takes the events certainly inside (the inner interval), the upper bound those possibly.
  local function void bounds(ib_cl_axi_cnt::ev_e e, longint unsigned r, int dmin, int dmax,
                             output longint lo, output longint hi, output bit ok);
    longint a_lo, a_hi;  // start of the enabled segment
    bit en = 1'b1;
    bit cleared = 1'b0;
    lo = 0;
    hi = 0;
    ok = 1'b0;
    foreach (cntctl_wr[i]) begin
      longint w_hi = longint'(cntctl_wr[i].cyc);
      longint w_lo = w_hi - Skew;
      if (cntctl_wr[i].cyc + 2 * Skew >= r) break;
      if (cntctl_wr[i].val[1]) begin
        cleared = 1'b1;
        lo      = 0;
        hi      = 0;
        a_lo    = w_lo;
        a_hi    = w_hi;
      end else if (cleared) begin
        if (en && !cntctl_wr[i].val[0]) begin
          seg(e, a_lo, a_hi, w_lo, w_hi, dmin, dmax, lo, hi);
        end
        if (!en && cntctl_wr[i].val[0]) begin
          a_lo = w_lo;
          a_hi = w_hi;
        end
      end
      en = cntctl_wr[i].val[0];
    end
    if (!cleared) return;
    if (en) seg(e, a_lo, a_hi, longint'(r) - Skew, longint'(r), dmin, dmax, lo, hi);
    ok = 1'b1;
  endfunction

  local function void seg(ib_cl_axi_cnt::ev_e e, longint a_lo, longint a_hi, longint b_lo,
                          longint b_hi, int dmin, int dmax, inout longint lo, inout longint hi);
    longint l = longint'(cnt.at(e, b_lo + dmin)) - longint'(cnt.at(e, a_hi + dmax));
    hi += longint'(cnt.at(e, b_hi + dmax)) - longint'(cnt.at(e, a_lo + dmin));
    if (l > 0) lo += l;
  endfunction

  local function void check_cnt(bit [11:0] o, string name, ib_cl_axi_cnt::ev_e e, int dmin,
                                int dmax, bit upper_only, output int unsigned n);
    n = 0;
    if (!cnt_rd.exists(o)) return;
    foreach (cnt_rd[o][i]) begin
      longint lo, hi;
      bit ok;
      bounds(e, cnt_rd[o][i].cyc, dmin, dmax, lo, hi, ok);
      if (!ok) continue;
      n++;
      if ((!upper_only && longint'(cnt_rd[o][i].val) < lo) || longint'(cnt_rd[o][i].val) > hi) begin
        fail($sformatf(
             "core %0d: %s read %0d at cycle %0d, the bench counted %0d .. %0d since the clear",
             cnt_rd[o][i].core,
             name,
             cnt_rd[o][i].val,
             cnt_rd[o][i].cyc,
             lo,
             hi
             ));
      end
    end
  endfunction

  // At the end of the test: the counter reads; a summary line.
  function void report();
    int unsigned n_rd, n_wr, n_snp, n_miss, n_vwb;
    check_cnt(O_AXIRD, "L2CNT_AXIRD", ib_cl_axi_cnt::E_AR, -int'(CntLag), 0, 1'b0, n_rd);
    check_cnt(O_AXIWR, "L2CNT_AXIWR", ib_cl_axi_cnt::E_AW, -int'(CntLag), 0, 1'b0, n_wr);
    check_cnt(O_SNOOP, "L2CNT_SNOOP", ib_cl_axi_cnt::E_SNP, -int'(CntLag), int'(CntLag), 1'b0,
              n_snp);
    check_cnt(O_MISS, "L2CNT_MISS", ib_cl_axi_cnt::E_AR_LINE, 0, int'(MissLag), 1'b0, n_miss);
    check_cnt(O_VICTWB, "L2CNT_VICTWB", ib_cl_axi_cnt::E_AW_WB, 0, int'(MissLag), 1'b1, n_vwb);
    if (cnt_rd.exists(O_ECCFIX)) begin
      foreach (cnt_rd[O_ECCFIX][i]) begin
        if (cnt_rd[O_ECCFIX][i].val != 0) begin
          fail($sformatf(
               "core %0d: L2CNT_ECCFIX read %0d at cycle %0d, no error was injected",
               cnt_rd[O_ECCFIX][i].core,
               cnt_rd[O_ECCFIX][i].val,
               cnt_rd[O_ECCFIX][i].cyc
               ));
        end
      end
    end
    $display(
        "[cl] page: %0d timer reads (mtime start %0d .. %0d), %0d interrupt-input checks, %0d %s",
        n_time_reads, t0_lo, t0_hi, n_irq_checked, n_memchk, "memory checks after L2 maintenance");
    $display(
        "[cl] page: counter reads checked: AXIRD %0d, AXIWR %0d, SNOOP %0d, MISS %0d, VICTWB %0d",
        n_rd, n_wr, n_snp, n_miss, n_vwb);
    for (int c = 0; c < 2; c++) begin
      string s = "";
      foreach (n_take_ext[c][k]) s = {s, $sformatf(" src%0d:%0d", k, n_take_ext[c][k])};
      $display("[cl] page: core %0d takes: software %0d, timer %0d, external%s", c, n_take_sw[c],
               n_take_tmr[c], s);
    end
    if (lat_sw.size() != 0) begin
      $display("[cl] %s", lat_line("the MSIP store's record", lat_sw));
      $display("[cl] %s", lat_line("the rise of the core's MSIP input", lat_sw_in));
    end
    if (lat_tmr.size() != 0) begin
      $display("[cl] %s", lat_line("mtime >= MTIMECMP (estimated)", lat_tmr));
      $display("[cl] %s", lat_line("the rise of the core's MTIP input", lat_tmr_in));
    end
  endfunction

  static function string lat_line(string from, int unsigned l[$]);
    int unsigned mn = l[0], mx = l[0];
    longint unsigned sum = 0;
    foreach (l[i]) begin
      if (l[i] < mn) mn = l[i];
      if (l[i] > mx) mx = l[i];
      sum += l[i];
    end
    return $sformatf(
        {
          "latency from %s to the handler's first instruction record: %0d takes, ",
          "min %0d, mean %0.1f, max %0d cycles"
        },
        from,
        l.size(),
        mn,
        real'(sum) / l.size(),
        mx
    );
  endfunction

endclass : ib_cl_page_chk
