// ib_test_ic_err: program ic_err (code in AXI memory): SLVERR and DECERR on instruction fetch.
// Per-beat error windows of the memory model (error beats carry random data) on:
//   err_crit, err_crit_dec   the first 8 bytes (SLVERR, DECERR): the critical beat of the fill
//   err_late + 16            8 bytes (SLVERR): a later beat the function uses
//   err_late_unused + 24     8 bytes (DECERR): a later beat the function never reaches
//   pf_next                  its whole line (DECERR): the line after pf_fn, fetched ahead
//   wp_line                  its whole line (SLVERR): the wrong path behind a taken branch
// The scoreboard accepts an instruction access fault only at an address whose newest beat
// answered an error; the program checks the traps and their addresses (only err_crit,
// err_crit_dec and err_late_bad trap). On the program's request the windows are removed and
// every function runs its real code (no line with an error beat was allocated). The test
// checks that every window answered at least one error beat (the scenario was reached).
class ib_test_ic_err extends ib_test_ic_base;

  typedef struct {
    string     name;
    bit [31:0] base;
    bit [31:0] size;
    bit [1:0]  resp;
  } win_t;

  win_t wins[$];

  function new(ib_tb_vifs vifs);
    super.new("ic_err", "ic_err", vifs);
  endfunction

  local function void add(string name, bit [31:0] base, bit [31:0] size, bit [1:0] resp);
    win_t w;
    w.name = name;
    w.base = base;
    w.size = size;
    w.resp = resp;
    wins.push_back(w);
    env.axi_i.cfg.add_err_window(base, size, resp);
  endfunction

  function void on_request(bit [31:0] r);
    if (r == 1) begin
      env.axi_i.cfg.clear_err_windows();
      note("error windows removed");
    end
  endfunction

  function void final_checks();
    foreach (wins[i]) begin
      int unsigned n = env.ifetch_mon.err_beats_in(wins[i].base, wins[i].size);
      note($sformatf("%s: %0d error beats", wins[i].name, n));
      check(n != 0, $sformatf(
            "no error beat in the window of %s: scenario not reached", wins[i].name));
    end
    note($sformatf(
         "error beats: %0d critical, %0d later; %0d instruction access faults retired",
         env.ifetch_mon.n_err_crit,
         env.ifetch_mon.n_err_later,
         env.sb.n_exc
         ));
    check(env.sb.n_exc == 3, $sformatf("%0d exceptions retired, 3 expected", env.sb.n_exc));
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    env.axi_i.cfg.err_per_beat = 1'b1;
    env.axi_i.cfg.err_junk     = 1'b1;
    add("err_crit", sym("err_crit"), 8, ib_pkg::AXI_RESP_SLVERR);
    add("err_crit_dec", sym("err_crit_dec"), 8, ib_pkg::AXI_RESP_DECERR);
    add("err_late", sym("err_late") + 16, 8, ib_pkg::AXI_RESP_SLVERR);
    add("err_late_unused", sym("err_late_unused") + 24, 8, ib_pkg::AXI_RESP_DECERR);
    add("pf_next", sym("pf_next"), 32, ib_pkg::AXI_RESP_DECERR);
    add("wp_line", sym("wp_line"), 32, ib_pkg::AXI_RESP_SLVERR);
    run_ic();
  endtask

endclass : ib_test_ic_err
