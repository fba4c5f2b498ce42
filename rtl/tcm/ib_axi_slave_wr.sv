// ib_axi_slave_wr: write path of the TCM slave port (AW, W, B).
// Function: bursts from the AW FIFO (ib_axi_burst) are paired with W beats from a spill register;
// each beat goes through a beat register (ib_axi_slave_beat), from which a beat of a TCM burst is
// presented as a TCM write (req_valid_o/req_o to the TCM selected by req_dtcm_o) until granted
// (gnt_i); beats of a DECERR/SLVERR burst are discarded at once. The TCM's write-error flag of
// each granted beat (cycle after the grant) is accumulated; after the last beat the B response
// is pushed into a four-entry FIFO. The grant reaches only the beat register's output side.
// Exclusive bursts: decided with the grant of the first beat, from the monitor (excl_ok_i, from
// registers) for the held beat; a burst that succeeds writes and answers EXOKAY, one that fails
// or breaks the exclusive rules writes nothing (its beats are discarded) and answers OKAY. The
// first beat waits while the core's data port requests a write into its TCM, or the drain one
// into its region, so no core write to it is granted in the exclusive write's grant cycle. Every granted write beat is
// reported to the monitor in its grant cycle (clr_*) and to the LSU one cycle later (dma_wr_*).
// Handshakes: AXI valid/ready; aw_ready_o, w_ready_o, b_valid_o and b_o are registered. At most
// four bursts are outstanding (loaded, B not yet accepted), so the B FIFO never overflows.
// Latency: one beat per cycle; a beat taken in t is presented from t+1; B from t+2 for a last
//   beat granted in t; dma_wr_valid_o in t+1 after the grant.
module ib_axi_slave_wr
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         aw_chan_t = ib_axi_slave_pkg::ax_chan_t,
    parameter  type         w_chan_t  = ib_axi_slave_pkg::w_chan_t,
    parameter  type         b_chan_t  = ib_axi_slave_pkg::b_chan_t,
    parameter  type         tcm_req_t = ib_tcm_req_t,
    localparam int unsigned IdW       = Cfg.AxiIdWidth,
    localparam int unsigned DataW     = Cfg.AxiDataWidth,
    localparam int unsigned BusBytes  = DataW / 8
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // AXI4 write address, data and response
    input logic aw_valid_i,  // write address valid
    input aw_chan_t aw_i,  // write address payload
    output logic aw_ready_o,  // write address accepted
    input logic w_valid_i,  // write data valid
    input w_chan_t w_i,  // write data payload
    output logic w_ready_o,  // write data accepted
    output logic b_valid_o,  // write response valid
    output b_chan_t b_o,  // write response payload
    input logic b_ready_i,  // write response accepted
    // TCM write beat (to the port sharing)
    output logic req_valid_o,  // a TCM write beat is presented
    output logic req_dtcm_o,  // its target: DTCM (1) or ITCM (0)
    output tcm_req_t req_o,  // the write
    input logic gnt_i,  // the beat is granted in this cycle
    // TCM write-error flags (cycle after a granted AXI write)
    input logic itcm_wr_err_i,  // ITCM merge found an uncorrectable half
    input logic dtcm_wr_err_i,  // DTCM merge found an uncorrectable half
    // Exclusive monitor
    output logic [IdW-1:0] excl_id_o,  // ID of the held beat's burst
    output logic [31:5] excl_addr_o,  // first granule of its region (held first beat)
    output logic [1:0] excl_xmask_o,  // size class of its region
    input logic excl_ok_i,  // the ID's monitor holds the region
    output logic excl_win_o,  // the first beat of an exclusive write is granted (EXOKAY)
    output logic clr_valid_o,  // a TCM write beat is granted
    output logic [31:5] clr_addr_o,  // its granule
    // Core writes requested in this cycle (index 0 ITCM, 1 DTCM): the data port's write flag and
    // the store-buffer drain's request with its granule (all from the LSU's registers)
    input logic [1:0] core_wr_req_i,
    input logic [1:0] drain_req_i,
    input logic [31:5] drain_gran_i,
    // Write notification (reservation clear)
    output logic dma_wr_valid_o,  // a write beat reached a TCM word (cycle after grant)
    output ib_dma_wr_t dma_wr_o  // its word address
);

  // Elaboration checks of the fields used.
  if (Cfg.AxiDataWidth != 32 && Cfg.AxiDataWidth != 64) begin : g_dw_err
    $error("ib_axi_slave_wr: AxiDataWidth %0d must be 32 or 64", Cfg.AxiDataWidth);
  end
  if (Cfg.AxiIdWidth < 1) begin : g_idw_err
    $error("ib_axi_slave_wr: AxiIdWidth must be at least 1");
  end

  localparam int unsigned BDepth = 4;  // B FIFO entries = outstanding bursts
  localparam int unsigned CntW = $clog2(BDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Bursts and data
  // ---------------------------------------------------------------------------------------------
  logic                   burst_load;
  logic                   beat_active;
  logic    [        31:0] beat_addr;
  logic                   beat_last;
  logic    [BusBytes-1:0] beat_lanes;
  logic    [         2:0] beat_size;
  logic    [     IdW-1:0] burst_id;
  logic    [         1:0] burst_resp;
  logic                   burst_dtcm;
  logic                   burst_lock;
  logic                   burst_excl;
  logic    [         1:0] burst_xmask;
  logic                   beat_take;
  logic    [    CntW-1:0] b_out_q;  // bursts loaded whose B was not yet accepted
  logic                   w_valid;
  w_chan_t                w_beat;

  ib_axi_burst #(
      .Cfg      (Cfg),
      .ax_chan_t(aw_chan_t)
  ) u_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ax_valid_i   (aw_valid_i),
      .ax_i         (aw_i),
      .ax_ready_o   (aw_ready_o),
      .load_en_i    (b_out_q < CntW'(BDepth)),
      .load_o       (burst_load),
      .beat_valid_o (beat_active),
      .beat_addr_o  (beat_addr),
      .beat_last_o  (beat_last),
      .beat_lanes_o (beat_lanes),
      .beat_size_o  (beat_size),
      .burst_id_o   (burst_id),
      .burst_resp_o (burst_resp),
      .burst_dtcm_o (burst_dtcm),
      .burst_lock_o (burst_lock),
      .burst_excl_o (burst_excl),
      .burst_xmask_o(burst_xmask),
      .beat_take_i  (beat_take)
  );

  ib_spill_reg #(
      .T(w_chan_t)
  ) u_w_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_valid_i),
      .in_ready_o (w_ready_o),
      .in_data_i  (w_i),
      .out_valid_o(w_valid),
      .out_ready_i(beat_take),
      .out_data_o (w_beat)
  );

  // Writes use the strobes and lanes; the size and the byte offset are not needed.
  logic unused_beat;
  assign unused_beat = ^{beat_size, beat_addr[1:0]};

  // ---------------------------------------------------------------------------------------------
  // Write beat
  // ---------------------------------------------------------------------------------------------
  logic                beat_valid;  // burst and data present
  logic                beat_in_ready;  // the beat register has room (registered)
  logic                beat_tcm;  // the burst accesses a TCM
  logic [BusBytes-1:0] strb;  // strobes within the beat's lanes

  // Exclusive bursts: one breaking the rules writes nothing (its beats are discarded at once);
  // a legal one is decided at the output of the beat register (below).
  logic                first_q;  // the beat taken next is the first of its burst
  logic                nowrite;  // an exclusive burst that breaks the rules

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (beat_take) begin
      first_q <= beat_last;
    end
  end

  assign nowrite    = burst_lock && !burst_excl;
  assign beat_valid = beat_active && w_valid;
  assign beat_tcm   = (burst_resp == AXI_RESP_OKAY) && !nowrite;
  assign beat_take  = beat_valid && beat_in_ready;
  assign strb       = w_beat.strb & beat_lanes;

  logic [IbTcmBeW-1:0] tcm_be;  // strobes placed on the 64-bit TCM word
  logic [  IbTcmW-1:0] tcm_wdata;

  if (DataW == 64) begin : g_bus64
    assign tcm_be    = strb;
    assign tcm_wdata = w_beat.data;
    logic unused_half;
    assign unused_half = beat_addr[2];
  end else begin : g_bus32
    assign tcm_be    = beat_addr[2] ? {strb, 4'b0000} : {4'b0000, strb};
    assign tcm_wdata = {w_beat.data, w_beat.data};
  end

  // ---------------------------------------------------------------------------------------------
  // Beat register (ib_axi_slave_beat): the TCM grant reaches only its output side.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:3]         addr;   // 64-bit TCM word
    logic [IbTcmBeW-1:0] be;     // strobes on the word
    logic [IbTcmW-1:0]   wdata;  // data on the word
    logic                last;   // last beat of the burst
    logic                dtcm;   // the TCM is the DTCM
    logic [IdW-1:0]      id;     // burst ID
    logic [1:0]          resp;   // burst response code
    logic                excl;   // beat of a legal exclusive burst
    logic                first;  // first beat of its burst
    logic [1:0]          xmask;  // size class of the exclusive region
  } wr_beat_t;

  wr_beat_t beat_in;
  wr_beat_t beat_q;
  logic     beat_q_tcm;  // the held beat's burst accesses a TCM
  logic     beat_issue;  // the held beat is granted or discarded in this cycle

  always_comb begin
    beat_in       = '0;
    beat_in.addr  = beat_addr[31:3];
    beat_in.be    = tcm_be;
    beat_in.wdata = tcm_wdata;
    beat_in.last  = beat_last;
    beat_in.dtcm  = burst_dtcm;
    beat_in.id    = burst_id;
    beat_in.resp  = burst_resp;
    beat_in.excl  = burst_excl && beat_tcm;
    beat_in.first = first_q;
    beat_in.xmask = burst_xmask;
  end

  // Exclusive decision at the output of the beat register, with the first beat's grant: the
  // monitor check (registers: the monitors and the core writes granted in the last cycle) is
  // made for the held beat in every cycle it waits, so a write granted to the region before
  // the grant cycle fails the burst. The first beat is not presented while the core's data port
  // requests a write into its TCM (its address comes late from the LSU's address adder, so only
  // its registered write flag is used), or while the drain requests a write into its region
  // (the check cannot see a core write granted in the same cycle on the other bank): that core
  // write is then granted first and seen in the next cycles. The later beats follow the first
  // beat's result (exok_q).
  logic beat_q_valid;  // a beat is held
  logic ex_first;  // the held beat is the first of a legal exclusive burst
  logic ex_wait;  // ... and waits for a core write request of its TCM
  logic ex_skip;  // the held beat of an exclusive burst is discarded (the burst fails)
  logic exok_q;  // the current exclusive burst succeeded (after its first beat's issue)
  logic ex_issue_ok;  // the held beat belongs to a succeeding exclusive burst (at its issue)

  assign ex_first = beat_q_valid && beat_q.excl && beat_q.first;
  logic ex_drain;  // the drain requests a write into the held beat's region and TCM

  assign ex_drain = drain_req_i[beat_q.dtcm] && (beat_q.addr[31:7] == drain_gran_i[31:7]) &&
                    (((beat_q.addr[6:5] ^ drain_gran_i[6:5]) & ~beat_q.xmask) == 2'b00);
  assign ex_wait = ex_first && (core_wr_req_i[beat_q.dtcm] || ex_drain);
  assign ex_skip = beat_q_valid && beat_q.excl && (beat_q.first ? !excl_ok_i : !exok_q);
  assign ex_issue_ok = beat_q.excl && (beat_q.first ? gnt_i : exok_q);
  assign excl_id_o = beat_q.id;
  assign excl_addr_o = beat_q.addr[31:5];
  assign excl_xmask_o = beat_q.xmask;
  assign excl_win_o = ex_first && gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exok_q <= 1'b0;
    end else if (beat_issue && beat_q.excl && beat_q.first) begin
      exok_q <= gnt_i;
    end
  end

  ib_axi_slave_beat #(
      .T(wr_beat_t)
  ) u_beat_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid),
      .in_tcm_i   (beat_tcm),
      .in_data_i  (beat_in),
      .in_ready_o (beat_in_ready),
      .req_valid_o(req_valid_o),
      .out_wait_i (ex_wait),
      .out_skip_i (ex_skip),
      .gnt_i      (gnt_i),
      .issue_o    (beat_issue),
      .out_valid_o(beat_q_valid),
      .out_tcm_o  (beat_q_tcm),
      .out_data_o (beat_q)
  );

  always_comb begin
    req_o       = '0;
    req_o.addr  = {beat_q.addr, 3'b000};
    req_o.we    = 1'b1;
    req_o.be    = beat_q.be;
    req_o.wdata = beat_q.wdata;
    req_o.lock  = 1'b0;
  end

  assign req_dtcm_o  = beat_q.dtcm;
  assign clr_valid_o = gnt_i;
  assign clr_addr_o  = beat_q.addr[31:5];

  // ---------------------------------------------------------------------------------------------
  // Beat information for the cycle after it was issued
  // ---------------------------------------------------------------------------------------------
  logic               meta_valid_q;
  logic               meta_last_q;
  logic               meta_tcm_q;
  logic               meta_dtcm_q;
  logic    [ IdW-1:0] meta_id_q;
  logic    [     1:0] meta_resp_q;
  logic               meta_exok_q;
  logic    [    31:3] meta_addr_q;
  logic               acc_err_q;  // a beat of the current burst found an uncorrectable half
  logic               wr_err;
  logic               b_push;
  b_chan_t            b_entry;
  logic               b_push_ready;
  logic               b_pop;
  logic    [CntW-1:0] unused_b_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
    end else begin
      meta_valid_q <= beat_issue;
    end
  end

  // The beat information is taken from the held beat in every cycle (the late grant reaches only
  // meta_valid_q and the exclusive result); it is read in the cycle after the beat's issue.
  always_ff @(posedge clk_i) begin
    if (beat_q_valid) begin
      meta_last_q <= beat_q.last;
      meta_tcm_q  <= beat_q_tcm && !ex_skip;
      meta_dtcm_q <= beat_q.dtcm;
      meta_id_q   <= beat_q.id;
      meta_resp_q <= beat_q.resp;
      meta_exok_q <= ex_issue_ok;
      meta_addr_q <= beat_q.addr;
    end
  end

  assign wr_err = meta_valid_q && meta_tcm_q && (meta_dtcm_q ? dtcm_wr_err_i : itcm_wr_err_i);
  assign b_push = meta_valid_q && meta_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_err_q <= 1'b0;
    end else if (b_push) begin
      acc_err_q <= 1'b0;
    end else if (wr_err) begin
      acc_err_q <= 1'b1;
    end
  end

  always_comb begin
    b_entry    = '0;
    b_entry.id = meta_id_q;
    if (meta_resp_q != AXI_RESP_OKAY) begin
      b_entry.resp = meta_resp_q;
    end else if (acc_err_q || wr_err) begin
      b_entry.resp = AXI_RESP_SLVERR;
    end else begin
      b_entry.resp = meta_exok_q ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
    end
  end

  ib_fifo #(
      .Depth      (BDepth),
      .T          (b_chan_t),
      .FallThrough(1'b0)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_push),
      .push_ready_o(b_push_ready),
      .push_data_i (b_entry),
      .pop_valid_o (b_valid_o),
      .pop_ready_i (b_ready_i),
      .pop_data_o  (b_o),
      .count_o     (unused_b_count)
  );

  assign b_pop = b_valid_o && b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_out_q <= '0;
    end else if (burst_load && !b_pop) begin
      b_out_q <= b_out_q + CntW'(1);
    end else if (b_pop && !burst_load) begin
      b_out_q <= b_out_q - CntW'(1);
    end
  end

  assign dma_wr_valid_o = meta_valid_q && meta_tcm_q;
  assign dma_wr_o.addr  = {meta_addr_q, 3'b000};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  logic       w_wait;  // W valid and not accepted
  logic       b_wait;  // B valid and not accepted
  logic [3:0] sva_ctrl;
  assign w_wait   = w_valid_i && !w_ready_o;
  assign b_wait   = b_valid_o && !b_ready_i;
  assign sva_ctrl = {aw_valid_i, w_valid_i, b_ready_i, gnt_i};

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_wait |=> w_valid_i && $stable(w_i))
  else $error("ib_axi_slave_wr: W changed before it was accepted");
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> (w_beat.last == beat_last))
  else $error("ib_axi_slave_wr: WLAST not on the last beat of the burst");
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_wait |=> b_valid_o && $stable(b_o))
  else $error("ib_axi_slave_wr: B changed before it was accepted");
  a_b_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_push |-> b_push_ready)
  else $error("ib_axi_slave_wr: B FIFO full on push");
  a_b_has_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o |-> (b_out_q != '0))
  else $error("ib_axi_slave_wr: B without an outstanding burst");
  a_b_out_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_out_q <= CntW'(BDepth))
  else $error("ib_axi_slave_wr: outstanding burst count out of range");
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_valid_o)
  else $error("ib_axi_slave_wr: grant without a write beat");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sva_ctrl))
  else $error("ib_axi_slave_wr: control input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_slave_wr
