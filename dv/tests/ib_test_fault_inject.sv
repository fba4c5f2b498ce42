// ib_test_fault_inject: the error-injection registers of the fault collector on every target
// that takes them, with program fault_inject (cases in its header). The test draws the TCM flip
// masks (per TCM: one data bit, two data bits, one check bit, two check bits, at random
// positions) into the program's inj_table, writes the two leaf functions into AXI memory (both
// memory models) and makes the instruction memory answer in order (the demand fill allocates
// before its prefetch). Expected, from the fault-collector and unit chapters:
// * TCM: a single flip is corrected on the load (record corrected, syndrome = the SECDED model's
//   syndrome of the mask), a double flip is a precise load access fault (record uncorrected,
//   same syndrome rule), both at the target word, of source ITCM or DTCM;
// * I-cache tag: one corrected parity record of source I-cache at the function's block with
//   syndrome bit 3 (tag) set, the function still runs right;
// * forced timeouts: exactly one expiry on each master, in the first cycle without progress of
//   the first transaction started after the INJ_CTRL write (the timeout models of the master
//   pins), records of kind timeout (instruction master fatal, data master uncorrected), one NMI
//   each; the faults are accepted by the scoreboard only at the two planted addresses.
// The records the program pops (the fault model's log) must be exactly these, in order.
class ib_test_fault_inject extends ib_test_fault_base;

  localparam bit [31:0] FnTag = 32'h8200_0000;
  localparam bit [31:0] FnTmo = 32'h8200_0100;
  localparam bit [31:0] DcBase = 32'h8100_0000;
  localparam bit [31:0] DcArea = DcBase + 32'h3000;
  localparam bit [31:0] AddiA0 = 32'h05a0_0513;  // addi a0, zero, 0x5a
  localparam bit [31:0] Ret = 32'h0000_8067;  // jalr zero, 0(ra)

  typedef struct {
    ib_pkg::ib_err_src_e   src;
    ib_pkg::ib_err_kind_e  kind;
    ib_pkg::ib_err_class_e cls;
    bit [31:0]             addr;
    bit [31:0]             addr_mask;
    bit [6:0]              synd;
    bit [6:0]              synd_mask;
  } exp_rec_t;

  bit [38:0] masks[8];
  exp_rec_t exp_q[$];
  ib_fault_axi_tmo tmo_i;
  ib_fault_axi_tmo tmo_d;
  ib_secded_model ecc = new();

  function new(ib_tb_vifs vifs);
    super.new("fault_inject", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.axi_i.cfg.reorder = 1'b0;
  endfunction

  // Two different bit positions in [lo, hi].
  static function bit [38:0] two_bits(int unsigned lo, int unsigned hi);
    int unsigned a = $urandom_range(hi, lo);
    int unsigned b = lo + (a - lo + $urandom_range(hi - lo, 1)) % (hi - lo + 1);
    return (39'(1) << a) | (39'(1) << b);
  endfunction

  function void patch_image(ib_mem_image img);
    bit [31:0] tab = img.sym("inj_table");
    bit [31:0] dw = img.sym("dtcm_words");
    bit [31:0] iw = img.sym("itcm_words");
    for (int t = 0; t < 2; t++) begin
      masks[4*t+0] = 39'(1) << $urandom_range(31, 0);
      masks[4*t+1] = two_bits(0, 31);
      masks[4*t+2] = 39'(1) << $urandom_range(38, 32);
      masks[4*t+3] = two_bits(32, 38);
    end
    foreach (masks[k]) begin
      bit              dbl = $countones(masks[k]) == 2;
      bit              itcm = k >= 4;
      bit       [31:0] target = (itcm ? iw : dw) + 8 * (k % 4);
      exp_rec_t        e;
      img.write32(tab + 16 * k, masks[k][31:0]);
      img.write32(tab + 16 * k + 4, 32'(masks[k][38:32]));
      img.write32(tab + 16 * k + 8, dbl ? 2 : 1);
      img.write32(tab + 16 * k + 12, k);
      e.src       = itcm ? ib_pkg::ESRC_ITCM : ib_pkg::ESRC_DTCM;
      e.kind      = dbl ? ib_pkg::EKIND_ECC_DOUBLE : ib_pkg::EKIND_ECC_SINGLE;
      e.cls       = dbl ? ib_pkg::ECLS_UNCORRECTED : ib_pkg::ECLS_CORRECTED;
      e.addr      = target;
      e.addr_mask = '1;
      e.synd      = ecc.syndrome(masks[k]);
      e.synd_mask = '1;
      exp_q.push_back(e);
      if (dbl) env.sb.ecc_bad[target] = 1'b1;
      note($sformatf(
           "case %0d: %s word %h, mask %h", k + 1, itcm ? "ITCM" : "DTCM", target, masks[k]));
    end
    // The leaf functions, each in its own line.
    img.write32(FnTag, AddiA0);
    img.write32(FnTag + 4, Ret);
    img.write32(FnTmo, AddiA0);
    img.write32(FnTmo + 4, Ret);
    exp_q.push_back('{ib_pkg::ESRC_ICACHE, ib_pkg::EKIND_PARITY, ib_pkg::ECLS_CORRECTED, FnTag, '1,
                    7'h08, 7'h08});
    exp_q.push_back('{ib_pkg::ESRC_AXI_I, ib_pkg::EKIND_TIMEOUT, ib_pkg::ECLS_FATAL, FnTmo, ~32'h7,
                    7'h00, 7'h00});
    exp_q.push_back('{ib_pkg::ESRC_AXI_D, ib_pkg::EKIND_TIMEOUT, ib_pkg::ECLS_UNCORRECTED, DcArea,
                    ~32'h1f, 7'h00, 7'h00});
    // The two forced timeouts are the only faults outside the TCMs.
    env.sb.ecc_bad[FnTmo]  = 1'b1;
    env.sb.ecc_bad[DcArea] = 1'b1;
  endfunction

  function void check_forced(ib_fault_axi_tmo m, bit [31:0] addr, bit [31:0] mask);
    check(!m.failed, m.fail_msg);
    check(m.exps.size() == 1, $sformatf("%s: %0d expiries, 1 expected", m.name, m.exps.size()));
    if (m.exps.size() >= 1) begin
      check(m.exps[0].forced && (m.exps[0].addr & mask) == (addr & mask), $sformatf(
            {
              "%s: expiry of %h in cycle %0d (last progress %0d, forced %0d), ",
              "expected the forced one at %h"
            },
            m.name,
            m.exps[0].addr,
            m.exps[0].t,
            m.exps[0].p,
            m.exps[0].forced,
            addr
            ));
    end
    check(m.n_late_done == m.exps.size(), $sformatf(
          "%s: %0d late responses ended", m.name, m.n_late_done));
  endfunction

  task body();
    int code;
    tmo_i = new(
        "m_axi_i",
        vifs.axi_i,
        vifs.fault,
        ib_fault_pkg::FLT_INJ_AXI_I_TIMEOUT_BIT,
        env.cfg.AxiTimeoutReset
    );
    tmo_d = new(
        "m_axi_d",
        vifs.axi_d,
        vifs.fault,
        ib_fault_pkg::FLT_INJ_AXI_D_TIMEOUT_BIT,
        env.cfg.AxiTimeoutReset
    );
    reset_fault();
    void'(load_fault_program("fault_inject"));
    if (errors.size() != 0) return;
    init_axi(DcBase, 32'h4000);
    fork
      tmo_i.run();
      tmo_d.run();
    join_none
    run_program(max_cycles - 5000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    clks(1000);
    check_forced(tmo_i, FnTmo, ~32'h7);
    check_forced(tmo_d, DcArea, ~32'h1f);
    check(nmi_cycles.size() == 2, $sformatf("%0d NMIs taken, 2 expected", nmi_cycles.size()));
    check(env.fault_model.popped.size() == exp_q.size(), $sformatf(
          "%0d records popped, %0d expected", env.fault_model.popped.size(), exp_q.size()));
    foreach (exp_q[i]) begin
      exp_rec_t              e = exp_q[i];
      ib_pkg::ib_err_event_t g;
      if (i >= env.fault_model.popped.size()) break;
      g = env.fault_model.popped[i].ev;
      check(
          g.src == e.src && g.kind == e.kind && g.cls == e.cls &&
                ((g.addr ^ e.addr) & e.addr_mask) == 0 &&
                ((g.syndrome ^ e.synd) & e.synd_mask) == 0,
          $sformatf(
          "record %0d: %s %s %s at %h syndrome %h; expected %s %s %s at %h syndrome %h (mask %h)",
          i,
          g.src.name(),
          g.kind.name(),
          g.cls.name(),
          g.addr,
          g.syndrome,
          e.src.name(),
          e.kind.name(),
          e.cls.name(),
          e.addr,
          e.synd,
          e.synd_mask
          ));
    end
    check_model();
  endtask

endclass : ib_test_fault_inject
