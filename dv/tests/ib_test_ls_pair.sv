// ib_test_ls_pair: split-mode tests of the split-lock pair (IB_TB_LS build, +LS_SPLIT): each port
// set runs an existing top-level test under its own environment at the same time. Port set 0's
// test has the testbench's environment (reference-model instance 0), port set 1's a second
// ib_env on port set 1's interfaces (ib_tb_vifs p1: its AXI memory models with their own memory,
// DMA master, peripheral-port agent, interrupt agent, scoreboard on model instance 1 with hart ID
// hart_id_i + 1, DMA scoreboard, D-cache and fault checkers; the protocol checkers of port set 1
// are bound by ib_tb_ls_bind). The two tests run concurrently; each resets only its own port set
// (core and watchdog resets; the shared debug reset is pulsed once, before both start). The test
// passes when both sub-tests and both environments report no error. Tests (+TEST):
//   ls_split_prog    programs: +PROG on port set 0, +PROG1 on port set 1 (default periph, or
//                    ftl_kernel with code in AXI memory), both from +SW_DIR
//   ls_split_prog_x  the same with port set 1's program from the -axi layout (code in AXI memory)
//   ls_split_rand    rand on both            ls_split_irq    irq_rand on both
//   ls_split_dma     dma_wait on both        ls_split_dc     dc_rand on both
//   ls_split_reset0  reset_traffic on port set 0 (core reset under DMA traffic), rand on 1
//   ls_split_reset1  rand on port set 0, reset_traffic on port set 1
// +LS_TRACE=<prefix> writes each port set's retirement trace (<prefix>.p0.trace, .p1.trace).
typedef class ib_test_select;

class ib_test_ls_pair extends ib_test_base;

  ib_env           env1;  // port set 1's environment
  ib_test_base     side                              [2];  // the test of each port set
  string           kind;
  // Records retired by port set k while the other port set's core reset was asserted (after both
  // were first released)
  longint unsigned n_under_reset                     [2];

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
    kind = name;
  endfunction

  // The test of port set k (vifs of that port set, environment set in configure()).
  local function ib_test_base make_side(int unsigned k, ib_tb_vifs v);
    case (kind)
      "ls_split_prog", "ls_split_prog_x": return ib_test_select::create("prog", v);
      "ls_split_rand": return ib_test_select::create("rand", v);
      "ls_split_irq": return ib_test_select::create("irq_rand", v);
      "ls_split_dma": return ib_test_select::create("dma_wait", v);
      "ls_split_dc": return ib_test_select::create("dc_rand", v);
      "ls_split_reset0": return ib_test_select::create(k == 0 ? "reset_traffic" : "rand", v);
      "ls_split_reset1": return ib_test_select::create(k == 1 ? "reset_traffic" : "rand", v);
      default: return null;
    endcase
  endfunction

  function void configure();
    ib_tb_vifs       v0;
    ib_test_prog     tp;
    ib_test_irq_rand ti;
    string           p1;
    if (!vifs.ls.present || !vifs.ls.split || vifs.p1 == null) begin
      fail($sformatf("%s needs the lockstep build (IB_TB_LS) in split mode (+LS_SPLIT)", name));
      return;
    end
    // Port set 0's test resets its core without the shared debug reset (a dummy in its place).
    v0                      = new vifs;
    v0.dbg_cr               = vifs.p1.dbg_cr;
    vifs.p1.probe.hart_id   = vifs.probe.hart_id + 1;
    vifs.p1.probe.boot_addr = env.cfg.ItcmBase;
    env1                    = new(vifs.p1, 1);
    for (int unsigned k = 0; k < 2; k++) begin
      side[k] = make_side(k, k == 0 ? v0 : vifs.p1);
      if (side[k] == null) begin
        fail($sformatf("unknown split-mode test %s", kind));
        return;
      end
      side[k].env  = (k == 0) ? env : env1;
      side[k].name = $sformatf("p%0d.%s", k, side[k].name);
    end
    // Program pair: port set 1 runs another program (its own layout for ls_split_prog_x).
    if ($cast(tp, side[1])) begin
      if (kind == "ls_split_prog_x") side[1].sw_dir = {sw_dir, "-axi"};
      if (!$value$plusargs("PROG1=%s", p1)) begin
        p1 = (kind == "ls_split_prog_x" ||
              (sw_dir.len() > 4 && sw_dir.substr(sw_dir.len() - 4, sw_dir.len() - 1) == "-axi")) ?
            "ftl_kernel" : "periph";
        if (p1 == tp.prog) p1 = "c_mix";
      end
      tp.prog      = p1;
      side[1].name = {"p1.prog_", p1};
    end
    for (int unsigned k = 0; k < 2; k++) side[k].configure();
    // The interrupt checker of port set 1 predicts from model instance 1.
    if ($cast(ti, side[1])) ti.chk.ref_inst = env1.ref_inst;
    max_cycles = 0;
    for (int unsigned k = 0; k < 2; k++) begin
      if (side[k].max_cycles > max_cycles) max_cycles = side[k].max_cycles;
    end
    max_cycles = max_cycles + 100_000;
  endfunction

  // Counts each port set's retirements while the other's core reset is asserted.
  local task watch_resets();
    forever begin
      @(posedge vifs.probe.clk);
      for (int unsigned k = 0; k < 2; k++) begin
        virtual ib_probe_if p = (k == 0) ? vifs.probe : vifs.p1.probe;
        virtual ib_probe_if o = (k == 0) ? vifs.p1.probe : vifs.probe;
        if (p.rst_n === 1'b1 && o.rst_n !== 1'b1 && p.retire[0].kind != ib_pkg::RET_NONE) begin
          n_under_reset[k]++;
        end
      end
    end
  endtask

  task body();
    string reason;
    string trace;
    if (errors.size() != 0) return;
    env1.start();
    // +LS_TRACE=<prefix>: each port set's retirement trace in <prefix>.p<k>.trace
    if ($value$plusargs("LS_TRACE=%s", trace)) begin
      env.sb.open_trace({trace, ".p0.trace"});
      env1.sb.open_trace({trace, ".p1.trace"});
    end
    // Both port sets in reset, with the shared debug reset, before the tests start.
    fork
      reset_dut();
      vifs.p1.core_cr.pulse_reset(8);
      vifs.p1.wdt_cr.pulse_reset(4);
    join
    check(vifs.ls.lock === 1'b0, "the pair is not in split mode");
    fork
      watch_resets();
    join_none
    fork
      side[0].body();
      side[1].body();
    join
    // Port set 1's end-of-test checks (port set 0's follow in run()).
    env1.sb.drain_fp(200);
    env.sb.close_trace();
    env1.sb.close_trace();
    env1.fault_chk.check_periph_events(env1.periph.mon);
    if (env1.fault_chk.model.n_events != 0) note({"p1: ", env1.fault_chk.report()});
    reason = env1.failure();
    if (reason != "") fail({"port set 1: ", reason});
    for (int unsigned k = 0; k < 2; k++) begin
      foreach (side[k].errors[i]) fail({side[k].name, ": ", side[k].errors[i]});
    end
    for (int unsigned k = 0; k < 2; k++) begin
      ib_env e = (k == 0) ? env : env1;
      note($sformatf(
           {
             "port set %0d: %0d records checked by model instance %0d (%0d exceptions, %0d ",
             "interrupts); bursts: %0d instruction-master reads, %0d data-master reads, %0d ",
             "writes, %0d DMA; peripheral port %0d reads, %0d writes"
           },
           k,
           e.sb.n_checked,
           e.ref_inst,
           e.sb.n_exc,
           e.sb.n_intr,
           e.axi_i.drv.n_reads,
           e.axi_d.drv.n_reads,
           e.axi_d.drv.n_writes,
           e.dma.drv.n_done,
           e.periph.mon.n_reads,
           e.periph.mon.n_writes
           ));
    end
    check(env.sb.n_checked > 100 && env1.sb.n_checked > 100,
          "fewer than 100 records checked on a port set");
    note($sformatf(
         "records retired while the other port set was in reset: port set 0 %0d, port set 1 %0d",
         n_under_reset[0],
         n_under_reset[1]
         ));
    // A core reset of one port set under traffic leaves the other running.
    if (kind == "ls_split_reset0") check(n_under_reset[1] > 0, "port set 1 stopped in the reset");
    if (kind == "ls_split_reset1") check(n_under_reset[0] > 0, "port set 0 stopped in the reset");
  endtask

endclass : ib_test_ls_pair
