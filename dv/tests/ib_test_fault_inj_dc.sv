// ib_test_fault_inj_dc: the fault collector's D-cache injection registers (DC_ARM, DC_TAG_ARM),
// with program fault_inj_dc (cases in its header). The test draws the flip masks (one data
// bit, one check bit, two data bits) into the program's dc_table and initializes the AXI-memory
// area. Expected, from the fault-collector chapter (error injection) and the D-cache chapter
// (error handling): one flip on a store hit's word is corrected on the next load (record of
// source D-cache, kind ECC single, corrected); two flips on a dirty line are a precise load
// access fault at the word (kind ECC double, fatal, NMI); a tag written with the wrong parity on
// a clean line is found on the next lookup (kind parity, corrected: refetched), on a dirty line
// (fatal, NMI; the store is lost). The records the program pops must be exactly these, in order,
// in the line of their access; the only access fault accepted is the double flip's word. The
// test assumes that the D-cache takes the data flip on a store hit's word write (the first data
// word written after the arm in this program).
class ib_test_fault_inj_dc extends ib_test_fault_base;

  localparam bit [31:0] DcBase = 32'h8100_0000;
  localparam bit [31:0] Tb = DcBase + 32'h3000;

  typedef struct {
    ib_pkg::ib_err_kind_e  kind;
    ib_pkg::ib_err_class_e cls;
    bit [31:0]             line;
  } exp_rec_t;

  bit [38:0] masks[3];
  exp_rec_t exp_q[$];

  function new(ib_tb_vifs vifs);
    super.new("fault_inj_dc", vifs);
    max_cycles = 100_000;
  endfunction

  function void patch_image(ib_mem_image img);
    bit          [31:0] tab = img.sym("dc_table");
    int unsigned        a = $urandom_range(31, 0);
    masks[0] = 39'(1) << $urandom_range(31, 0);
    masks[1] = 39'(1) << $urandom_range(38, 32);
    masks[2] = (39'(1) << a) | (39'(1) << ((a + $urandom_range(31, 1)) % 32));
    foreach (masks[k]) begin
      img.write32(tab + 8 * k, masks[k][31:0]);
      img.write32(tab + 8 * k + 4, 32'(masks[k][38:32]));
      note($sformatf("case %0d: word %h, mask %h", k + 1, Tb + 32'h100 * k + 8, masks[k]));
    end
    exp_q.push_back('{ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED, Tb + 32'h000});
    exp_q.push_back('{ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED, Tb + 32'h100});
    exp_q.push_back('{ib_pkg::EKIND_ECC_DOUBLE, ib_pkg::ECLS_FATAL, Tb + 32'h200});
    exp_q.push_back('{ib_pkg::EKIND_PARITY, ib_pkg::ECLS_CORRECTED, Tb + 32'h300});
    exp_q.push_back('{ib_pkg::EKIND_PARITY, ib_pkg::ECLS_FATAL, Tb + 32'h400});
    env.sb.ecc_bad[Tb+32'h208] = 1'b1;
  endfunction

  task body();
    int code;
    reset_fault();
    void'(load_fault_program("fault_inj_dc"));
    if (errors.size() != 0) return;
    init_axi(DcBase, 32'h4000);
    run_program(max_cycles - 5000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    clks(200);
    check(nmi_cycles.size() == 2, $sformatf("%0d NMIs taken, 2 expected", nmi_cycles.size()));
    check(env.fault_model.popped.size() == exp_q.size(), $sformatf(
          "%0d records popped, %0d expected", env.fault_model.popped.size(), exp_q.size()));
    foreach (exp_q[i]) begin
      ib_pkg::ib_err_event_t g;
      bit [31:0] set_mask = (env.cfg.DcacheBytes / env.cfg.DcacheWays - 1) & ~32'h1f;
      bit addr_ok;
      if (i >= env.fault_model.popped.size()) break;
      g = env.fault_model.popped[i].ev;
      // A tag parity event carries the set (index bits of the address, the rest zero) and the
      // way with the tag flag in the syndrome: the line's address is lost with its tag.
      if (g.kind == ib_pkg::EKIND_PARITY) begin
        addr_ok = (g.addr == (exp_q[i].line & set_mask)) && g.syndrome[3];
      end else begin
        addr_ok = (g.addr & ~32'h1f) == exp_q[i].line;
      end
      check(
          g.src == ib_pkg::ESRC_DCACHE && g.kind == exp_q[i].kind && g.cls == exp_q[i].cls &&
                addr_ok,
          $sformatf(
          "record %0d: %s %s %s at %h; expected ESRC_DCACHE %s %s in line %h",
          i,
          g.src.name(),
          g.kind.name(),
          g.cls.name(),
          g.addr,
          exp_q[i].kind.name(),
          exp_q[i].cls.name(),
          exp_q[i].line
          ));
    end
    check_model();
  endtask

endclass : ib_test_fault_inj_dc
