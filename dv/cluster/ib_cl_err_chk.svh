// ib_cl_err_chk: bus errors of AXI memory in the cluster bench and the access-fault rule of the
// core checker, written from the architecture's errors section (SLVERR or DECERR on a load's
// critical refill beat: a precise load access fault, mtval = address; class uncorrected, which
// raises no NMI and no fault output after reset) and the L2 chapter (one error event of the L2's
// AXI read per R beat answered with an error). The program names read-error windows (symbols
// cl_rderr_base / cl_rderr_size answered SLVERR, cl_rderr2_base / cl_rderr2_size answered
// DECERR, on every beat of every read burst that touches them; writes answer OKAY), the number
// of loads each core makes into them (cl_buserr_loads, each of a line no one has read before;
// core 1's cl_buserr_loads1 when given) and the lines they touch in all (cl_buserr_lines). A
// window of allowed load faults that the memory model answers without error (an error the
// program injects in the L2: symbols cl_faultok_size and inj_b, its base) counts as a window
// of the rule below. Per record of core c:
//   a load access fault (RET_EXC, cause 5) of a load instruction whose mtval is in a window
//   (the model, with its fault injection on, checks that mtval is the load's address); any
//   other access fault, a load fault outside the windows, or an NMI before a write error: a
//   failure;
//   a load of AXI memory in a window that retired without the fault: a failure.
// At the end each core made cl_buserr_loads faults, and (with cl_buserr_lines not 0) core 0's
// result words 0 and 1 (the cluster collector's records of the L2's AXI read errors that the
// program checked, and its CNT_UNCORRECTED) are both cl_buserr_lines times the beats of a line
// read. Write errors (cl_wrerr_base / cl_wrerr_size: every write burst touching the window is
// answered SLVERR, reads OKAY): an error on a write-back is imprecise and fatal, and the
// cluster collector's fatal action after reset is NMI and FAULT, its NMI going to the core
// CLNMI names (0 after reset). So from the first B answered with an error on the L2's master
// on, fault_o may be high (safe state and reset request stay low, as the base test checks) and
// core 0 may take an NMI; fault_o must have risen, core 0 must have taken cl_wrerr_nmis NMIs and
// core 1 none, and fault_o must be low at the end (the program's handler clears FAULT_CAUSE).
class ib_cl_err_chk;

  localparam int unsigned CauseLoadAccess = 5;
  localparam int unsigned CauseStoreAccess = 7;
  localparam int unsigned CauseInsnAccess = 1;
  localparam bit [1:0] RespSlverr = 2'b10;  // AMBA AXI4 RRESP encodings
  localparam bit [1:0] RespDecerr = 2'b11;

  virtual ib_cl_if              vif;
  ib_pkg::ib_cfg_t              cfg;
  bit                    [31:0] win_base                                                     [$];
  bit                    [31:0] win_size                                                     [$];
  bit                    [ 1:0] win_resp                                                     [$];
  int unsigned                  exp_loads                                                    [2];
  int unsigned                  exp_lines;
  int unsigned                  n_fault                                                      [2];
  int unsigned                  n_nmi                                                        [2];
  int unsigned                  exp_nmis;
  bit                           wr_win;  // the program has a write-error window
  bit                           b_err_seen;  // a B answered with an error on the L2's master
  longint unsigned              t_b_err;
  bit                           fault_seen;
  ib_axi_pkg::ib_axi_vif        avif;
  bit                           active;
  bit                           failed;
  string                        fail_msg;

  function new(virtual ib_cl_if vif, ib_pkg::ib_cfg_t cfg, ib_axi_pkg::ib_axi_vif avif);
    this.vif  = vif;
    this.cfg  = cfg;
    this.avif = avif;
  endfunction

  // Reads the program's windows and gives them to the memory model (reads only).
  function void configure(ib_mem_image img, ib_axi_mem_pkg::ib_axi_mem_agent mem);
    if (!img.has_sym("cl_buserr_loads")) return;
    active       = 1'b1;
    exp_loads[0] = img.sym("cl_buserr_loads");
    exp_loads[1] = img.has_sym("cl_buserr_loads1") ? img.sym("cl_buserr_loads1") : exp_loads[0];
    exp_lines    = img.sym("cl_buserr_lines");
    if (img.has_sym("cl_rderr_base")) begin
      win_base.push_back(img.sym("cl_rderr_base"));
      win_size.push_back(img.sym("cl_rderr_size"));
      win_resp.push_back(RespSlverr);
    end
    if (img.has_sym("cl_rderr2_base")) begin
      win_base.push_back(img.sym("cl_rderr2_base"));
      win_size.push_back(img.sym("cl_rderr2_size"));
      win_resp.push_back(RespDecerr);
    end
    foreach (win_base[i]) mem.cfg.add_err_window(win_base[i], win_size[i], win_resp[i], 0);
    if (img.has_sym("cl_faultok_size")) begin
      win_base.push_back(img.sym("inj_b"));
      win_size.push_back(img.sym("cl_faultok_size"));
      win_resp.push_back(RespSlverr);
    end
    if (img.has_sym("cl_wrerr_base")) begin
      wr_win   = 1'b1;
      exp_nmis = img.sym("cl_wrerr_nmis");
      mem.cfg.add_err_window(img.sym("cl_wrerr_base"), img.sym("cl_wrerr_size"), RespSlverr, 1);
    end
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[err] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  local function bit in_window(bit [31:0] a);
    foreach (win_base[i]) if (a >= win_base[i] && a - win_base[i] < win_size[i]) return 1'b1;
    return 1'b0;
  endfunction

  // A load instruction: LOAD (opcode 0x03), C.LW (quadrant 0, funct3 010), C.LWSP (quadrant 2,
  // funct3 010).
  local function bit is_load(bit [31:0] insn);
    if (insn[1:0] == 2'b11) return insn[6:0] == 7'h03;
    return insn[15:13] == 3'b010 && (insn[1:0] == 2'b00 || insn[1:0] == 2'b10);
  endfunction

  function void record(int c, ib_pkg::ib_retire_t r);
    if (!active) return;
    if (r.kind == ib_pkg::RET_EXC && r.cause inside {CauseLoadAccess, CauseStoreAccess,
                                                     CauseInsnAccess}) begin
      if (r.cause != CauseLoadAccess || !is_load(r.insn)) begin
        fail($sformatf(
             "core %0d pc %h: access fault cause %0d, mtval %h (no such fault planned)",
             c,
             r.pc,
             r.cause,
             r.tval
             ));
      end else if (!in_window(r.tval)) begin
        fail($sformatf(
             "core %0d pc %h: load access fault at %h, outside the error windows", c, r.pc, r.tval
             ));
      end else begin
        n_fault[c]++;
        $display("[err] cycle %0d core %0d pc %h: load access fault, mtval %h", vif.cycle, c, r.pc,
                 r.tval);
      end
    end
    if (r.kind == ib_pkg::RET_INTR && r.nmi) begin
      if (c == 0 && b_err_seen) begin
        n_nmi[c]++;
        $display("[err] cycle %0d core %0d: NMI taken at pc %h, %0d cycles after the B error",
                 vif.cycle, c, r.pc, vif.cycle - t_b_err);
      end else begin
        fail($sformatf("core %0d: NMI taken at pc %h (no fatal error was answered to it)", c, r.pc
             ));
      end
    end
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && !r.mem_we && in_window(
            r.mem_addr
        ) && ib_pkg::ib_region(
            cfg, r.mem_addr
        ) == ib_pkg::REGION_AXIMEM) begin
      fail($sformatf(
           "core %0d pc %h: load of %h retired, a load access fault was expected",
           c,
           r.pc,
           r.mem_addr
           ));
    end
  endfunction

  // Each cycle (falling edge): the B answers of the L2's master and the fault output.
  function void sample ();
    if (!active || vif.rst_n !== 1'b1) return;
    if (avif.bvalid === 1'b1 && avif.bready === 1'b1 && avif.bresp[1] === 1'b1 && !b_err_seen) begin
      b_err_seen = 1'b1;
      t_b_err    = vif.cycle;
      $display("[err] cycle %0d: B %b to ID %0d", vif.cycle, avif.bresp, avif.bid);
    end
    if (vif.fault === 1'b1 && !fault_seen) begin
      fault_seen = 1'b1;
      $display("[err] cycle %0d: fault output high", vif.cycle);
    end
  endfunction

  // fault_o may be high: a write error has been answered.
  function bit fault_allowed();
    return active && wr_win && b_err_seen;
  endfunction

  // result0: core 0's result words (cluster collector records checked, its CNT_UNCORRECTED).
  function void report(bit [31:0] res0, bit [31:0] res1);
    int unsigned beats = 32 / (cfg.AxiDataWidth / 8);
    if (!active) return;
    for (int c = 0; c < 2; c++) begin
      if (exp_loads[c] == 0 && n_fault[c] == 0) continue;
      $display("[err] core %0d: %0d load access faults (%0d planned)", c, n_fault[c], exp_loads[c]);
      if (n_fault[c] != exp_loads[c]) begin
        fail($sformatf("core %0d: %0d load access faults, %0d expected", c, n_fault[c], exp_loads[c]
             ));
      end
    end
    if (wr_win) begin
      $display("[err] write error answered: %0d; NMIs core 0 %0d, core 1 %0d (%0d planned)",
               b_err_seen, n_nmi[0], n_nmi[1], exp_nmis);
      if (!b_err_seen) fail("no B answered with an error");
      if (!fault_seen) fail("fault output never rose after the fatal write error");
      if (vif.fault !== 1'b0) fail("fault output still high at the end");
      if (n_nmi[0] != exp_nmis || n_nmi[1] != 0) begin
        fail($sformatf(
             "NMIs: core 0 %0d, core 1 %0d; %0d and 0 expected", n_nmi[0], n_nmi[1], exp_nmis));
      end
    end
    if (exp_lines == 0) return;
    $display("[err] cluster collector: %0d records of AXI read errors checked, %s", res0,
             $sformatf("CNT_UNCORRECTED %0d (%0d lines of %0d beats expected)", res1, exp_lines,
                       beats));
    if (res0 != exp_lines * beats || res1 != exp_lines * beats) begin
      fail($sformatf(
           "cluster collector: %0d records and CNT_UNCORRECTED %0d, %0d expected",
           res0,
           res1,
           exp_lines * beats
           ));
    end
  endfunction

endclass : ib_cl_err_chk
