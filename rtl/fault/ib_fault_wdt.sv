// ib_fault_wdt: windowed watchdog of the fault collector, counting on its own clock.
// Function: the configuration (enable, window open, window limit) is held in the core domain
//   and copied into the watchdog domain by an ib_cdc_handshake cell after each write (and once
//   after the core-domain reset, so both sides agree); a kick crosses by a second handshake
//   cell. In the watchdog domain the counter counts wdt_clk cycles since the last good service,
//   the enable or the last expiry: a kick before WDT_OPEN is early, no kick until WDT_LIMIT is
//   late; either is an expiry. A good kick restarts the count and the expiry number. After the
//   second expiry the counter stops until the enable is cleared. Each expiry is reported to the
//   core domain by a third handshake cell as an error event of source ESRC_WDT.
// Latency: kick write to the watchdog counter 2 to 3 wdt_clk cycles (plus one core cycle);
//   expiry to err_valid_o 2 to 3 core cycles plus one.
// Handshakes: cfg_write_i and kick_i are one-cycle pulses; requests that arrive while a copy is
//   in flight are kept (one pending copy, kicks merged) and sent when the cell is idle.
module ib_fault_wdt
  import ib_pkg::*;
  import ib_fault_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Core domain
    input  logic          clk_i,
    input  logic          rst_ni,
    input  ib_wdt_cfg_t   cfg_i,        // configuration registers
    input  logic          cfg_write_i,  // one of them was written
    input  logic          kick_i,       // kick register written with the key
    output logic          cfg_busy_o,   // a configuration copy is pending or in flight
    output logic          kick_busy_o,  // a kick is pending or in flight
    output logic          err_valid_o,  // expiry report
    output ib_err_event_t err_o,
    output ib_wdt_exp_t   exp_o,        // with err_valid_o
    // Watchdog domain
    input  logic          wdt_clk_i,
    input  logic          wdt_rst_ni    // asynchronous, released inside
);

  typedef logic [0:0] kick_t;

  // ---------------------------------------------------------------------------------------------
  // Core domain: pending copies
  // ---------------------------------------------------------------------------------------------
  logic cfg_pend_q;
  logic cfg_src_ready;
  logic cfg_src_fire;
  logic kick_pend_q;
  logic kick_src_ready;
  logic kick_src_fire;

  assign cfg_src_fire  = cfg_pend_q && cfg_src_ready;
  assign kick_src_fire = kick_pend_q && kick_src_ready;

  // A write in the cycle a copy starts keeps a copy pending: the one starting carries the value
  // before the write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_pend_q  <= 1'b1;
      kick_pend_q <= 1'b0;
    end else begin
      cfg_pend_q  <= cfg_write_i || (cfg_pend_q && !cfg_src_fire);
      kick_pend_q <= kick_i || (kick_pend_q && !kick_src_fire);
    end
  end

  assign cfg_busy_o  = cfg_pend_q || !cfg_src_ready;
  assign kick_busy_o = kick_pend_q || !kick_src_ready;

  // ---------------------------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------------------------
  logic        rst_wdt_n;
  logic        w_cfg_valid;
  ib_wdt_cfg_t w_cfg_data;
  logic        w_kick;
  kick_t       w_kick_data;
  logic        w_exp_pend_q;
  logic        w_exp_ready;
  ib_wdt_exp_t w_exp_q;
  logic        c_exp_valid;
  ib_wdt_exp_t c_exp;

  ib_rst_sync u_rst_sync_wdt (
      .clk_i      (wdt_clk_i),
      .rst_ni     (wdt_rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_wdt_n)
  );

  ib_cdc_handshake #(
      .T(ib_wdt_cfg_t)
  ) u_cdc_cfg (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(cfg_pend_q),
      .src_ready_o(cfg_src_ready),
      .src_data_i (cfg_i),
      .dst_clk_i  (wdt_clk_i),
      .dst_rst_ni (rst_wdt_n),
      .dst_valid_o(w_cfg_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (w_cfg_data)
  );

  ib_cdc_handshake #(
      .T(kick_t)
  ) u_cdc_kick (
      .src_clk_i  (clk_i),
      .src_rst_ni (rst_ni),
      .src_valid_i(kick_pend_q),
      .src_ready_o(kick_src_ready),
      .src_data_i (1'b1),
      .dst_clk_i  (wdt_clk_i),
      .dst_rst_ni (rst_wdt_n),
      .dst_valid_o(w_kick),
      .dst_ready_i(1'b1),
      .dst_data_o (w_kick_data)
  );

  ib_cdc_handshake #(
      .T(ib_wdt_exp_t)
  ) u_cdc_exp (
      .src_clk_i  (wdt_clk_i),
      .src_rst_ni (rst_wdt_n),
      .src_valid_i(w_exp_pend_q),
      .src_ready_o(w_exp_ready),
      .src_data_i (w_exp_q),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (rst_ni),
      .dst_valid_o(c_exp_valid),
      .dst_ready_i(1'b1),
      .dst_data_o (c_exp)
  );

  // ---------------------------------------------------------------------------------------------
  // Watchdog domain: window counter
  // ---------------------------------------------------------------------------------------------
  logic        w_en_q;
  logic [31:0] w_open_q;
  logic [31:0] w_limit_q;
  logic [31:0] w_count_q;
  logic [ 1:0] w_num_q;  // expiries since the last good service: 0, 1, 2 (stopped)
  logic        w_stopped;
  logic        w_early;
  logic        w_late;
  logic        w_expire;
  logic        w_good;
  logic [ 1:0] w_num_next;

  assign w_stopped  = (w_num_q == 2'd2);
  assign w_early    = w_en_q && !w_stopped && w_kick && (w_count_q < w_open_q);
  assign w_good     = w_en_q && !w_stopped && w_kick && !w_early;
  assign w_late     = w_en_q && !w_stopped && !w_kick && (w_count_q >= w_limit_q);
  assign w_expire   = w_early || w_late;
  assign w_num_next = w_num_q + 2'd1;

  always_ff @(posedge wdt_clk_i or negedge rst_wdt_n) begin
    if (!rst_wdt_n) begin
      w_en_q    <= 1'b0;
      w_open_q  <= '0;
      w_limit_q <= FltWdtLimitReset;
    end else if (w_cfg_valid) begin
      w_en_q    <= w_cfg_data.en;
      w_open_q  <= w_cfg_data.open;
      w_limit_q <= w_cfg_data.limit;
    end
  end

  always_ff @(posedge wdt_clk_i or negedge rst_wdt_n) begin
    if (!rst_wdt_n) begin
      w_count_q <= '0;
      w_num_q   <= 2'd0;
    end else if (!w_en_q) begin
      w_count_q <= '0;
      w_num_q   <= 2'd0;
    end else if (w_expire) begin
      w_count_q <= '0;
      w_num_q   <= w_num_next;
    end else if (w_good) begin
      w_count_q <= '0;
      w_num_q   <= 2'd0;
    end else if (!w_stopped) begin
      w_count_q <= w_count_q + 32'd1;
    end
  end

  // Expiry report: a newer expiry replaces one not yet sent (the second includes the first's
  // NMI). The cell captures w_exp_q when it starts a transfer, so an expiry in that cycle stays
  // pending with its own number.
  always_ff @(posedge wdt_clk_i or negedge rst_wdt_n) begin
    if (!rst_wdt_n) begin
      w_exp_pend_q <= 1'b0;
      w_exp_q      <= '0;
    end else begin
      w_exp_pend_q <= w_expire || (w_exp_pend_q && !w_exp_ready);
      if (w_expire) begin
        w_exp_q.num   <= w_num_next;
        w_exp_q.early <= w_early;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Core domain: expiry event
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    err_o           = '0;
    err_o.src       = ESRC_WDT;
    err_o.kind      = EKIND_WATCHDOG;
    err_o.cls       = ECLS_FATAL;
    err_o.requester = EREQ_CORE_A;
    err_o.addr      = '0;
    err_o.syndrome  = IbSyndW'({c_exp.early, c_exp.num});
  end

  assign err_valid_o = c_exp_valid;
  assign exp_o       = c_exp;

  logic unused_kick_data;
  assign unused_kick_data = ^w_kick_data;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous resets in disable iff; no logic samples them.
  /* verilator lint_off SYNCASYNCNET */
  a_num_range :
  assert property (@(posedge wdt_clk_i) disable iff (!rst_wdt_n) w_num_q <= 2'd2)
  else $error("ib_fault_wdt: expiry number out of range");
  a_limit_nonzero :
  assert property (@(posedge wdt_clk_i) disable iff (!rst_wdt_n) w_en_q |-> w_limit_q != '0)
  else $error("ib_fault_wdt: window limit 0");
  a_exp_num :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o |-> (c_exp.num == 2'd1 || c_exp.num == 2'd2))
  else $error("ib_fault_wdt: expiry report with number %0d", c_exp.num);
  a_err_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |=> !err_valid_o)
  else $error("ib_fault_wdt: expiry report longer than one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fault_wdt
