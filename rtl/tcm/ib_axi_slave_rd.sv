// ib_axi_slave_rd: read path of the TCM slave port (AR, R).
// Function: bursts from the AR FIFO (ib_axi_burst) issue one beat per cycle into a beat
// register (ib_axi_slave_beat): a TCM beat is presented from there as a TCM read (req_valid_o/
// req_o to the TCM selected by req_dtcm_o) until granted (gnt_i); a DECERR/SLVERR beat leaves at
// once. The grant reaches only the beat register's output side. In the cycle after a beat leaves,
// its
// R entry is formed (TCM data and SLVERR from the uncorrectable flags of the halves holding the
// beat's bytes, or the error code with zero data) and pushed into a four-entry R FIFO.
// A legal exclusive burst sets its ID's exclusive monitor (set_*, the cycle after the burst is
// loaded, before its first beat can be granted) and answers EXOKAY on every beat without an
// error; an exclusive burst breaking the rules is an ordinary read (OKAY, no monitor set).
// Handshakes: AXI valid/ready; ar_ready_o, r_valid_o and r_o are registered. At most four beats
// are outstanding (taken, R not yet accepted), so the R FIFO always has room for the TCM
// response, which cannot be back-pressured.
// Latency: one beat per cycle; a beat taken in t is presented from t+1; R from t+2 for a beat
//   issued (granted) in t.
module ib_axi_slave_rd
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         ar_chan_t = ib_axi_slave_pkg::ax_chan_t,
    parameter  type         r_chan_t  = ib_axi_slave_pkg::r_chan_t,
    parameter  type         tcm_req_t = ib_tcm_req_t,
    parameter  type         mem_rsp_t = ib_mem_rsp_t,
    localparam int unsigned IdW       = Cfg.AxiIdWidth,
    localparam int unsigned DataW     = Cfg.AxiDataWidth,
    localparam int unsigned BusBytes  = DataW / 8
) (
    // Clock and reset
    input  logic               clk_i,             // clock
    input  logic               rst_ni,            // asynchronous reset, active low
    // AXI4 read address and data
    input  logic               ar_valid_i,        // read address valid
    input  ar_chan_t           ar_i,              // read address payload
    output logic               ar_ready_o,        // read address accepted
    output logic               r_valid_o,         // read data valid
    output r_chan_t            r_o,               // read data payload
    input  logic               r_ready_i,         // read data accepted
    // TCM read beat (to the port sharing)
    output logic               req_valid_o,       // a TCM read beat is presented
    output logic               req_dtcm_o,        // its target: DTCM (1) or ITCM (0)
    output tcm_req_t           req_o,             // the read
    input  logic               gnt_i,             // the beat is granted in this cycle
    // TCM read responses (cycle after a granted read)
    input  logic               itcm_rsp_valid_i,  // ITCM response valid
    input  mem_rsp_t           itcm_rsp_i,        // ITCM response
    input  logic               dtcm_rsp_valid_i,  // DTCM response valid
    input  mem_rsp_t           dtcm_rsp_i,        // DTCM response
    // Exclusive monitor set (from registers)
    output logic               set_valid_o,       // set the monitor of set_id_o
    output logic     [IdW-1:0] set_id_o,          // AXI ID
    output logic     [   31:5] set_addr_o,        // first granule of the region
    output logic     [    1:0] set_xmask_o        // size class of the region
);

  // Elaboration checks of the fields used.
  if (Cfg.AxiDataWidth != 32 && Cfg.AxiDataWidth != 64) begin : g_dw_err
    $error("ib_axi_slave_rd: AxiDataWidth %0d must be 32 or 64", Cfg.AxiDataWidth);
  end
  if (Cfg.AxiIdWidth < 1) begin : g_idw_err
    $error("ib_axi_slave_rd: AxiIdWidth must be at least 1");
  end

  localparam int unsigned RDepth = 4;  // R FIFO entries = outstanding beats
  localparam int unsigned CntW = $clog2(RDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Bursts
  // ---------------------------------------------------------------------------------------------
  logic                beat_active;
  logic [        31:0] beat_addr;
  logic                beat_last;
  logic [BusBytes-1:0] beat_lanes;
  logic [         2:0] beat_size;
  logic [     IdW-1:0] burst_id;
  logic [         1:0] burst_resp;
  logic                burst_dtcm;
  logic                burst_excl;
  logic [         1:0] burst_xmask;
  logic                unused_lock;
  logic                beat_take;
  logic [    CntW-1:0] r_out_q;  // beats taken whose R was not yet accepted
  logic                burst_load;
  logic                loaded_q;  // a burst was loaded in the last cycle

  ib_axi_burst #(
      .Cfg      (Cfg),
      .ax_chan_t(ar_chan_t)
  ) u_burst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ax_valid_i   (ar_valid_i),
      .ax_i         (ar_i),
      .ax_ready_o   (ar_ready_o),
      .load_en_i    (1'b1),
      .load_o       (burst_load),
      .beat_valid_o (beat_active),
      .beat_addr_o  (beat_addr),
      .beat_last_o  (beat_last),
      .beat_lanes_o (beat_lanes),
      .beat_size_o  (beat_size),
      .burst_id_o   (burst_id),
      .burst_resp_o (burst_resp),
      .burst_dtcm_o (burst_dtcm),
      .burst_lock_o (unused_lock),
      .burst_excl_o (burst_excl),
      .burst_xmask_o(burst_xmask),
      .beat_take_i  (beat_take)
  );

  // Exclusive monitor set: in the cycle after the load the burst register holds the start
  // address; the first beat is granted one cycle later at the earliest, so a write granted from
  // then on clears the monitor after this set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= burst_load;
    end
  end

  assign set_valid_o = loaded_q && burst_excl;
  assign set_id_o    = burst_id;
  assign set_addr_o  = beat_addr[31:5];
  assign set_xmask_o = burst_xmask;

  // Reads return whole words; the lanes only matter for writes.
  logic unused_lanes;
  assign unused_lanes = ^{beat_lanes, beat_addr[1:0]};

  // ---------------------------------------------------------------------------------------------
  // Read beat
  // ---------------------------------------------------------------------------------------------
  logic       beat_valid;  // burst active and room for its response
  logic       beat_in_ready;  // the beat register has room (registered)
  logic       beat_tcm;  // the burst accesses a TCM
  logic [1:0] beat_halves;  // halves of the TCM word that hold bytes of the beat

  assign beat_valid = beat_active && (r_out_q < CntW'(RDepth));
  assign beat_tcm   = (burst_resp == AXI_RESP_OKAY);
  assign beat_take  = beat_valid && beat_in_ready;

  if (DataW == 64) begin : g_halves64
    assign beat_halves = {beat_addr[2] || (beat_size == 3'd3), !beat_addr[2]};
  end else begin : g_halves32
    assign beat_halves = {beat_addr[2], !beat_addr[2]};
    logic unused_size;
    assign unused_size = ^beat_size;
  end

  // ---------------------------------------------------------------------------------------------
  // Beat register (ib_axi_slave_beat): the TCM grant reaches only its output side.
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:3]    addr;    // 64-bit TCM word
    logic           last;    // last beat of the burst
    logic           dtcm;    // the TCM is the DTCM
    logic [IdW-1:0] id;      // burst ID
    logic [1:0]     resp;    // burst response code
    logic [1:0]     halves;  // halves of the TCM word that hold bytes of the beat
    logic           hi;      // 32-bit bus: the beat is in the upper half
    logic           exok;    // legal exclusive burst (EXOKAY)
  } rd_beat_t;

  rd_beat_t beat_in;
  rd_beat_t beat_q;
  logic     beat_q_tcm;  // the held beat's burst accesses a TCM
  logic     beat_issue;  // the held beat is granted or answered with its code in this cycle

  always_comb begin
    beat_in        = '0;
    beat_in.addr   = beat_addr[31:3];
    beat_in.last   = beat_last;
    beat_in.dtcm   = burst_dtcm;
    beat_in.id     = burst_id;
    beat_in.resp   = burst_resp;
    beat_in.halves = beat_halves;
    beat_in.hi     = beat_addr[2];
    beat_in.exok   = burst_excl;
  end

  logic beat_held;  // a beat is held (its information goes to the meta registers)

  ib_axi_slave_beat #(
      .T(rd_beat_t)
  ) u_beat_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid),
      .in_tcm_i   (beat_tcm),
      .in_data_i  (beat_in),
      .in_ready_o (beat_in_ready),
      .req_valid_o(req_valid_o),
      .out_wait_i (1'b0),
      .out_skip_i (1'b0),
      .gnt_i      (gnt_i),
      .issue_o    (beat_issue),
      .out_valid_o(beat_held),
      .out_tcm_o  (beat_q_tcm),
      .out_data_o (beat_q)
  );

  always_comb begin
    req_o      = '0;
    req_o.addr = {beat_q.addr, 3'b000};
    req_o.we   = 1'b0;
    req_o.lock = 1'b0;
  end

  assign req_dtcm_o = beat_q.dtcm;

  // ---------------------------------------------------------------------------------------------
  // Response in the cycle after the beat was taken
  // ---------------------------------------------------------------------------------------------
  logic                 meta_valid_q;
  logic                 meta_last_q;
  logic                 meta_tcm_q;
  logic                 meta_dtcm_q;
  logic     [  IdW-1:0] meta_id_q;
  logic     [      1:0] meta_resp_q;
  logic     [      1:0] meta_halves_q;
  logic                 meta_hi_q;  // 32-bit bus: the beat is in the upper half
  logic                 meta_exok_q;  // legal exclusive burst
  mem_rsp_t             tcm_rsp;
  logic                 tcm_rsp_valid;
  logic     [DataW-1:0] r_data;
  r_chan_t              r_entry;
  logic                 r_push_ready;
  logic                 r_pop;
  logic     [ CntW-1:0] unused_r_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
    end else begin
      meta_valid_q <= beat_issue;
    end
  end

  // The beat information is taken from the held beat in every cycle (the late grant reaches only
  // meta_valid_q); it is read in the cycle after the beat's issue.
  always_ff @(posedge clk_i) begin
    if (beat_held) begin
      meta_last_q   <= beat_q.last;
      meta_tcm_q    <= beat_q_tcm;
      meta_dtcm_q   <= beat_q.dtcm;
      meta_id_q     <= beat_q.id;
      meta_resp_q   <= beat_q.resp;
      meta_halves_q <= beat_q.halves;
      meta_hi_q     <= beat_q.hi;
      meta_exok_q   <= beat_q.exok;
    end
  end

  assign tcm_rsp       = meta_dtcm_q ? dtcm_rsp_i : itcm_rsp_i;
  assign tcm_rsp_valid = meta_dtcm_q ? dtcm_rsp_valid_i : itcm_rsp_valid_i;

  if (DataW == 64) begin : g_data64
    assign r_data = tcm_rsp.rdata;
    logic unused_hi;
    assign unused_hi = meta_hi_q;
  end else begin : g_data32
    assign r_data = meta_hi_q ? tcm_rsp.rdata[63:32] : tcm_rsp.rdata[31:0];
  end

  always_comb begin
    r_entry      = '0;
    r_entry.id   = meta_id_q;
    r_entry.last = meta_last_q;
    if (!meta_tcm_q) begin
      r_entry.resp = meta_resp_q;
      r_entry.data = '0;
    end else begin
      if (|(tcm_rsp.uncorr & meta_halves_q)) begin
        r_entry.resp = AXI_RESP_SLVERR;
      end else begin
        r_entry.resp = meta_exok_q ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
      end
      r_entry.data = r_data;
    end
  end

  logic unused_rsp;
  assign unused_rsp = ^{tcm_rsp.corr, tcm_rsp.err};

  ib_fifo #(
      .Depth      (RDepth),
      .T          (r_chan_t),
      .FallThrough(1'b0)
  ) u_r_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(meta_valid_q),
      .push_ready_o(r_push_ready),
      .push_data_i (r_entry),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (r_o),
      .count_o     (unused_r_count)
  );

  assign r_pop = r_valid_o && r_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_out_q <= '0;
    end else if (beat_take && !r_pop) begin
      r_out_q <= r_out_q + CntW'(1);
    end else if (r_pop && !beat_take) begin
      r_out_q <= r_out_q - CntW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  logic       r_wait;  // R valid and not accepted
  logic [2:0] sva_ctrl;
  assign r_wait   = r_valid_o && !r_ready_i;
  assign sva_ctrl = {ar_valid_i, r_ready_i, gnt_i};

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_wait |=> r_valid_o && $stable(r_o))
  else $error("ib_axi_slave_rd: R changed before it was accepted");
  a_r_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_valid_q |-> r_push_ready)
  else $error("ib_axi_slave_rd: R FIFO full on push");
  a_r_has_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_o |-> (r_out_q != '0))
  else $error("ib_axi_slave_rd: R without an outstanding beat");
  a_tcm_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_q && meta_tcm_q |-> tcm_rsp_valid)
  else $error("ib_axi_slave_rd: TCM read response missing in the cycle after the grant");
  a_tcm_rsp_only_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   itcm_rsp_valid_i || dtcm_rsp_valid_i |-> meta_valid_q && meta_tcm_q)
  else $error("ib_axi_slave_rd: TCM read response without a read beat");
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_valid_o)
  else $error("ib_axi_slave_rd: grant without a read beat");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sva_ctrl))
  else $error("ib_axi_slave_rd: control input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_slave_rd
