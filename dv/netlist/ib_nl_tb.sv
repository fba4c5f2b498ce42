// ib_nl_tb: Icarus testbench of channel's synthesized netlist (make netlist-xcheck,
// make netlist-test), with the platform's cell models and the RAM models of dv/netlist.
// DUT: ib_top, or ib_top_ls with IB_NL_TOP_LS defined (ls_lock_i from +LS_LOCK=<0|1>).
// Start: no initialization; every register and RAM word starts unknown. Every reset is low
// from time 0 for 16 core cycles, all inputs idle and known, fetch disabled. With +INIT=<seed>
// (program only) the registers without reset take values of that seed instead: the D input of
// each such flip-flop (ib_nl_init.svh, generated from the netlist) is forced during the reset
// and released before rst_ni rises, so that the silicon's arbitrary power-up values replace the
// simulation's unknowns, which the gates pass on pessimistically (doc/implementation.rst,
// Netlist tests); the RAM words stay unknown. +INIT=x keeps the unknown start.
// Reset check (+XCHECK): from the first core cycle after rst_ni rises, for +XCYCLES cycles
// (default 2000), every control output (IB_NL_SET_CTRL, dbg_pready_o, ls_err_o) and every RAM
// macro's controls are known at every core cycle; fetch stays disabled. +NO_RESET: no reset at
// all, the check's own test (it must fail).
// Program (+PROG=<vmem> +START=<hex> +TOHOST=<hex>, ib_top only): after the reset, both TCMs are
// written whole through the AXI slave port (image bytes, zero elsewhere), then boot_addr_i is
// START and fetch is enabled; tohost is read through the AXI slave port every 256 cycles until
// it is nonzero (+MAXCYCLES, default 200000). Pass: tohost = 1 (exit code 0, the program's own
// self-check), every read and write answered OKAY, the controls known throughout, no request on
// the AXI master or peripheral ports (the bench does not serve them).
// Analysis (+DUMP_CYCLE=<n> +DUMP_FILE=<vcd>): a snapshot of every net of the netlist's top level
// (the flat netlist: all its nets) at the sample point of core cycle n, then the run stops
// (dv/netlist/ib_nl_xtrace.py reads it).
// Timing: inputs change at the core clock's falling edge; outputs are sampled Sample ns later,
// before the rising edge that takes a handshake. Zero-delay netlist: the periods set only the
// ratio of the clocks (core 2.36 ns for 425 MHz, debug APB 10 ns, watchdog 20 ns).
`timescale 1ns / 10ps
`include "ib_nl_ports.svh"

module ib_nl_tb;

  localparam real CoreHalf = 1.18;
  localparam real DbgHalf = 5.0;
  localparam real WdtHalf = 10.0;
  localparam real Sample = 0.5;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned Tmo = 10000;  // cycles a handshake may wait
  localparam int unsigned PollCycles = 256;
  localparam logic [31:0] ItcmBase = 32'h0000_0000;
  localparam logic [31:0] DtcmBase = 32'h1000_0000;
  localparam int unsigned TcmWords = 2048;  // 8 KiB each in channel
  localparam int unsigned BurstBeats = 256;

  // Read by the RAM models (ib_nl_ram_body.svh).
  logic                   xcheck_on = 1'b0;
  int unsigned            n_ram_x = 0;

  int unsigned            n_ctrl_x = 0;
  int unsigned            n_fail = 0;
  longint unsigned        cycle = 0;

  // -------------------------------------------------------------------------------------------
  // DUT
  // -------------------------------------------------------------------------------------------
  logic                   clk_i = 1'b0;
  logic            [31:0] hart_id_i;
  logic                   dbg_pclk_i = 1'b0;
  logic                   dbg_presetn_i;
  logic                   dbg_psel_i;
  logic                   dbg_penable_i;
  logic                   dbg_pwrite_i;
  logic            [31:0] dbg_pwdata_i;
  logic            [ 3:0] dbg_pstrb_i;
  logic            [ 2:0] dbg_pprot_i;
  logic                   dbg_pready_o;
  logic            [31:0] dbg_prdata_o;
  logic                   dbg_pslverr_o;

`ifdef IB_NL_TOP_LS
  localparam int unsigned NCtrl = 2 * `IB_NL_SET_NCTRL + 2;
  logic [12:0] dbg_paddr_i;
  logic        ls_lock_i;
  logic        ls_err_o;
  `IB_NL_SET_DECL(p0_)
  `IB_NL_SET_DECL(p1_)

  ib_top_ls u_dut (
      .clk_i,
      .ls_lock_i,
      .hart_id_i,
      .dbg_pclk_i,
      .dbg_presetn_i,
      .dbg_psel_i,
      .dbg_penable_i,
      .dbg_paddr_i,
      .dbg_pwrite_i,
      .dbg_pwdata_i,
      .dbg_pstrb_i,
      .dbg_pprot_i,
      .dbg_pready_o,
      .dbg_prdata_o,
      .dbg_pslverr_o,
      `IB_NL_SET_CONN(p0_),
      `IB_NL_SET_CONN(p1_),
      .ls_err_o
  );

  wire [NCtrl-1:0] ctrl = {`IB_NL_SET_CTRL(p0_), `IB_NL_SET_CTRL(p1_), dbg_pready_o, ls_err_o};

  function automatic string ctrl_name(int unsigned idx);
    if (idx < `IB_NL_SET_NCTRL) return {"p0_", ib_nl_ctrl_name(idx)};
    if (idx < 2 * `IB_NL_SET_NCTRL) return {"p1_", ib_nl_ctrl_name(idx - `IB_NL_SET_NCTRL)};
    if (idx == NCtrl - 2) return "dbg_pready_o";
    return "ls_err_o";
  endfunction

  task automatic inputs_idle();
    int unsigned lock;
    `IB_NL_SET_IDLE(p0_);
    `IB_NL_SET_IDLE(p1_);
    if (!$value$plusargs("LS_LOCK=%d", lock)) lock = 1;
    ls_lock_i = lock[0];
  endtask

  task automatic resets(input logic v);
    p0_rst_ni = v;
    p1_rst_ni = v;
  endtask

  task automatic wdt_resets(input logic v);
    p0_wdt_rst_ni = v;
    p1_wdt_rst_ni = v;
  endtask
`else
  localparam int unsigned NCtrl = `IB_NL_SET_NCTRL + 1;
  logic [11:0] dbg_paddr_i;
  `IB_NL_SET_DECL()

  ib_top u_dut (
      .clk_i,
      .hart_id_i,
      .dbg_pclk_i,
      .dbg_presetn_i,
      .dbg_psel_i,
      .dbg_penable_i,
      .dbg_paddr_i,
      .dbg_pwrite_i,
      .dbg_pwdata_i,
      .dbg_pstrb_i,
      .dbg_pprot_i,
      .dbg_pready_o,
      .dbg_prdata_o,
      .dbg_pslverr_o,
      `IB_NL_SET_CONN()
  );

  wire [NCtrl-1:0] ctrl = {`IB_NL_SET_CTRL(), dbg_pready_o};

  function automatic string ctrl_name(int unsigned idx);
    if (idx < `IB_NL_SET_NCTRL) return ib_nl_ctrl_name(idx);
    return "dbg_pready_o";
  endfunction

  task automatic inputs_idle();
    `IB_NL_SET_IDLE();
  endtask

  task automatic resets(input logic v);
    rst_ni = v;
  endtask

  task automatic wdt_resets(input logic v);
    wdt_rst_ni = v;
  endtask
`endif

  `include "ib_nl_ctrl_names.svh"

  // Registers without reset (+INIT): NlInitN, their forced values nl_init_v (set from the seed
  // before the force, which takes them once), nl_init_force and nl_init_release.
  `include "ib_nl_init.svh"
  bit nl_init_on = 1'b0;

  task automatic init_start();
    string       arg;
    int unsigned seed;
    int unsigned ones = 0;
    integer      rng;
    if (!$value$plusargs("INIT=%s", arg) || arg == "x") return;
    if ($test$plusargs("XCHECK")) begin
      $fatal(1, "FAIL: +INIT with +XCHECK: the reset check starts unknown");
    end
    if ($sscanf(arg, "%d", seed) != 1) begin
      $fatal(1, "FAIL: +INIT=%s: a seed or x", arg);
    end
    rng = seed;
    for (int i = 0; i < NlInitN; i++) begin
      nl_init_v[i] = $random(rng) & 1;
      ones += nl_init_v[i];
    end
    nl_init_force();
    nl_init_on = 1'b1;
    $display("netlist: %0d registers without reset start from seed %0d (%0d ones)", NlInitN, seed,
             ones);
  endtask

  // -------------------------------------------------------------------------------------------
  // Clocks, cycle count, checks
  // -------------------------------------------------------------------------------------------
  always #(CoreHalf) clk_i = ~clk_i;
  always #(DbgHalf) dbg_pclk_i = ~dbg_pclk_i;
  logic wdt_clk = 1'b0;
  always #(WdtHalf) wdt_clk = ~wdt_clk;
`ifdef IB_NL_TOP_LS
  always @(wdt_clk) begin
    p0_wdt_clk_i = wdt_clk;
    p1_wdt_clk_i = wdt_clk;
  end
`else
  always @(wdt_clk) wdt_clk_i = wdt_clk;
`endif

  always @(posedge clk_i) cycle <= cycle + 1;

  // Control outputs known at every sample point while checking; the first unknown of each
  // output is reported.
  logic [NCtrl-1:0] seen_x = '0;
  always @(negedge clk_i) begin
    #(Sample);
    if (xcheck_on) begin
      for (int i = 0; i < NCtrl; i++) begin
        if (ctrl[NCtrl-1-i] !== 1'b0 && ctrl[NCtrl-1-i] !== 1'b1) begin
          n_ctrl_x++;
          if (!seen_x[i]) begin
            seen_x[i] = 1'b1;
            $display("XCHECK: %s unknown at cycle %0d", ctrl_name(i), cycle);
          end
        end
      end
    end
  end

  longint unsigned dump_cycle = 0;
  string           dump_file = "netlist.vcd";
  initial begin
    if (!$value$plusargs("DUMP_CYCLE=%d", dump_cycle)) dump_cycle = 0;
    void'($value$plusargs("DUMP_FILE=%s", dump_file));
  end
  always @(negedge clk_i) begin
    #(Sample);
    if (dump_cycle != 0 && cycle == dump_cycle) begin
      $dumpfile(dump_file);
      $dumpvars(1, u_dut);
      #(0.01);
      $dumpflush;
      $display("netlist: snapshot of cycle %0d in %s; stopped", cycle, dump_file);
      $finish;
    end
  end

  task automatic fail(input string msg);
    n_fail++;
    $display("FAIL: %s (cycle %0d)", msg, cycle);
  endtask

  // Falling edge: the point where the bench drives its inputs.
  task automatic drive_point();
    @(negedge clk_i);
  endtask

  // -------------------------------------------------------------------------------------------
  // Reset from the unknown start
  // -------------------------------------------------------------------------------------------
  task automatic reset_from_x();
    hart_id_i     = '0;
    dbg_presetn_i = 1'b0;
    dbg_psel_i    = 1'b0;
    dbg_penable_i = 1'b0;
    dbg_paddr_i   = '0;
    dbg_pwrite_i  = 1'b0;
    dbg_pwdata_i  = '0;
    dbg_pstrb_i   = '0;
    dbg_pprot_i   = '0;
    inputs_idle();
    resets(1'b0);
    wdt_resets(1'b0);
    // The check's own test: with +NO_RESET no reset is ever asserted, and the reset check must
    // find the control outputs unknown.
    if ($test$plusargs("NO_RESET")) begin
      dbg_presetn_i = 1'b1;
      resets(1'b1);
      wdt_resets(1'b1);
    end
    init_start();
    repeat (ResetCycles) drive_point();
    if (nl_init_on) nl_init_release();
    @(negedge dbg_pclk_i);
    dbg_presetn_i = 1'b1;
    @(negedge wdt_clk);
    wdt_resets(1'b1);
    drive_point();
    resets(1'b1);
    xcheck_on = 1'b1;
  endtask

`ifndef IB_NL_TOP_LS
  // -------------------------------------------------------------------------------------------
  // AXI4 slave port transactions (INCR bursts of 32-bit beats, ID 0); each task starts and ends
  // at a drive point.
  // -------------------------------------------------------------------------------------------
  logic [31:0] itcm_img[TcmWords];
  logic [31:0] dtcm_img[TcmWords];

  // Waits at sample points until ready (1: handshake on the next rising edge) or time-out.
  task automatic wait_hs(input string what, input int unsigned which);
    int unsigned n = 0;
    logic        hs = 1'b0;
    while (!hs) begin
      #(Sample);
      case (which)
        0:       hs = (s_axi_awready_o === 1'b1);
        1:       hs = (s_axi_wready_o === 1'b1);
        2:       hs = (s_axi_bvalid_o === 1'b1);
        3:       hs = (s_axi_arready_o === 1'b1);
        default: hs = (s_axi_rvalid_o === 1'b1);
      endcase
      if (!hs && ++n > Tmo) begin
        $fatal(1, "FAIL: AXI slave port: no %s in %0d cycles", what, Tmo);
      end
      drive_point();
    end
  endtask

  // Waits at sample points until the response valid (the bench's ready is high), or time-out;
  // returns at the sample point of the handshake.
  task automatic wait_resp(input string what, input int unsigned which);
    int unsigned n = 0;
    #(Sample);
    while ((which == 2) ? (s_axi_bvalid_o !== 1'b1) : (s_axi_rvalid_o !== 1'b1)) begin
      if (++n > Tmo) begin
        $fatal(1, "FAIL: AXI slave port: no %s in %0d cycles", what, Tmo);
      end
      drive_point();
      #(Sample);
    end
  endtask

  task automatic axi_write_burst(input logic [31:0] addr, input int unsigned tcm,
                                 input int unsigned first);
    s_axi_awid_i    = '0;
    s_axi_awaddr_i  = addr;
    s_axi_awlen_i   = 8'(BurstBeats - 1);
    s_axi_awsize_i  = 3'd2;
    s_axi_awburst_i = 2'b01;
    s_axi_awvalid_i = 1'b1;
    wait_hs("AWREADY", 0);
    s_axi_awvalid_i = 1'b0;
    for (int unsigned b = 0; b < BurstBeats; b++) begin
      s_axi_wdata_i  = (tcm == 0) ? itcm_img[first+b] : dtcm_img[first+b];
      s_axi_wstrb_i  = 4'hf;
      s_axi_wlast_i  = (b == BurstBeats - 1);
      s_axi_wvalid_i = 1'b1;
      wait_hs("WREADY", 1);
    end
    s_axi_wvalid_i = 1'b0;
    s_axi_wlast_i  = 1'b0;
    s_axi_bready_i = 1'b1;
    wait_resp("BVALID", 2);
    if (s_axi_bresp_o !== 2'b00 || s_axi_bid_o !== 4'h0) begin
      fail($sformatf("write burst at %h: BRESP %b BID %h", addr, s_axi_bresp_o, s_axi_bid_o));
    end
    drive_point();
    s_axi_bready_i = 1'b0;
  endtask

  task automatic axi_read_word(input logic [31:0] addr, output logic [31:0] data);
    s_axi_arid_i    = '0;
    s_axi_araddr_i  = addr;
    s_axi_arlen_i   = 8'd0;
    s_axi_arsize_i  = 3'd2;
    s_axi_arburst_i = 2'b01;
    s_axi_arvalid_i = 1'b1;
    wait_hs("ARREADY", 3);
    s_axi_arvalid_i = 1'b0;
    s_axi_rready_i  = 1'b1;
    wait_resp("RVALID", 4);
    data = s_axi_rdata_o;
    if (s_axi_rresp_o !== 2'b00 || s_axi_rlast_o !== 1'b1 || s_axi_rid_o !== 4'h0) begin
      fail($sformatf(
           "read at %h: RRESP %b RLAST %b RID %h", addr, s_axi_rresp_o, s_axi_rlast_o, s_axi_rid_o
           ));
    end
    drive_point();
    s_axi_rready_i = 1'b0;
  endtask

  // The image of objcopy -O verilog (@address lines, then bytes) into the TCM images.
  task automatic read_image(input string path);
    int                   fd;
    int unsigned          addr = 0;
    int unsigned          v;
    int unsigned          off;
    logic        [8*16:1] tok;
    for (int w = 0; w < TcmWords; w++) begin
      itcm_img[w] = '0;
      dtcm_img[w] = '0;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot read %s", path);
    end
    while ($fscanf(
        fd, "%s", tok
    ) == 1) begin
      if ($sscanf(tok, "@%h", v) == 1) begin
        addr = v;
      end else if ($sscanf(tok, "%h", v) == 1) begin
        if (addr - ItcmBase < 4 * TcmWords) begin
          off                           = addr - ItcmBase;
          itcm_img[off/4][8*(off%4)+:8] = v[7:0];
        end else if (addr - DtcmBase < 4 * TcmWords) begin
          off                           = addr - DtcmBase;
          dtcm_img[off/4][8*(off%4)+:8] = v[7:0];
        end else begin
          fail($sformatf("image byte at %h outside both TCMs", addr));
        end
        addr++;
      end
    end
    $fclose(fd);
  endtask

  // Requests on the ports the bench does not serve.
  always @(negedge clk_i) begin
    #(Sample);
    if (xcheck_on && (m_axi_i_arvalid_o === 1'b1 || m_axi_d_awvalid_o === 1'b1 ||
                      m_axi_d_wvalid_o === 1'b1 || m_axi_d_arvalid_o === 1'b1 ||
                      periph_req_o === 1'b1)) begin
      $fatal(1, "FAIL: request on an AXI master or the peripheral port (not served by the bench)");
    end
  end

  task automatic run_program(input string path);
    logic            [31:0] start;
    logic            [31:0] tohost;
    logic            [31:0] val;
    int unsigned            max_cycles;
    longint unsigned        t0;
    val = '0;
    if (!$value$plusargs("START=%h", start) || !$value$plusargs("TOHOST=%h", tohost)) begin
      fail("+START and +TOHOST are needed with +PROG");
      return;
    end
    if (!$value$plusargs("MAXCYCLES=%d", max_cycles)) max_cycles = 200000;
    read_image(path);
    for (int unsigned f = 0; f < TcmWords; f += BurstBeats) begin
      axi_write_burst(ItcmBase + 4 * f, 0, f);
    end
    $display("netlist-test: ITCM written through the AXI slave port by cycle %0d", cycle);
    $fflush();
    for (int unsigned f = 0; f < TcmWords; f += BurstBeats) begin
      axi_write_burst(DtcmBase + 4 * f, 1, f);
    end
    $display("netlist-test: DTCM written by cycle %0d", cycle);
    $fflush();
    boot_addr_i    = start;
    fetch_enable_i = 1'b1;
    t0             = cycle;
    while (val == 32'h0 && cycle - t0 < max_cycles && n_fail == 0) begin
      repeat (PollCycles) drive_point();
      axi_read_word(tohost, val);
      $display("netlist-test: cycle %0d: tohost %h", cycle, val);
      $fflush();
      if (^val === 1'bx) begin
        fail($sformatf("tohost read unknown: %h", val));
      end
    end
    if (val == 32'h0) begin
      fail($sformatf("no tohost store in %0d cycles", max_cycles));
    end else if (val != 32'h1) begin
      fail($sformatf("program exit code %0d (tohost %h)", val >> 1, val));
    end else begin
      $display("netlist-test: tohost = 1 (exit code 0) within %0d cycles of fetch enable",
               cycle - t0);
    end
  endtask
`endif

  // -------------------------------------------------------------------------------------------
  // Test
  // -------------------------------------------------------------------------------------------
  initial begin
    string       prog;
    string       mode;
    int unsigned xcycles;
    mode = "netlist-xcheck";
    if ($value$plusargs("PROG=%s", prog)) mode = "netlist-test";
    reset_from_x();
    if (mode == "netlist-test") begin
`ifdef IB_NL_TOP_LS
      fail("+PROG: the program test runs on ib_top only");
`else
      run_program(prog);
`endif
    end else if ($test$plusargs("XCHECK")) begin
      if (!$value$plusargs("XCYCLES=%d", xcycles)) xcycles = 2000;
      repeat (xcycles) drive_point();
      $display("netlist-xcheck: %0d cycles after reset checked", xcycles);
    end else begin
      fail("no +XCHECK or +PROG given");
    end
    if (n_ctrl_x != 0) fail($sformatf("%0d unknown control output samples", n_ctrl_x));
    if (n_ram_x != 0) fail($sformatf("%0d unknown RAM control samples", n_ram_x));
    if (n_fail == 0) begin
      $display("PASS %s", mode);
      $finish;
    end
    $fatal(1, "FAIL %s: %0d failures", mode, n_fail);
  end

endmodule : ib_nl_tb
