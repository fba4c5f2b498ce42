// ib_trace: instruction-trace unit (encoder, input FIFO, packetizer, trace buffer, registers).
// Function: encodes the records of the core's retirement port, the debug halts and resumes and
//   the trace-trigger starts and stops into the packets of the trace chapter and writes them
//   into the trace buffer; never stalls the core (a full input FIFO drops and is reported by an
//   OVERFLOW packet). Registers reached from the debug unit (APB) and the core-local page.
// Clock and reset: the free-running core clock and the debug reset (the trace of a program that
//   ended in a core reset stays readable); the buffer RAM is not reset.
// Latency: a record enters the input FIFO one cycle after the retirement port shows it; a packet
//   of n words takes n cycles to write once at the head of the packet queue.
// Handshakes: register accesses are one-cycle and answered in the same cycle; trig_fire_o is a
//   registered one-cycle report of the trace chains that fired.
module ib_trace
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_dbg_trig_pkg::*;
  import ib_trace_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         reg_req_t = ib_reg_req_t,
    parameter  type         reg_rsp_t = ib_reg_rsp_t,
    localparam int unsigned Words     = Cfg.TraceBufBytes / 4,
    localparam int unsigned AddrW     = $clog2(Words)
) (
    input  logic               clk_i,        // free-running core clock
    input  logic               rst_ni,       // debug reset, released synchronously to clk_i
    // Core: retirement port, reset state and debug-mode status
    input  ib_retire_t   [1:0] retire_i,
    input  logic               core_up_i,
    input  ib_dbg_sts_t        dbg_sts_i,
    // Debug triggers: configuration and the trace chains that fired
    input  ib_trig_cfg_t       trig_cfg_i,
    output ib_trig_hit_t       trig_fire_o,
    // Registers from the debug unit (APB debug port)
    input  logic               dbg_valid_i,
    input  reg_req_t           dbg_req_i,
    output reg_rsp_t           dbg_rsp_o,
    // Registers from the core-local page LPAGE_TRACE
    input  logic               loc_valid_i,
    input  reg_req_t           loc_req_i,
    output reg_rsp_t           loc_rsp_o
);

  if ((Cfg.TraceFifoEntries < 2) || ((Cfg.TraceFifoEntries & (Cfg.TraceFifoEntries - 1)) != 0))
  begin : g_chk_fifo
    $error("ib_trace: TraceFifoEntries must be a power of two, at least 2");
  end

  localparam int unsigned PktQueue = 2;  // packets between the packetizer and the writer

  ib_trace_cfg_t               cfg;
  logic                        flush;
  logic                        clear;
  logic                        stopped;
  logic                        wrap;
  logic                        started;
  logic                        in_busy;
  logic                        pack_busy;
  logic                        pack_open;
  logic                        ovf_set;
  logic                        busy;
  logic                        raddr_we;
  logic            [AddrW-1:0] raddr_wdata;
  logic                        raddr_inc;
  logic            [AddrW-1:0] raddr;
  logic            [     31:0] rdata;
  logic            [AddrW-1:0] wptr;

  // ---------------------------------------------------------------------------------------------
  // Input stage and input FIFO
  // ---------------------------------------------------------------------------------------------
  logic                        in_valid;
  ib_trace_entry_t             in_entry;
  logic                        in_ready;
  logic                        fifo_valid;
  ib_trace_entry_t             fifo_entry;
  logic                        fifo_pop;

  ib_trace_in #(
      .Cfg    (Cfg),
      .entry_t(ib_trace_entry_t)
  ) u_in (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .retire_i    (retire_i),
      .core_up_i   (core_up_i),
      .dbg_sts_i   (dbg_sts_i),
      .cfg_i       (cfg),
      .flush_i     (flush),
      .stopped_i   (stopped),
      .trig_cfg_i  (trig_cfg_i),
      .trig_fire_o (trig_fire_o),
      .push_valid_o(in_valid),
      .push_data_o (in_entry),
      .push_ready_i(in_ready),
      .started_o   (started),
      .busy_o      (in_busy)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .Depth(Cfg.TraceFifoEntries),
      .T    (ib_trace_entry_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(in_valid),
      .push_ready_o(in_ready),
      .push_data_i (in_entry),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_entry),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Packetizer and packet queue
  // ---------------------------------------------------------------------------------------------
  logic          pk_valid;
  ib_trace_pkt_t pk;
  logic          pk_ready;
  logic          q_valid;
  ib_trace_pkt_t q_pkt;
  logic          q_ready;

  ib_trace_pack #(
      .entry_t(ib_trace_entry_t),
      .pkt_t  (ib_trace_pkt_t)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sync_period_i(cfg.sync_period),
      .pop_valid_i  (fifo_valid),
      .pop_data_i   (fifo_entry),
      .pop_ready_o  (fifo_pop),
      .pkt_valid_o  (pk_valid),
      .pkt_o        (pk),
      .pkt_ready_i  (pk_ready),
      .open_o       (pack_open),
      .busy_o       (pack_busy),
      .ovf_o        (ovf_set)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .Depth(PktQueue),
      .T    (ib_trace_pkt_t)
  ) u_pkt_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pk_valid),
      .push_ready_o(pk_ready),
      .push_data_i (pk),
      .pop_valid_o (q_valid),
      .pop_ready_i (q_ready),
      .pop_data_o  (q_pkt),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------------------------
  // Buffer and registers
  // ---------------------------------------------------------------------------------------------
  ib_trace_buf #(
      .Cfg  (Cfg),
      .pkt_t(ib_trace_pkt_t)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stop_when_full_i(cfg.stop_when_full),
      .clear_i         (clear),
      .pkt_valid_i     (q_valid),
      .pkt_i           (q_pkt),
      .pkt_ready_o     (q_ready),
      .raddr_we_i      (raddr_we),
      .raddr_wdata_i   (raddr_wdata),
      .raddr_inc_i     (raddr_inc),
      .raddr_o         (raddr),
      .rdata_o         (rdata),
      .wptr_o          (wptr),
      .wrap_o          (wrap),
      .stopped_o       (stopped)
  );

  assign busy = in_busy || fifo_valid || pack_busy || q_valid;

  ib_trace_regs #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dbg_valid_i  (dbg_valid_i),
      .dbg_req_i    (dbg_req_i),
      .dbg_rsp_o    (dbg_rsp_o),
      .loc_valid_i  (loc_valid_i),
      .loc_req_i    (loc_req_i),
      .loc_rsp_o    (loc_rsp_o),
      .cfg_o        (cfg),
      .flush_o      (flush),
      .clear_o      (clear),
      .raddr_we_o   (raddr_we),
      .raddr_wdata_o(raddr_wdata),
      .raddr_inc_o  (raddr_inc),
      .raddr_i      (raddr),
      .rdata_i      (rdata),
      .wptr_i       (wptr),
      .started_i    (started),
      .wrap_i       (wrap),
      .stopped_i    (stopped),
      .ovf_set_i    (ovf_set),
      .busy_i       (busy),
      .open_i       (pack_open)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // The input FIFO takes every entry the input stage offers (the stage drops on full itself).
  a_fifo_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid |-> in_ready);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid, fifo_valid, fifo_pop, pk_valid, q_valid, q_ready, busy}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_trace
