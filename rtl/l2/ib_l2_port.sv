// ib_l2_port: the L2 side of one core's request and request-data channels (doc/l2.rst).
// Function: requests enter a two-entry queue and are taken in order from its head: a coherent
//   operation goes to the bank of its line (address bit 5), a WriteBack once its line's beats
//   have arrived on the request-data channel; ReadNoSnoop, WriteNoSnoop and their exclusive
//   forms (and ReadOnce while the L2 is disabled) enter the core's NoSnoop queue toward the
//   AXI master, a write followed by its beats. While the L2 is disabled, other coherent
//   requests wait at the head.
// Latency: a request reaches its bank the cycle after its handshake (queue empty).
// Handshakes: req and wdat valid/ready (req_ready_o registered: queue not full); breq, ns and
//   nsw valid/ready, payload held until ready.
`include "ib_coh_typedef.svh"

module ib_l2_port
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  int unsigned Core       = 0,
    parameter  type         coh_req_t  = `IB_COH_REQ_T(L2ReqIdW),
    parameter  type         coh_wdat_t = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    localparam int unsigned Dw         = Cfg.AxiDataWidth
) (
    // Clock and reset
    input  logic                    clk_i,         // clock
    input  logic                    rst_ni,        // asynchronous reset, active low
    input  logic                    en_i,          // L2 enabled
    // Request and request-data channels of the core
    input  logic                    req_valid_i,
    input  coh_req_t                req_i,
    output logic                    req_ready_o,
    input  logic                    wdat_valid_i,
    input  coh_wdat_t               wdat_i,
    output logic                    wdat_ready_o,
    // Requests to the banks (one payload, valid per bank)
    output logic      [L2Banks-1:0] breq_valid_o,
    output l2_breq_t                breq_o,
    input  logic      [L2Banks-1:0] breq_ready_i,
    // NoSnoop queue toward the AXI master
    output logic                    ns_valid_o,
    output l2_nsreq_t               ns_o,
    input  logic                    ns_ready_i,
    output logic                    nsw_valid_o,
    output l2_nsw_t                 nsw_o,
    input  logic                    nsw_ready_i
);

  localparam int unsigned Beats = L2LineBytes / (Dw / 8);

  // ---------------------------------------------------------------------------------------------
  // Request queue and head
  // ---------------------------------------------------------------------------------------------
  logic     head_valid;
  coh_req_t head;
  logic     head_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .Depth      (2),
      .T          (coh_req_t),
      .FallThrough(1'b0)
  ) u_req_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(req_valid_i),
      .push_ready_o(req_ready_o),
      .push_data_i (req_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Classification of the head.
  logic is_ns;  // to the NoSnoop queue
  logic is_wb;  // WriteBack: gather the line first
  logic is_nsw;  // NoSnoop write: beats follow into the write-beat queue
  logic is_coh;  // to a bank

  always_comb begin
    is_ns  = head.op inside {COH_READ_NO_SNOOP, COH_READ_NO_SNOOP_EXCL, COH_WRITE_NO_SNOOP,
                             COH_WRITE_NO_SNOOP_EXCL} || ((head.op == COH_READ_ONCE) && !en_i);
    is_nsw = head.op inside {COH_WRITE_NO_SNOOP, COH_WRITE_NO_SNOOP_EXCL};
    is_wb = (head.op == COH_WRITE_BACK);
    is_coh = !is_ns;
  end

  // Head state: the request part is done (sent to the queue or gathered), data beats pending.
  logic               sent_q;  // NoSnoop write: request queued, beats being forwarded
  logic [        2:0] wb_cnt_q;  // WriteBack beats gathered
  logic               wb_full_q;  // WriteBack line complete
  logic [L2LineW-1:0] wb_line_q;
  logic               wd_hs;
  logic               ns_push;
  logic               bank_go;
  logic [L2BankW-1:0] bank;

  assign bank         = head.addr[L2OffW];

  // Request-data beats: gathered for a WriteBack at the head, forwarded for a NoSnoop write
  // whose request has been queued.
  assign wdat_ready_o = head_valid && ((is_wb && !wb_full_q) || (is_nsw && sent_q && nsw_ready_i));
  assign wd_hs        = wdat_valid_i && wdat_ready_o;

  assign ns_push      = head_valid && is_ns && !sent_q;
  assign ns_valid_o   = ns_push;
  assign bank_go      = head_valid && is_coh && en_i && (!is_wb || wb_full_q);

  always_comb begin
    breq_valid_o       = '0;
    breq_valid_o[bank] = bank_go;
  end

  always_comb begin
    head_pop = 1'b0;
    if (bank_go && breq_ready_i[bank]) head_pop = 1'b1;
    if (ns_push && ns_ready_i && !is_nsw) head_pop = 1'b1;
    if (is_nsw && sent_q && wd_hs && wdat_i.last) head_pop = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q    <= 1'b0;
      wb_cnt_q  <= '0;
      wb_full_q <= 1'b0;
    end else if (head_pop) begin
      sent_q    <= 1'b0;
      wb_cnt_q  <= '0;
      wb_full_q <= 1'b0;
    end else begin
      if (ns_push && ns_ready_i) sent_q <= 1'b1;
      if (wd_hs && is_wb) begin
        wb_cnt_q <= wb_cnt_q + 3'd1;
        if (wdat_i.last) wb_full_q <= 1'b1;
      end
    end
  end

  // WriteBack line: beat k at the line position of the request's beat + k (wrap).
  logic [2:0] wb_pos;
  assign wb_pos = l2_beat_of(Cfg, head.addr[4:0]) + wb_cnt_q;

  always_ff @(posedge clk_i) begin
    if (wd_hs && is_wb) begin
      if (Dw == 64) wb_line_q[64*wb_pos[1:0]+:64] <= 64'(wdat_i.data);
      else wb_line_q[32*wb_pos+:32] <= 32'(wdat_i.data);
    end
  end

  always_comb begin
    breq_o      = '0;
    breq_o.src  = L2SrcW'(Core);
    breq_o.op   = head.op;
    breq_o.mop  = L2OP_INVAL;
    breq_o.id   = head.id;
    breq_o.addr = head.addr;
    breq_o.data = wb_line_q;
  end

  always_comb begin
    ns_o       = '0;
    ns_o.write = is_nsw;
    ns_o.excl  = head.op inside {COH_READ_NO_SNOOP_EXCL, COH_WRITE_NO_SNOOP_EXCL};
    ns_o.id    = head.id;
    ns_o.addr  = head.addr;
    ns_o.len   = head.len;
    ns_o.size  = head.size;
    ns_o.wrap  = head.wrap;
    ns_o.cache = head.cache;
    ns_o.user  = head.user;
  end

  assign nsw_valid_o = head_valid && is_nsw && sent_q && wdat_valid_i;
  always_comb begin
    nsw_o      = '0;
    nsw_o.data = 64'(wdat_i.data);
    nsw_o.strb = 8'(wdat_i.strb);
    nsw_o.last = wdat_i.last;
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_breq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (breq_valid_o & ~breq_ready_i) != '0 |=> breq_valid_o != '0 &&
                   $stable(
      breq_o
  ))
  else $error("ib_l2_port: bank request changed before it was taken");
  a_line_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_valid && (head.op inside {COH_READ_SHARED, COH_READ_UNIQUE, COH_READ_ONCE,
                                                  COH_WRITE_BACK}) |-> 32'(head.len) + 1 == Beats)
  else $error("ib_l2_port: coherent request of core %0d is not one line", Core);
  a_wb_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wd_hs && is_wb |-> wdat_i.last == (32'(wb_cnt_q) == Beats - 1))
  else $error("ib_l2_port: WriteBack of core %0d with other than a line of beats", Core);
  a_wb_full_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wd_hs && is_wb |-> &wdat_i.strb)
  else $error("ib_l2_port: WriteBack beat of core %0d with partial strobes", Core);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_port
