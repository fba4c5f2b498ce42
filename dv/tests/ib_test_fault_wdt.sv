// ib_test_fault_wdt: the windowed watchdog on wdt_clk (50 MHz, started at a random phase against
// the core clock), with program fault_wdt (window open after 40, closed after 100 wdt_clk cycles,
// configuration locked). The test draws the kick delays: three inside the window, one too early,
// one inside, each at least Margin wdt_clk cycles from a window edge to cover the crossings;
// then no more kicks, so the window closes twice. Checked besides the program's own checks, the
// reference-model scoreboard and the fault-collector model (page reads and outputs):
// * a model of the watchdog counter written from the specification, clocked by wdt_clk and fed
//   with the configuration copies and kicks as they arrive in the watchdog domain, predicts
//   every expiry; the reports reaching the core domain match it in order and number and arrive
//   within two wdt_clk periods plus six core cycles of the predicted edge;
// * the sequence is the one the delays were drawn for: expiry 1 early, expiry 1 late, expiry 2
//   late, then nothing; safe state and reset request only after the second expiry;
// * every kick written (with the key) acts on the counter within four wdt_clk periods plus two
//   core cycles (crossing latencies printed), and the last configuration copy carries the
//   programmed values.
class ib_test_fault_wdt extends ib_test_fault_base;

  localparam int unsigned Open = 40;
  localparam int unsigned Limit = 100;
  localparam int unsigned Margin = 6;  // wdt_clk cycles kept from each window edge
  localparam real CoreWdt = 20000.0 / 2352.0;  // core cycles per wdt_clk cycle

  typedef struct {
    bit [1:0] num;
    bit       early;
    time      t;      // wdt_clk edge at which the watchdog domain registered it
  } exp_t;

  exp_t pred_q[$];  // predicted by the watchdog-domain model
  exp_t seen_q[$];  // reports at the collector's event port
  time kick_wr_q[$];  // kick writes (page), in order
  time kick_arr_q[$];  // kicks arriving in the watchdog domain
  int unsigned n_cfg;  // configuration copies arrived
  bit cfg_bad;
  bit safe_early;  // safe state or reset request before the second expiry report
  int unsigned delays[5];

  function new(ib_tb_vifs vifs);
    super.new("fault_wdt", vifs);
    max_cycles = 200_000;
  endfunction

  function int unsigned core_cycles(int unsigned wdt_cycles);
    return int'(wdt_cycles * CoreWdt);
  endfunction

  function void patch_image(ib_mem_image img);
    // Good kicks: elapsed time in [Open + Margin, Limit - Margin]; the first is counted from the
    // end of the configuration copy, which lags its arrival by up to about 8 wdt_clk cycles.
    delays[0] = core_cycles($urandom_range(Limit - Margin - 8, Open + Margin));
    delays[1] = core_cycles($urandom_range(Limit - Margin, Open + Margin));
    delays[2] = core_cycles($urandom_range(Limit - Margin, Open + Margin));
    // Too early, but after the previous kick's crossing has completed.
    delays[3] = core_cycles($urandom_range(Open - Margin, 14));
    delays[4] = core_cycles($urandom_range(Limit - Margin, Open + Margin));
    foreach (delays[i]) img.write32(img.sym("wdt_delays") + 4 * i, delays[i]);
    note($sformatf("kick delays (core cycles): %p", delays));
  endfunction

  // Watchdog-domain model of the specification, at each wdt_clk edge.
  task wdt_model();
    bit          en = 0;
    int unsigned open = 0;
    int unsigned limit = 1;
    int unsigned count = 0;
    int unsigned num = 0;
    forever begin
      @(posedge vifs.fault.wdt_clk);
      if (vifs.fault.w_rst_n !== 1'b1) begin
        en    = 0;
        count = 0;
        num   = 0;
        continue;
      end
      if (vifs.fault.w_kick === 1'b1) kick_arr_q.push_back($time);
      if (!en) begin
        count = 0;
        num   = 0;
      end else if (num < 2) begin
        bit early = vifs.fault.w_kick && count < open;
        bit late = !vifs.fault.w_kick && count >= limit;
        if (early || late) begin
          exp_t e;
          num++;
          e.num   = 2'(num);
          e.early = early;
          e.t     = $time;
          pred_q.push_back(e);
          count = 0;
        end else if (vifs.fault.w_kick) begin
          count = 0;
          num   = 0;
        end else begin
          count++;
        end
      end
      if (vifs.fault.w_cfg_valid === 1'b1) begin
        n_cfg++;
        en      = vifs.fault.w_cfg.en;
        open    = vifs.fault.w_cfg.open;
        limit   = vifs.fault.w_cfg.limit;
        // The last copy carries the programmed configuration (earlier ones may be partial).
        cfg_bad = !en || open != Open || limit != Limit;
      end
    end
  endtask

  task core_watch();
    forever begin
      @(posedge vifs.fault.clk);
      if (vifs.fault.core_rst_n !== 1'b1) continue;
      if (vifs.fault.ev_valid[ib_fault_pkg::FltPortWdt] === 1'b1) begin
        exp_t e;
        e.num   = vifs.fault.ev[ib_fault_pkg::FltPortWdt].syndrome[1:0];
        e.early = vifs.fault.ev[ib_fault_pkg::FltPortWdt].syndrome[2];
        e.t     = $time;
        seen_q.push_back(e);
      end
      if ((vifs.fault.safe_state === 1'b1 || vifs.fault.reset_req === 1'b1) &&
          (seen_q.size() < 3 || seen_q[$].num != 2)) begin
        safe_early = 1;
      end
      if (vifs.fault.reg_valid && vifs.fault.reg_req.we &&
          vifs.fault.reg_req.offset == ib_fault_pkg::FLT_WDT_KICK &&
          vifs.fault.reg_req.wdata == ib_fault_pkg::WdtKickKey) begin
        kick_wr_q.push_back($time);
      end
    end
  endtask

  task body();
    int  code;
    time wdt_ps = 20000;
    time core_ps = 2352;
    time worst_kick = 0;
    reset_fault();
    void'(load_fault_program("fault_wdt"));
    if (errors.size() != 0) return;
    fork
      wdt_model();
      core_watch();
    join_none
    run_program(max_cycles - 1000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    // Expiries: predicted, seen, expected by construction.
    check(pred_q.size() == 3, $sformatf("%0d expiries predicted, 3 expected", pred_q.size()));
    check(seen_q.size() == pred_q.size(), $sformatf(
          "%0d expiry reports, %0d predicted", seen_q.size(), pred_q.size()));
    for (int i = 0; i < seen_q.size() && i < pred_q.size(); i++) begin
      time d = seen_q[i].t - pred_q[i].t;
      check(seen_q[i].num == pred_q[i].num && seen_q[i].early == pred_q[i].early, $sformatf(
            "expiry %0d: number %0d early %b, predicted %0d %b",
            i,
            seen_q[i].num,
            seen_q[i].early,
            pred_q[i].num,
            pred_q[i].early
            ));
      check(seen_q[i].t > pred_q[i].t && d <= 2 * wdt_ps + 6 * core_ps, $sformatf(
            "expiry %0d reported %0t ps after its wdt_clk edge", i, d));
      note($sformatf(
           "expiry %0d (number %0d, %s) reported %0d core cycles after its edge",
           i,
           seen_q[i].num,
           seen_q[i].early ? "early" : "late",
           d / core_ps
           ));
    end
    if (pred_q.size() == 3) begin
      check(pred_q[0].num == 1 && pred_q[0].early, "first expiry is not the early kick");
      check(pred_q[1].num == 1 && !pred_q[1].early, "second expiry is not a late first one");
      check(pred_q[2].num == 2 && !pred_q[2].early, "third expiry is not a late second one");
    end
    check(!safe_early, "safe state or reset request before the second expiry");
    check(vifs.probe.safe_state === 1'b1 && vifs.probe.reset_req === 1'b1,
          "no safe state or reset request after the second expiry");
    // Crossings
    check(n_cfg >= 2 && !cfg_bad, $sformatf(
          "%0d configuration copies, wrong value %b", n_cfg, cfg_bad));
    check(kick_wr_q.size() == 5 && kick_arr_q.size() == 5, $sformatf(
          "%0d kicks written, %0d arrived, 5 expected", kick_wr_q.size(), kick_arr_q.size()));
    for (int i = 0; i < kick_wr_q.size() && i < kick_arr_q.size(); i++) begin
      time d = kick_arr_q[i] - kick_wr_q[i];
      if (d > worst_kick) worst_kick = d;
      check(kick_arr_q[i] > kick_wr_q[i] && d <= 4 * wdt_ps + 2 * core_ps, $sformatf(
            "kick %0d arrived %0t ps after its write", i, d));
    end
    note($sformatf(
         "kick crossing: at most %0d ps (%0d wdt_clk cycles)", worst_kick, worst_kick / wdt_ps));
    check(nmi_cycles.size() == 3, $sformatf("%0d NMIs taken, 3 expected", nmi_cycles.size()));
    check_model();
  endtask

endclass : ib_test_fault_wdt
