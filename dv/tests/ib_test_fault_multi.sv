// ib_test_fault_multi: two or more error detectors of one source firing in one cycle, every
// event logged (the collector's event ports, one per detector), with program fault_multi. Before
// the start the test flips by backdoor one random bit in each half of dbl_blk (ITCM, the target
// of a fetch restart), one in one half of the block after it (the read-ahead word of the
// restart's double read, other bank), one in each half of dtcm_pair (a core load) and of
// axi_pair (DTCM), which it then reads through the AXI slave port. Checked besides the
// program's own checks (no overflow, no drop), the reference-model scoreboard and the
// fault-collector model (every page read, so every record the program reads):
// * every planted error has a record: source, kind single-bit, class corrected, requester
//   (core A for the fetch and the load, AXI for the slave read), the word's address and the
//   syndrome that the testbench's SECDED model gives for the flipped bit; every record is one of
//   them;
// * the records of the two halves of dbl_blk and of the read-ahead word carry one timestamp
//   (one input cycle, two ITCM banks), as do the two of dtcm_pair and the two of axi_pair.
class ib_test_fault_multi extends ib_test_fault_base;

  typedef struct {
    bit [31:0]           addr;
    bit [5:0]            bit_pos;
    ib_pkg::ib_err_src_e src;
    ib_pkg::ib_err_req_e req;
    int unsigned         group;    // records of one group share their input cycle
  } plant_t;

  plant_t plants[$];
  ib_secded_model ecc = new();
  int unsigned n_same;  // cycles with two or more events of one TCM at the collector's port

  function new(ib_tb_vifs vifs);
    super.new("fault_multi", vifs);
    max_cycles = 60_000;
  endfunction

  function void plant(bit [31:0] addr, ib_pkg::ib_err_src_e src, ib_pkg::ib_err_req_e req,
                      int unsigned group);
    plant_t p;
    p.addr    = addr;
    p.bit_pos = 6'($urandom_range(38, 0));
    p.src     = src;
    p.req     = req;
    p.group   = group;
    env.loader.write_raw(addr, env.loader.read_raw(addr) ^ (39'(1) << p.bit_pos));
    plants.push_back(p);
  endfunction

  task watch_events();
    forever begin
      @(posedge vifs.fault.clk);
      if (vifs.fault.core_rst_n !== 1'b1) continue;
      if ($countones(
              vifs.fault.ev_valid[ib_fault_pkg::FltPortItcm+:ib_pkg::IbErrTcmDets]
          ) >= 2 || $countones(
              vifs.fault.ev_valid[ib_fault_pkg::FltPortDtcm+:ib_pkg::IbErrTcmDets]
          ) >= 2)
        n_same++;
    end
  endtask

  task dma_read(bit [31:0] addr);
    ib_axi_pkg::ib_axi_txn t = new();
    bit                    ok;
    t.is_write = 1'b0;
    t.id       = 4'h3;
    t.addr     = addr;
    t.len      = 8'd0;
    t.size     = 3'($clog2(vifs.axi_s.bus_bytes));
    t.burst    = ib_pkg::AXI_BURST_INCR;
    env.dma.drv.queue_read(t);
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("DMA read of %h did not complete", addr));
  endtask

  task body();
    int                 code;
    ib_mem_image        img;
    bit          [31:0] blk;
    bit          [31:0] dp;
    bit          [31:0] ap;
    int unsigned        stamps[int unsigned] [$];
    bit                 found [int unsigned];
    reset_fault();
    img = load_fault_program("fault_multi");
    if (errors.size() != 0) return;
    blk = img.sym("dbl_blk");
    dp  = img.sym("dtcm_pair");
    ap  = img.sym("axi_pair");
    check(blk[3:0] == 0 && dp[2:0] == 0 && ap[2:0] == 0, "symbols not aligned");
    plant(blk, ib_pkg::ESRC_ITCM, ib_pkg::EREQ_CORE_A, 0);
    plant(blk + 4, ib_pkg::ESRC_ITCM, ib_pkg::EREQ_CORE_A, 0);
    plant(blk + 8 + 4 * $urandom_range(1), ib_pkg::ESRC_ITCM, ib_pkg::EREQ_CORE_A, 0);
    plant(dp, ib_pkg::ESRC_DTCM, ib_pkg::EREQ_CORE_A, 1);
    plant(dp + 4, ib_pkg::ESRC_DTCM, ib_pkg::EREQ_CORE_A, 1);
    plant(ap, ib_pkg::ESRC_DTCM, ib_pkg::EREQ_AXI, 2);
    plant(ap + 4, ib_pkg::ESRC_DTCM, ib_pkg::EREQ_AXI, 2);
    fork
      watch_events();
    join_none
    // The slave read of the whole 64-bit word: both halves checked in one access (a 32-bit bus
    // reads half 0; the TCM reads and checks the whole word).
    dma_read(ap);
    run_program(max_cycles - 1000, code);
    if (code != 0)
      fail($sformatf("exit code %0d (STATUS %h, CNT_DROP %0d)", code, result(0), result(1)));
    note($sformatf(
         "%0d cycles with two or more events of one TCM, %0d records drained", n_same, result(3)));
    check(n_same >= 3, $sformatf("%0d cycles with two events of one TCM, 3 expected", n_same));
    check(env.fault_model.popped.size() == result(3), $sformatf(
          "the model popped %0d records, the program %0d", env.fault_model.popped.size(), result(3)
          ));
    foreach (env.fault_model.popped[i]) begin
      ib_pkg::ib_err_event_t e = env.fault_model.popped[i].ev;
      int                    k = -1;
      foreach (plants[j]) if (plants[j].addr == e.addr) k = j;
      if (k < 0) begin
        fail($sformatf("record %0d: %p names no planted word", i, e));
        continue;
      end
      check(
          e.src == plants[k].src && e.kind == ib_pkg::EKIND_ECC_SINGLE &&
            e.cls == ib_pkg::ECLS_CORRECTED && e.requester == plants[k].req &&
            e.syndrome == ecc.syndrome(
          39'(1) << plants[k].bit_pos), $sformatf(
          "record %0d: %p, expected %s, corrected, requester %s, syndrome %h (bit %0d)",
          i,
          e,
          plants[k].src.name(),
          plants[k].req.name(),
          ecc.syndrome(
              39'(1) << plants[k].bit_pos
          ),
          plants[k].bit_pos
          ));
      // The first record of each planted word gives the cycle of its group.
      if (!found.exists(k)) begin
        found[k] = 1'b1;
        stamps[plants[k].group].push_back(env.fault_model.popped[i].stamp);
      end
    end
    foreach (plants[j]) begin
      check(found.exists(j), $sformatf("no record of the planted error at %h", plants[j].addr));
    end
    foreach (stamps[g]) begin
      foreach (stamps[g][i]) begin
        check(stamps[g][i] == stamps[g][0], $sformatf(
              "group %0d: records stamped %0d and %0d, one input cycle expected",
              g,
              stamps[g][0],
              stamps[g][i]
              ));
      end
      note($sformatf(
           "group %0d: %0d errors logged with timestamp %0d", g, stamps[g].size(), stamps[g][0]));
    end
    check(nmi_cycles.size() == 0, $sformatf("%0d NMIs taken, none expected", nmi_cycles.size()));
    check_model();
  endtask

endclass : ib_test_fault_multi
