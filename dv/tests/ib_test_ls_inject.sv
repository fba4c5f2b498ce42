// ib_test_ls_inject: fault injection into ib_top_ls in lock mode (IB_TB_LS build only).
// +LS_INJECTIONS=<n> runs (default 30): each resets the pair, loads a generated program into the
// TCMs (both complexes, by backdoor), starts it, and after a random number of cycles inverts a
// random bit of a random flop target or TCM word of a random complex (ib_ls_inject), then watches
// Window cycles. A fault that made the outputs diverge (the testbench's comparison) must raise
// ls_err_o within LsDelay + 2 cycles of the divergent output, with the diverging groups in
// LS_STATUS.ERR_GROUPS, p0_safe_state_o high and the ESRC_LOCKSTEP event at complex 0's fault
// collector with the groups in its address field and the collector's NMI request; a fault that
// never reached an output must leave ls_err_o low. The reference-model scoreboard is off (a fault
// in complex 0 changes its results), and so are the assertions from the injection to the next
// run; the other checkers of the environment are noted, not counted. Reports the detected count,
// the count that never reached an output and the worst latency.
class ib_test_ls_inject extends ib_test_base;

  localparam int unsigned Window = 1500;  // cycles watched after the injection
  localparam int unsigned Targets = 18;  // ib_ls_inject's target list

  function new(ib_tb_vifs vifs);
    super.new("ls_inject", vifs);
    max_cycles = 20_000_000;
  endfunction

  function void configure();
    env.sb.check_en = 1'b0;
  endfunction

  task body();
    int unsigned     n = 30;
    int unsigned     n_div = 0;
    int unsigned     n_det = 0;
    int unsigned     n_quiet = 0;
    int unsigned     worst = 0;
    longint unsigned sum = 0;
    string           summary;
    void'($value$plusargs("LS_INJECTIONS=%d", n));
    if (!vifs.ls.present) begin
      fail("ls_inject needs the lockstep build (IB_TB_LS)");
      return;
    end
    for (int unsigned i = 0; i < n && errors.size() == 0; i++) begin
      ib_gen_pkg::ib_rand_prog g = tcm_prog(32'h4000);
      ib_mem_image             img;
      int unsigned             wait_c = $urandom_range(1500, 100);
      int unsigned             lat;
      longint unsigned         t_out;  // cycle of the divergent output
      g.n_segments = 150;
      img          = g.generate_program();
      reset_dut();
      load_image(img);
      if (errors.size() != 0) return;
      vifs.ls.obs_clear = 1'b1;
      start_fetch();
      clks(wait_c);
      vifs.ls.inj_target = $urandom_range(Targets - 1, 0);
      vifs.ls.inj_cplx   = $urandom_range(1, 0);
      vifs.ls.inj_sel    = $urandom();
      vifs.ls.inj_done   = 1'b0;
      vifs.ls.inj_req    = 1'b1;
      while (!vifs.ls.inj_done) clks(1);
      clks(Window);
      if (!vifs.ls.div_seen) begin
        n_quiet++;
        note($sformatf(
             "injection %0d: %s of complex %0d, selector %0d at cycle %0d: no output diverged",
             i,
             vifs.ls.inj_name,
             vifs.ls.inj_cplx,
             vifs.ls.inj_sel,
             vifs.ls.inj_cycle
             ));
        check(!vifs.ls.err_seen, $sformatf("injection %0d: ls_err_o without a divergent output", i
              ));
        continue;
      end
      n_div++;
      // The divergence is seen when complex 1's output meets complex 0's delayed one: for a fault
      // in complex 0 its output diverged LsDelay cycles earlier.
      t_out = vifs.ls.div_cycle - ((vifs.ls.inj_cplx == 0) ? vifs.ls.delay : 0);
      lat   = vifs.ls.err_seen ? int'(vifs.ls.err_cycle - t_out) : -1;
      note($sformatf(
           {
             "injection %0d: %s of complex %0d, selector %0d at cycle %0d: groups %b diverged",
             " at %0d, ls_err_o %0s, latency %0d"
           },
           i,
           vifs.ls.inj_name,
           vifs.ls.inj_cplx,
           vifs.ls.inj_sel,
           vifs.ls.inj_cycle,
           vifs.ls.div_groups,
           t_out,
           vifs.ls.err_seen ? "raised" : "not raised",
           lat
           ));
      if (!vifs.ls.err_seen) begin
        fail($sformatf("injection %0d: divergent output not detected", i));
        continue;
      end
      check(lat <= vifs.ls.delay + 2, $sformatf(
            "injection %0d: detected %0d cycles after the divergent output (bound %0d)",
            i,
            lat,
            vifs.ls.delay + 2
            ));
      check(
          vifs.ls.err_groups == vifs.ls.div_groups, $sformatf(
          "injection %0d: status groups %b, diverged %b", i, vifs.ls.err_groups, vifs.ls.div_groups
          ));
      check(vifs.ls.safe_seen, $sformatf("injection %0d: p0_safe_state_o low with ls_err_o", i));
      check(vifs.ls.nmi_seen, $sformatf("injection %0d: no NMI request after the event", i));
      check(vifs.ls.ev_seen && vifs.ls.ev_syndrome[7:0] == vifs.ls.div_groups, $sformatf(
            "injection %0d: lockstep event %0s (syndrome %h)",
            i,
            vifs.ls.ev_seen ? "with other groups" : "missing",
            vifs.ls.ev_syndrome
            ));
      if (lat <= vifs.ls.delay + 2) n_det++;
      if (lat > worst) worst = lat;
      sum += lat;
    end
    note($sformatf(
         {
           "ls_inject: %0d injections, %0d reached an output and were detected, %0d never",
           " reached an output; worst detection latency %0d cycles (bound %0d), mean %0d/%0d"
         },
         n,
         n_div,
         n_quiet,
         worst,
         vifs.ls.delay + 2,
         sum,
         n_div
         ));
    summary = $sformatf(
        "%0d of %0d injections reached an output, %0d of them detected within %0d cycles",
        n_div,
        n,
        n_det,
        vifs.ls.delay + 2
    );
    $display("LS INJECT: %s; %0d never reached an output; worst latency %0d cycles", summary,
             n_quiet, worst);
    check(n_div > 0, "no injection reached an output");
    // The environment's checkers watch complex 0, which a fault there corrupts on purpose: what
    // they found is noted, and the verdict is this test's own.
    if (errors.size() == 0) begin
      if (env.failure() != "") note({"environment after the faults: ", env.failure()});
      $display("PASS %s", name);
      $finish;
      // $finish ends the simulation at the end of this time step: the frame's own verdict (which
      // counts the environment's findings) must not run.
      wait (0);
    end
  endtask

endclass : ib_test_ls_inject
