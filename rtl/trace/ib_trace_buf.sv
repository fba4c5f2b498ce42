// ib_trace_buf: trace buffer and its controller.
// Function: writes the words of each packet into a one-port RAM (ib_ram_sp, 32-bit words), one
//   word per cycle, and moves the write pointer past the packet when its last word is written,
//   so the words before the pointer are whole packets. Circular mode wraps and sets the wrap
//   flag; stop-when-full mode drops the first packet that does not fit, sets "stopped" and drops
//   every later packet until a clear. The read port keeps the word at the read address in a
//   holding register: it reads the RAM again (with priority over the packet writes) whenever
//   the read address changes or a packet write hits that word.
// Latency: a packet of n words takes n cycles (more while the read port takes the RAM); the
//   read data is valid from the second cycle after a read-address change.
// Handshakes: pkt_valid_i/pkt_ready_o (a packet is popped with its last word, or when dropped).
module ib_trace_buf
  import ib_pkg::*;
  import ib_trace_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    parameter  type         pkt_t = ib_trace_pkt_t,
    localparam int unsigned Words = Cfg.TraceBufBytes / 4,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,             // free-running core clock (no RAM reset)
    input  logic             rst_ni,            // debug reset
    // Configuration and commands
    input  logic             stop_when_full_i,
    input  logic             clear_i,           // one cycle: pointers and flags to 0
    // Packets from the packetizer
    input  logic             pkt_valid_i,
    input  pkt_t             pkt_i,
    output logic             pkt_ready_o,
    // Read port
    input  logic             raddr_we_i,        // write the read address
    input  logic [AddrW-1:0] raddr_wdata_i,
    input  logic             raddr_inc_i,       // increment the read address
    output logic [AddrW-1:0] raddr_o,
    output logic [     31:0] rdata_o,           // word at raddr_o
    // Status
    output logic [AddrW-1:0] wptr_o,
    output logic             wrap_o,
    output logic             stopped_o
);

  if ((Words < 256) || (Words > 16384) || ((Words & (Words - 1)) != 0)) begin : g_chk_cfg
    $error("ib_trace_buf: TraceBufBytes must be a power of two from 1 KiB to 64 KiB");
  end

  logic [ AddrW-1:0] wptr_q;  // after the last whole packet
  logic [TrLenW-1:0] widx_q;  // next word of the current packet
  logic              wrap_q;
  logic              stopped_q;
  logic [ AddrW-1:0] raddr_q;
  logic              rd_pend_q;  // the holding register must be read again
  logic              rd_issued_q;  // the RAM read data of the last cycle is the word at raddr
  logic [      31:0] rhold_q;

  logic              rd_go;  // RAM read this cycle
  logic              wr_go;  // RAM write this cycle
  logic              fits;  // the packet fits (stop-when-full)
  logic              drop;  // drop the packet
  logic              last_word;
  logic [ AddrW-1:0] waddr;
  logic [      31:0] wdata;
  logic [      31:0] ram_rdata;
  logic [ AddrW-1:0] raddr_d;

  // ---------------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------------
  assign fits      = !stop_when_full_i
                  || (!wrap_q && ((AddrW + 1)'(wptr_q) + (AddrW + 1)'(pkt_i.len)
                                  <= (AddrW + 1)'(Words)));
  assign drop = pkt_valid_i && (stopped_q || ((widx_q == '0) && !fits));
  assign rd_go = rd_pend_q;
  assign wr_go = pkt_valid_i && !drop && !rd_go;
  assign waddr = wptr_q + AddrW'(widx_q);
  assign wdata = pkt_i.w[widx_q[1:0]];
  assign last_word = (widx_q == (pkt_i.len - TrLenW'(1)));
  assign pkt_ready_o = drop || (wr_go && last_word);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q    <= '0;
      widx_q    <= '0;
      wrap_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else if (clear_i) begin
      wptr_q    <= '0;
      widx_q    <= '0;
      wrap_q    <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      if (drop && !stopped_q) begin
        stopped_q <= 1'b1;
      end
      if (wr_go && last_word) begin
        wptr_q <= waddr + AddrW'(1);
        widx_q <= '0;
        if (waddr < wptr_q || waddr == '1) begin
          wrap_q <= 1'b1;
        end
      end else if (wr_go) begin
        widx_q <= widx_q + TrLenW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    raddr_d = raddr_q;
    if (clear_i) begin
      raddr_d = '0;
    end else if (raddr_we_i) begin
      raddr_d = raddr_wdata_i;
    end else if (raddr_inc_i) begin
      raddr_d = raddr_q + AddrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raddr_q     <= '0;
      rd_pend_q   <= 1'b1;
      rd_issued_q <= 1'b0;
    end else begin
      raddr_q     <= raddr_d;
      rd_issued_q <= rd_go;
      rd_pend_q   <= (raddr_d != raddr_q) || clear_i || (wr_go && (waddr == raddr_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issued_q) begin
      rhold_q <= ram_rdata;
    end
  end

  ib_ram_sp #(
      .Depth(Words),
      .Width(32)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (rd_go || wr_go),
      .we_i   (wr_go),
      .addr_i (rd_go ? raddr_q : waddr),
      .wdata_i(wdata),
      .rdata_o(ram_rdata)
  );

  assign raddr_o   = raddr_q;
  assign rdata_o   = rd_issued_q ? ram_rdata : rhold_q;
  assign wptr_o    = wptr_q;
  assign wrap_o    = wrap_q;
  assign stopped_o = stopped_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_pkt_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_i |-> (pkt_i.len >= TrLenW'(1)) && (pkt_i.len <= TrLenW'(TrMaxWords)));
  // A packet in progress stays the same until its last word.
  a_pkt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_i && !pkt_ready_o && !clear_i |=> pkt_valid_i && $stable(
      pkt_i
  ));
  a_no_rw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_go && wr_go));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pkt_ready_o, wptr_q, wrap_q, stopped_q, raddr_q, rd_pend_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_trace_buf
