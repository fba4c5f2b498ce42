// ib_axi_burst: address channel (AW or AR) of the TCM slave port: a two-entry address FIFO,
// burst decode (target TCM, DECERR/SLVERR code, wrap mask, exclusive access rules) and the burst register that generates
// the address, byte lanes and last flag of each beat (AXI4 INCR, WRAP and FIXED, narrow and
// unaligned transfers).
// Handshakes: ax_valid_i/ax_ready_o (AXI, ax_ready_o = FIFO not full, registered). A burst is
// loaded from the FIFO head when the register is empty or its last beat is taken in this cycle
// (beat_take_i) and load_en_i allows it, so bursts follow each other without a dead cycle.
// Latency: an address accepted in cycle a gives its first beat (beat_valid_o) in a+2.
// Outputs come from registers, except beat_lanes_o (a small decode of the beat address).
module ib_axi_burst
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         ax_chan_t = ib_axi_slave_pkg::ax_chan_t,
    localparam int unsigned IdW       = Cfg.AxiIdWidth,
    localparam int unsigned BusBytes  = Cfg.AxiDataWidth / 8
) (
    // Clock and reset
    input  logic                    clk_i,          // clock
    input  logic                    rst_ni,         // asynchronous reset, active low
    // AXI4 address channel
    input  logic                    ax_valid_i,     // address valid
    input  ax_chan_t                ax_i,           // address payload
    output logic                    ax_ready_o,     // address accepted
    // Burst loading
    input  logic                    load_en_i,      // a new burst may be loaded in this cycle
    output logic                    load_o,         // a burst is loaded in this cycle
    // Current beat
    output logic                    beat_valid_o,   // a burst is active: the beat below is valid
    output logic     [        31:0] beat_addr_o,    // beat address (AXI4 beat address rule)
    output logic                    beat_last_o,    // last beat of the burst
    output logic     [BusBytes-1:0] beat_lanes_o,   // byte lanes of the beat on the data bus
    output logic     [         2:0] beat_size_o,    // AxSIZE of the burst
    output logic     [     IdW-1:0] burst_id_o,     // AxID
    output logic     [         1:0] burst_resp_o,   // OKAY: TCM burst; DECERR or SLVERR: no access
    output logic                    burst_dtcm_o,   // target: DTCM (1) or ITCM (0)
    output logic                    burst_lock_o,   // AxLOCK: exclusive access
    output logic                    burst_excl_o,   // exclusive, legal and to a TCM
    output logic     [         1:0] burst_xmask_o,  // exclusive over 64 (01) or 128 (11) bytes
    input  logic                    beat_take_i     // the current beat is taken in this cycle
);

  // Elaboration checks of the fields used.
  if (Cfg.AxiDataWidth != 32 && Cfg.AxiDataWidth != 64) begin : g_dw_err
    $error("ib_axi_burst: AxiDataWidth %0d must be 32 or 64", Cfg.AxiDataWidth);
  end
  if (Cfg.AxiIdWidth < 1) begin : g_idw_err
    $error("ib_axi_burst: AxiIdWidth must be at least 1");
  end
  if ((Cfg.ItcmBytes & (Cfg.ItcmBytes - 1)) != 0 || Cfg.ItcmBytes < 8 * 1024 ||
      (Cfg.DtcmBytes & (Cfg.DtcmBytes - 1)) != 0 || Cfg.DtcmBytes < 8 * 1024) begin : g_size_err
    $error("ib_axi_burst: TCM sizes must be powers of two of at least 8 KiB");
  end
  if ((Cfg.ItcmBase & (Cfg.ItcmBytes - 1)) != 0 || (Cfg.DtcmBase & (Cfg.DtcmBytes - 1)) != 0)
  begin : g_base_err
    $error("ib_axi_burst: TCM bases must be aligned to their sizes");
  end

  localparam int unsigned LaneW = $clog2(BusBytes);
  localparam logic [32:0] ItcmEnd = 33'(Cfg.ItcmBytes);
  localparam logic [32:0] DtcmEnd = 33'(Cfg.DtcmBytes);
  localparam logic [31:0] ItcmOffMask = 32'(Cfg.ItcmBytes - 1);
  localparam logic [31:0] DtcmOffMask = 32'(Cfg.DtcmBytes - 1);

  // ---------------------------------------------------------------------------------------------
  // Address FIFO
  // ---------------------------------------------------------------------------------------------
  logic           head_valid;
  ax_chan_t       head;
  logic           load;
  logic     [1:0] unused_ax_count;

  ib_fifo #(
      .Depth      (2),
      .T          (ax_chan_t),
      .FallThrough(1'b0)
  ) u_ax_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ax_valid_i),
      .push_ready_o(ax_ready_o),
      .push_data_i (ax_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (load),
      .pop_data_o  (head),
      .count_o     (unused_ax_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Decode of the FIFO head
  // ---------------------------------------------------------------------------------------------
  logic [ 7:0] head_size_mask;  // 2**size - 1
  logic [15:0] head_span;  // len * 2**size: offset of the last beat from the aligned start
  logic        head_in_itcm;
  logic        head_in_dtcm;
  logic [31:0] head_off_itcm;  // aligned start offset in the ITCM
  logic [31:0] head_off_dtcm;
  logic [32:0] head_last_itcm;  // aligned offset of the last beat in the ITCM
  logic [32:0] head_last_dtcm;
  logic        head_leaves;  // INCR burst whose last beat lies beyond the TCM end
  logic        head_wrap_len_ok;
  logic        head_bad;  // size, burst type or WRAP rule violated
  logic [ 1:0] head_resp;
  logic [31:0] head_wrap_mask;

  assign head_size_mask = 8'((9'd1 << head.size) - 9'd1);
  assign head_span = 16'(head.len) << head.size;
  assign head_in_itcm = ib_in_tcm(head.addr, Cfg.ItcmBase, Cfg.ItcmBytes);
  assign head_in_dtcm = ib_in_tcm(head.addr, Cfg.DtcmBase, Cfg.DtcmBytes);
  assign head_off_itcm = head.addr & ItcmOffMask & ~32'(head_size_mask);
  assign head_off_dtcm = head.addr & DtcmOffMask & ~32'(head_size_mask);
  assign head_last_itcm = {1'b0, head_off_itcm} + 33'(head_span);
  assign head_last_dtcm = {1'b0, head_off_dtcm} + 33'(head_span);
  assign head_leaves = (head.burst == AXI_BURST_INCR) &&
      (head_in_itcm ? (head_last_itcm >= ItcmEnd) : (head_last_dtcm >= DtcmEnd));
  assign head_wrap_len_ok = (head.len == 8'd1) || (head.len == 8'd3) || (head.len == 8'd7) ||
      (head.len == 8'd15);
  assign head_bad = (32'(head.size) > LaneW) || (head.burst == 2'b11) ||
      ((head.burst == AXI_BURST_WRAP) &&
       (!head_wrap_len_ok || ((head.addr[7:0] & head_size_mask) != 8'd0)));

  always_comb begin
    if ((!head_in_itcm && !head_in_dtcm) || head_leaves) begin
      head_resp = AXI_RESP_DECERR;
    end else if (head_bad) begin
      head_resp = AXI_RESP_SLVERR;
    end else begin
      head_resp = AXI_RESP_OKAY;
    end
  end

  always_comb begin
    unique case (head.burst)
      AXI_BURST_FIXED: head_wrap_mask = '0;
      AXI_BURST_WRAP:  head_wrap_mask = 32'(head_span) | 32'(head_size_mask);
      default:         head_wrap_mask = '1;
    endcase
  end

  // Exclusive access rules (AMBA AXI4, "Exclusive accesses"): at most 16 beats, a power of two
  // beats (so total bytes a power of two), at most 128 bytes in all, the address aligned to the
  // total. head_xspan is the total minus one when the beat count is a power of two.
  logic [15:0] head_xspan;
  logic        head_excl;
  assign head_xspan = head_span | 16'(head_size_mask);
  assign head_excl = head.lock && (head_resp == AXI_RESP_OKAY) && (head.len <= 8'd15) &&
      ((head.len & (head.len + 8'd1)) == 8'd0) && (head_xspan < 16'd128) &&
      ((head.addr[6:0] & head_xspan[6:0]) == 7'd0);

  // Attributes the TCM slave does not use.
  logic unused_ax;
  assign unused_ax = ^{head.cache, head.prot, head.qos};

  // ---------------------------------------------------------------------------------------------
  // Burst register
  // ---------------------------------------------------------------------------------------------
  logic           active_q;
  logic [   31:0] addr_q;
  logic [    7:0] remain_q;  // beats after the current one
  logic [    2:0] size_q;
  logic [   31:0] wrap_mask_q;
  logic [IdW-1:0] id_q;
  logic [    1:0] resp_q;
  logic           dtcm_q;
  logic           lock_q;
  logic           excl_q;
  logic [    1:0] xmask_q;
  logic           last;
  logic [    7:0] size_mask;
  logic [   31:0] addr_inc;  // aligned address plus one beat
  logic [   31:0] addr_next;

  assign last = (remain_q == 8'd0);
  assign load = head_valid && load_en_i && (!active_q || (beat_take_i && last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end else if (beat_take_i && last) begin
      active_q <= 1'b0;
    end
  end

  assign size_mask = 8'((9'd1 << size_q) - 9'd1);
  assign addr_inc  = (addr_q & ~32'(size_mask)) + 32'(size_mask) + 32'd1;
  assign addr_next = (addr_inc & wrap_mask_q) | (addr_q & ~wrap_mask_q);

  // Burst payload: datapath, loaded with the burst and advanced per beat.
  always_ff @(posedge clk_i) begin
    if (load) begin
      addr_q      <= head.addr;
      remain_q    <= head.len;
      size_q      <= head.size;
      wrap_mask_q <= head_wrap_mask;
      id_q        <= head.id;
      resp_q      <= head_resp;
      dtcm_q      <= !head_in_itcm;
      lock_q      <= head.lock;
      excl_q      <= head_excl;
      xmask_q     <= head_xspan[6:5];
    end else if (beat_take_i) begin
      addr_q   <= addr_next;
      remain_q <= remain_q - 8'd1;
    end
  end

  // Byte lanes: from the beat address to the end of its size-aligned container.
  logic [LaneW-1:0] lane_lo;
  logic [LaneW-1:0] lane_sm;
  always_comb begin
    lane_lo = addr_q[LaneW-1:0];
    lane_sm = size_mask[LaneW-1:0];
    for (int unsigned k = 0; k < BusBytes; k++) begin
      beat_lanes_o[k] = (LaneW'(k) >= lane_lo) && ((LaneW'(k) & ~lane_sm) == (lane_lo & ~lane_sm));
    end
  end

  assign load_o        = load;
  assign beat_valid_o  = active_q;
  assign beat_addr_o   = addr_q;
  assign beat_last_o   = last;
  assign beat_size_o   = size_q;
  assign burst_id_o    = id_q;
  assign burst_resp_o  = resp_q;
  assign burst_dtcm_o  = dtcm_q;
  assign burst_lock_o  = lock_q;
  assign burst_excl_o  = excl_q;
  assign burst_xmask_o = xmask_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  logic       ax_wait;  // address valid and not accepted
  logic [2:0] sva_ctrl;
  assign ax_wait  = ax_valid_i && !ax_ready_o;
  assign sva_ctrl = {ax_valid_i, load_en_i, beat_take_i};

  a_take_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take_i |-> active_q)
  else $error("ib_axi_burst: beat taken without an active burst");
  a_ax_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ax_wait |=> ax_valid_i && $stable(ax_i))
  else $error("ib_axi_burst: address channel changed before it was accepted");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sva_ctrl))
  else $error("ib_axi_burst: control input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_burst
