// ib_test_ic_base: common frame of the I-cache tests, whose programs run from AXI memory (the
// <cfg>-axi layout of dv/sw.mk, +SW_DIR). run_ic() loads the program, runs it to its end under
// the scoreboard and calls on_cycle() in every core cycle after each retirement was checked, so
// that a test can follow the program: phase markers (result word 50) and requests (result word
// 60) are handed to on_marker() and on_request() once per new value. At the end the error events of
// the instruction master must be exactly those its checker expects (one per read with an error
// beat or an expiry), and every instruction-master read must lie in a line of the image or the
// next one (ib_test_base's instruction-fetch region check, region_check).
virtual class ib_test_ic_base extends ib_test_base;

  string prog;
  ib_mem_image img;
  bit [31:0] marker;
  bit [31:0] request;
  local bit following;

  localparam int unsigned MarkerWord = 50;
  localparam int unsigned RequestWord = 60;

  function new(string name, string prog, ib_tb_vifs vifs);
    super.new(name, vifs);
    this.prog    = prog;
    max_cycles   = 2_000_000;
    region_check = 1'b1;
  endfunction

  virtual function void on_cycle();
  endfunction

  virtual function void on_marker(bit [31:0] m);
  endfunction

  virtual function void on_request(bit [31:0] r);
  endfunction

  // Checks at the end of a passing run.
  virtual function void final_checks();
  endfunction

  local task follow();
    while (following) begin
      @(posedge vifs.core_cr.clk);
      #1ps;  // after the scoreboard's checks of this edge
      if (env.sb.results.exists(MarkerWord) && env.sb.results[MarkerWord] != marker) begin
        marker = env.sb.results[MarkerWord];
        on_marker(marker);
      end
      if (env.sb.results.exists(RequestWord) && env.sb.results[RequestWord] != request) begin
        request = env.sb.results[RequestWord];
        on_request(request);
      end
      on_cycle();
    end
  endtask

  // Program symbol (fails the test when it is missing).
  function bit [31:0] sym(string s);
    if (!img.has_sym(s)) begin
      fail($sformatf("program %s has no symbol %s", prog, s));
      return 0;
    end
    return img.sym(s);
  endfunction

  // Loads the program while the core is in reset; the caller may then set up the agents.
  function bit load();
    img     = load_program(prog);
    marker  = 0;
    request = 0;
    return errors.size() == 0;
  endfunction

  // Runs the loaded program to its end; exit code 0 expected, then final_checks().
  task run_ic();
    int code;
    following = 1'b1;
    fork
      follow();
    join_none
    run_program(max_cycles - cycle() - 1000, code);
    following = 1'b0;
    if (code != 0) begin
      fail($sformatf("exit code %0d", code));
      return;
    end
    if (env.failure() == "") begin
      string ev = env.ifetch_mon.check_events(env.err_mon.im_events);
      final_checks();
      check(ev == "", ev);
      note($sformatf(
           "error events: %0d of the master, %0d of the I-cache",
           env.err_mon.im_events.size(),
           env.err_mon.ic_events.size()
           ));
    end
    note($sformatf(
         "%0d instructions, %0d exceptions in %0d cycles; m_axi_i: %0d line reads, %0d uncached",
         env.sb.n_insn,
         env.sb.n_exc,
         cycle(),
         env.ifetch_mon.n_ar_mem,
         env.ifetch_mon.n_ar_dev
         ));
  endtask

endclass : ib_test_ic_base
