// ib_l2_axi: AXI4 master of the L2 (doc/l2.rst).
// Function: AR from the MSHRs (line reads, WRAP, critical word first) and the two cores'
//   NoSnoop queues (a read at the head of a core's queue), round-robin; AW from the write-back
//   buffer (INCR line writes) and the NoSnoop queues (a write at the head), round-robin; W beats
//   of one transaction at a time in AW order; R and B routed by ID (MSHR, buffer entry, core),
//   R beats of different IDs in any order. A core's NoSnoop queue is taken in order, one read
//   and one write outstanding per core, both on the core's ID (L2AxiIdNs + c), ARLOCK/AWLOCK
//   for the exclusive forms; an exclusive write waits until the core's read has completed
//   (AMBA AXI4: the write part of an exclusive access starts after its read part). Their
//   answers (data beats, write completions) go to the core's response channel with the L1's ID.
//   Per-ID progress timeouts with quarantine (ib_axi_id_timeout, reads and writes): an expired
//   line read completes its MSHR in error, an expired write-back frees its entry once its W
//   beats are out, an expired NoSnoop access completes to its core with SLVERR (the missing
//   read beats are made up); the late answer of a quarantined ID is dropped.
// Latency: AR, AW and W registered (valid the cycle after the grant); R and B are taken in the
//   cycle they arrive (an R beat of a NoSnoop read waits for its core's response channel).
// Events: a read bus error, a write bus error, and the timeouts of reads and of writes (one
//   expired ID per cycle each from a pending vector), registered.
// Structure: ib_l2_axi_ns per core (its NoSnoop read and write and their answers).
`include "ib_axi_typedef.svh"

module ib_l2_axi
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  ib_err_src_e ErrSrc    = ESRC_AXI_D,
    parameter  type         aw_chan_t = `IB_AXI_AX_T(L2AxiIdW),
    parameter  type         w_chan_t  = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter  type         b_chan_t  = `IB_AXI_B_T(L2AxiIdW),
    parameter  type         ar_chan_t = `IB_AXI_AX_T(L2AxiIdW),
    parameter  type         r_chan_t  = `IB_AXI_R_T(L2AxiIdW, Cfg.AxiDataWidth),
    localparam int unsigned M         = Cfg.L2Mshrs,
    localparam int unsigned W         = L2WbbEntries,
    localparam int unsigned NC        = L2Cores,
    localparam int unsigned Dw        = Cfg.AxiDataWidth
) (
    // Clock and reset
    input  logic                                clk_i,            // clock
    input  logic                                rst_ni,           // asynchronous reset
    // AXI4 master
    output logic                                aw_valid_o,
    output aw_chan_t                            aw_o,
    input  logic                                aw_ready_i,
    output logic                                w_valid_o,
    output w_chan_t                             w_o,
    input  logic                                w_ready_i,
    input  logic                                b_valid_i,
    input  b_chan_t                             b_i,
    output logic                                b_ready_o,
    output logic                                ar_valid_o,
    output ar_chan_t                            ar_o,
    input  logic                                ar_ready_i,
    input  logic                                r_valid_i,
    input  r_chan_t                             r_i,
    output logic                                r_ready_o,
    // MSHRs
    input  logic          [ M-1:0]              mshr_req_i,       // AR wanted
    input  logic          [ M-1:0][       31:0] mshr_addr_i,
    output logic          [ M-1:0]              mshr_gnt_o,
    output logic          [ M-1:0]              mshr_quar_o,      // ID quarantined
    output logic          [ M-1:0]              mshr_r_valid_o,   // R beat for MSHR m
    output logic          [  63:0]              r_data_o,
    output logic                                r_err_o,
    output logic                                r_last_o,
    output logic          [ M-1:0]              mshr_exp_o,       // read expired
    // Write-back buffer
    input  logic          [ W-1:0]              wbb_req_i,        // AW wanted
    input  logic          [ W-1:0][       31:5] wbb_line_i,
    input  logic          [ W-1:0][L2LineW-1:0] wbb_data_i,
    output logic          [ W-1:0]              wbb_gnt_o,
    output logic          [ W-1:0]              wbb_done_o,       // write finished
    // NoSnoop queues of the cores, and their answers
    input  logic          [NC-1:0]              ns_valid_i,
    input  l2_nsreq_t     [NC-1:0]              ns_i,
    output logic          [NC-1:0]              ns_ready_o,
    input  logic          [NC-1:0]              nsw_valid_i,
    input  l2_nsw_t       [NC-1:0]              nsw_i,
    output logic          [NC-1:0]              nsw_ready_o,
    output logic          [NC-1:0]              ns_rsp_valid_o,
    output l2_beat_t      [NC-1:0]              ns_rsp_o,
    input  logic          [NC-1:0]              ns_rsp_ready_i,
    // Timeouts and injection
    input  logic          [  31:0]              timeout_limit_i,
    input  logic                                force_i,          // next transaction expires
    // Error events (bus error read, write; timeout read, write) and counters
    output logic          [   3:0]              err_valid_o,
    output ib_err_event_t [   3:0]              err_o,
    output logic                                perf_ar_o,
    output logic                                perf_aw_o
);

  localparam int unsigned Beats = L2LineBytes / (Dw / 8);
  localparam int unsigned NIds = 2 ** L2AxiIdW;
  localparam int unsigned Ids = L2AxiIdsUsed;
  localparam logic [2:0] SizeBeat = 3'($clog2(Dw / 8));
  localparam int unsigned NR = M + NC;  // AR requesters: MSHRs, then the cores
  localparam int unsigned NW = W + NC;  // AW requesters: buffer entries, then the cores

  if (M < 1 || M > 8) begin : g_chk_m
    $error("ib_l2_axi: L2Mshrs must be 1 to 8");
  end
  if (Dw != 32 && Dw != 64) begin : g_chk_dw
    $error("ib_l2_axi: AxiDataWidth must be 32 or 64");
  end

  // ---------------------------------------------------------------------------------------------
  // Timeouts
  // ---------------------------------------------------------------------------------------------
  logic [    NIds-1:0] rd_exp;
  logic [    NIds-1:0] rd_quar;
  logic [    NIds-1:0] wr_exp;
  logic [    NIds-1:0] wr_quar;
  logic                ar_hs;
  logic                aw_hs;
  logic                w_hs;
  logic                r_hs;
  logic                b_hs;
  logic                force_armed_q;
  logic                force_now;
  logic [L2AxiIdW-1:0] w_id_q;  // ID of the transaction in the W register

  assign ar_hs     = ar_valid_o && ar_ready_i;
  assign aw_hs     = aw_valid_o && aw_ready_i;
  assign w_hs      = w_valid_o && w_ready_i;
  assign r_hs      = r_valid_i && r_ready_o;
  assign b_hs      = b_valid_i && b_ready_o;
  assign force_now = force_i || force_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) force_armed_q <= 1'b0;
    else if (force_now && (ar_hs || aw_hs)) force_armed_q <= 1'b0;
    else if (force_i) force_armed_q <= 1'b1;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ib_axi_id_timeout #(
      .Cfg    (Cfg),
      .IdW    (L2AxiIdW),
      .IdsUsed(Ids)
  ) u_rd_timeout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (ar_hs),
      .start_id_i      (ar_o.id),
      .progress_valid_i(r_hs && !r_i.last),
      .progress_id_i   (r_i.id),
      .done_valid_i    (r_hs && r_i.last),
      .done_id_i       (r_i.id),
      .limit_i         (timeout_limit_i),
      .force_i         (force_now && ar_hs),
      .expire_o        (rd_exp),
      .quarantine_o    (rd_quar),
      .busy_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  ib_axi_id_timeout #(
      .Cfg    (Cfg),
      .IdW    (L2AxiIdW),
      .IdsUsed(Ids)
  ) u_wr_timeout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (aw_hs),
      .start_id_i      (aw_o.id),
      .progress_valid_i(w_hs),
      .progress_id_i   (w_id_q),
      .done_valid_i    (b_hs),
      .done_id_i       (b_i.id),
      .limit_i         (timeout_limit_i),
      .force_i         (force_now && aw_hs && !ar_hs),
      .expire_o        (wr_exp),
      .quarantine_o    (wr_quar),
      .busy_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar m = 0; m < M; m++) begin : g_mshr_id
    assign mshr_quar_o[m] = rd_quar[32'(L2AxiIdMshr)+m];
    assign mshr_exp_o[m]  = rd_exp[32'(L2AxiIdMshr)+m];
  end

  // ---------------------------------------------------------------------------------------------
  // NoSnoop state per core: one read and one write outstanding
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0] nsr_out;  // the core's read is outstanding (answer not fully delivered)
  logic [NC-1:0] nsw_out;  // the core's write is outstanding (completion not delivered)

  // One AXI ID per core for its NoSnoop reads and writes.
  function automatic logic [L2AxiIdW-1:0] ns_id(logic c);
    return L2AxiIdNs + L2AxiIdW'(c);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // AR: round-robin over the MSHRs and the cores' NoSnoop reads
  // ---------------------------------------------------------------------------------------------
  logic     [NR-1:0] ar_req;
  logic     [NR-1:0] ar_gnt;
  logic              ar_load;
  logic              ar_valid_q;
  ar_chan_t          ar_q;
  ar_chan_t          ar_d;

  always_comb begin
    ar_req[M-1:0] = mshr_req_i;
    for (int unsigned c = 0; c < NC; c++) begin
      ar_req[M+c] = ns_valid_i[c] && !ns_i[c].write && !nsr_out[c] && !rd_quar[ns_id(1'(c))];
    end
  end

  assign ar_load = !ar_valid_q || ar_ready_i;

  ib_arb_rr #(
      .N(NR)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_req),
      .gnt_o    (ar_gnt),
      .advance_i(ar_load && (ar_req != '0))
  );

  assign mshr_gnt_o = ar_load ? ar_gnt[M-1:0] : '0;

  always_comb begin
    ar_d       = '0;
    ar_d.len   = 8'(Beats - 1);
    ar_d.size  = SizeBeat;
    ar_d.burst = AXI_BURST_WRAP;
    ar_d.cache = 4'b1111;
    for (int unsigned m = 0; m < M; m++) begin
      if (ar_gnt[m]) begin
        ar_d.id   = L2AxiIdMshr + L2AxiIdW'(m);
        ar_d.addr = mshr_addr_i[m];
      end
    end
    for (int unsigned c = 0; c < NC; c++) begin
      if (ar_gnt[M+c]) begin
        ar_d.id    = ns_id(1'(c));
        ar_d.addr  = ns_i[c].addr;
        ar_d.len   = ns_i[c].len;
        ar_d.size  = ns_i[c].size;
        ar_d.burst = ns_i[c].wrap ? AXI_BURST_WRAP : AXI_BURST_INCR;
        ar_d.lock  = ns_i[c].excl;
        ar_d.cache = ns_i[c].cache;
        ar_d.prot  = {2'b00, !ns_i[c].user};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_valid_q <= 1'b0;
    else if (ar_load) ar_valid_q <= (ar_req != '0);
  end

  always_ff @(posedge clk_i) begin
    if (ar_load && (ar_req != '0)) ar_q <= ar_d;
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // ---------------------------------------------------------------------------------------------
  // AW: round-robin over the buffer entries and the cores' NoSnoop writes; W order queue
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  core;  // a NoSnoop write (else a buffer entry)
    logic [$clog2(NW)-1:0] src;   // buffer entry or core
    logic [L2AxiIdW-1:0]   id;
  } word_t;

  logic     [NW-1:0] aw_req;
  logic     [NW-1:0] aw_gnt;
  logic              aw_load;
  logic              aw_valid_q;
  aw_chan_t          aw_q;
  aw_chan_t          aw_d;
  logic              wo_ready;
  logic              wo_valid;
  word_t             wo_head;
  word_t             wo_push;
  logic              wo_pop;

  always_comb begin
    aw_req[W-1:0] = wbb_req_i;
    for (int unsigned c = 0; c < NC; c++) begin
      aw_req[W+c] = ns_valid_i[c] && ns_i[c].write && !nsw_out[c] && !wr_quar[ns_id(1'(c))] &&
          !(ns_i[c].excl && nsr_out[c]);
    end
    if (!wo_ready) aw_req = '0;
  end

  assign aw_load = !aw_valid_q || aw_ready_i;

  ib_arb_rr #(
      .N(NW)
  ) u_aw_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (aw_req),
      .gnt_o    (aw_gnt),
      .advance_i(aw_load && (aw_req != '0))
  );

  assign wbb_gnt_o = aw_load ? aw_gnt[W-1:0] : '0;

  always_comb begin
    ns_ready_o = '0;
    for (int unsigned c = 0; c < NC; c++) begin
      ns_ready_o[c] = (ar_load && ar_gnt[M+c]) || (aw_load && aw_gnt[W+c]);
    end
  end

  always_comb begin
    aw_d       = '0;
    aw_d.len   = 8'(Beats - 1);
    aw_d.size  = SizeBeat;
    aw_d.burst = AXI_BURST_INCR;
    aw_d.cache = 4'b1111;
    wo_push    = '0;
    for (int unsigned w = 0; w < W; w++) begin
      if (aw_gnt[w]) begin
        aw_d.id     = L2AxiIdWbb + L2AxiIdW'(w);
        aw_d.addr   = {wbb_line_i[w], 5'b0};
        wo_push.src = ($clog2(NW))'(w);
        wo_push.id  = aw_d.id;
      end
    end
    for (int unsigned c = 0; c < NC; c++) begin
      if (aw_gnt[W+c]) begin
        aw_d.id      = ns_id(1'(c));
        aw_d.addr    = ns_i[c].addr;
        aw_d.len     = ns_i[c].len;
        aw_d.size    = ns_i[c].size;
        aw_d.burst   = ns_i[c].wrap ? AXI_BURST_WRAP : AXI_BURST_INCR;
        aw_d.lock    = ns_i[c].excl;
        aw_d.cache   = ns_i[c].cache;
        aw_d.prot    = {2'b00, !ns_i[c].user};
        wo_push.core = 1'b1;
        wo_push.src  = ($clog2(NW))'(c);
        wo_push.id   = aw_d.id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_valid_q <= 1'b0;
    else if (aw_load) aw_valid_q <= (aw_req != '0);
  end

  always_ff @(posedge clk_i) begin
    if (aw_load && (aw_req != '0)) aw_q <= aw_d;
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  /* verilator lint_off PINCONNECTEMPTY */
  ib_fifo #(
      .Depth      (4),
      .T          (word_t),
      .FallThrough(1'b0)
  ) u_w_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_load && (aw_req != '0)),
      .push_ready_o(wo_ready),
      .push_data_i (wo_push),
      .pop_valid_o (wo_valid),
      .pop_ready_i (wo_pop),
      .pop_data_o  (wo_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W: beats of the head of the order queue into the W register.
  logic           w_load;
  logic           w_valid_q;
  w_chan_t        w_q;
  logic    [ 2:0] w_beat_q;  // next beat of a buffer line
  logic           w_have;  // a beat is available for the head
  logic    [63:0] w_data;
  logic    [ 7:0] w_strb;
  logic           w_last;

  assign w_load = !w_valid_q || w_ready_i;

  always_comb begin
    w_have      = 1'b0;
    w_data      = '0;
    w_strb      = '0;
    w_last      = 1'b0;
    nsw_ready_o = '0;
    if (wo_valid) begin
      if (wo_head.core) begin
        for (int unsigned c = 0; c < NC; c++) begin
          if (wo_head.src == ($clog2(NW))'(c)) begin
            w_have         = nsw_valid_i[c];
            w_data         = nsw_i[c].data;
            w_strb         = nsw_i[c].strb;
            w_last         = nsw_i[c].last;
            nsw_ready_o[c] = w_load;
          end
        end
      end else begin
        w_have = 1'b1;
        w_strb = '1;
        w_last = (32'(w_beat_q) == Beats - 1);
        for (int unsigned w = 0; w < W; w++) begin
          if (wo_head.src == ($clog2(NW))'(w)) w_data = l2_line_beat(Cfg, wbb_data_i[w], w_beat_q);
        end
      end
    end
  end

  assign wo_pop = w_load && w_have && w_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else if (w_load) begin
      w_valid_q <= w_have;
      if (w_have && !wo_head.core) w_beat_q <= w_last ? 3'd0 : w_beat_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load && w_have) begin
      w_q.data <= w_data[Dw-1:0];
      w_q.strb <= w_strb[Dw/8-1:0];
      w_q.last <= w_last;
      w_id_q   <= wo_head.id;
    end
  end

  assign w_valid_o = w_valid_q;

  // With a 32-bit bus the upper halves of the beat and strobe fields are zero.
  logic unused_w;
  assign unused_w = ^{w_data, w_strb};
  assign w_o      = w_q;

  // Buffer entries: finished when B (or the expiry) has come and the last W beat is loaded.
  logic [W-1:0] wbb_wdone_q;
  logic [W-1:0] wbb_bdone_q;

  for (genvar w = 0; w < W; w++) begin : g_wbb
    logic wdone;
    logic bdone;
    assign wdone = wo_pop && !wo_head.core && (wo_head.src == ($clog2(NW))'(w));
    assign bdone = (b_hs && (b_i.id == L2AxiIdWbb + L2AxiIdW'(w)) &&
                    !wr_quar[32'(L2AxiIdWbb)+w]) || wr_exp[32'(L2AxiIdWbb)+w];
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wbb_wdone_q[w] <= 1'b0;
        wbb_bdone_q[w] <= 1'b0;
      end else if (wbb_done_o[w]) begin
        wbb_wdone_q[w] <= 1'b0;
        wbb_bdone_q[w] <= 1'b0;
      end else begin
        if (wdone) wbb_wdone_q[w] <= 1'b1;
        if (bdone) wbb_bdone_q[w] <= 1'b1;
      end
    end
    assign wbb_done_o[w] = wbb_wdone_q[w] && wbb_bdone_q[w];
  end

  // ---------------------------------------------------------------------------------------------
  // R and B routing; NoSnoop answers
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0] r_to_core;  // the R beat belongs to core c's NoSnoop read
  logic          r_drop;  // late beat of a quarantined ID

  assign r_drop = rd_quar[r_i.id];

  always_comb begin
    mshr_r_valid_o = '0;
    for (int unsigned m = 0; m < M; m++) begin
      mshr_r_valid_o[m] = r_valid_i && !r_drop && (r_i.id == L2AxiIdMshr + L2AxiIdW'(m));
    end
    r_ready_o = 1'b1;
    for (int unsigned c = 0; c < NC; c++) begin
      r_to_core[c] = r_valid_i && !r_drop && (r_i.id == ns_id(1'(c)));
      if (r_to_core[c] && !ns_rsp_ready_i[c]) r_ready_o = 1'b0;
    end
  end

  assign r_data_o  = 64'(r_i.data);
  assign r_err_o   = r_i.resp[1];
  assign r_last_o  = r_i.last;
  assign b_ready_o = 1'b1;

  // NoSnoop state and answers of each core (ib_l2_axi_ns).
  for (genvar c = 0; c < NC; c++) begin : g_ns
    ib_l2_axi_ns u_ns (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rd_start_i (ar_load && ar_gnt[M+c]),
        .wr_start_i (aw_load && aw_gnt[W+c]),
        .len_i      (ns_i[c].len),
        .id_i       (ns_i[c].id),
        .r_valid_i  (r_to_core[c]),
        .r_data_i   (64'(r_i.data)),
        .r_last_i   (r_i.last),
        .r_resp_i   (r_i.resp),
        .rd_expire_i(rd_exp[ns_id(1'(c))]),
        .b_valid_i  (b_hs && (b_i.id == ns_id(1'(c))) && !wr_quar[ns_id(1'(c))]),
        .b_resp_i   (b_i.resp),
        .wr_expire_i(wr_exp[ns_id(1'(c))]),
        .rd_out_o   (nsr_out[c]),
        .wr_out_o   (nsw_out[c]),
        .rsp_valid_o(ns_rsp_valid_o[c]),
        .rsp_o      (ns_rsp_o[c]),
        .rsp_ready_i(ns_rsp_ready_i[c])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------------------------
  logic          [Ids-1:0][31:0] rd_addr_q;
  logic          [Ids-1:0][31:0] wr_addr_q;
  logic          [Ids-1:0]       rd_pend_q;  // expiries not reported yet
  logic          [Ids-1:0]       wr_pend_q;
  logic          [Ids-1:0]       rd_pick;
  logic          [Ids-1:0]       wr_pick;
  logic          [    3:0]       ev_valid_q;
  ib_err_event_t [    3:0]       ev_q;
  ib_err_event_t [    3:0]       ev_d;
  logic          [    3:0]       ev_valid_d;

  always_ff @(posedge clk_i) begin
    if (ar_hs) rd_addr_q[ar_o.id[$clog2(Ids)-1:0]] <= ar_o.addr;
    if (aw_hs) wr_addr_q[aw_o.id[$clog2(Ids)-1:0]] <= aw_o.addr;
  end

  always_comb begin
    rd_pick = '0;
    wr_pick = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (rd_pend_q[i]) rd_pick = Ids'(1) << i;
      if (wr_pend_q[i]) wr_pick = Ids'(1) << i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
      wr_pend_q <= '0;
    end else begin
      rd_pend_q <= (rd_pend_q & ~rd_pick) | rd_exp[Ids-1:0];
      wr_pend_q <= (wr_pend_q & ~wr_pick) | wr_exp[Ids-1:0];
    end
  end

  always_comb begin
    ev_d       = '0;
    ev_valid_d = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      ev_d[k].src       = ErrSrc;
      ev_d[k].requester = EREQ_AXI;
    end
    // Read bus error: the requester sees the error (uncorrected).
    ev_valid_d[0]    = r_hs && !r_drop && r_i.resp[1];
    ev_d[0].kind     = EKIND_BUS;
    ev_d[0].cls      = ECLS_UNCORRECTED;
    ev_d[0].addr     = rd_addr_q[r_i.id[$clog2(Ids)-1:0]];
    ev_d[0].syndrome = 7'(r_i.id[3:0]);
    // Write bus error: a write-back's line is lost (fatal); a NoSnoop write is reported by its
    // core as well (uncorrected here).
    ev_valid_d[1]    = b_hs && !wr_quar[b_i.id] && b_i.resp[1];
    ev_d[1].kind     = EKIND_BUS;
    ev_d[1].cls      = (b_i.id >= L2AxiIdNs) ? ECLS_UNCORRECTED : ECLS_FATAL;
    ev_d[1].addr     = wr_addr_q[b_i.id[$clog2(Ids)-1:0]];
    ev_d[1].syndrome = 7'(b_i.id[3:0]);
    ev_valid_d[2]    = (rd_pick != '0);
    ev_d[2].kind     = EKIND_TIMEOUT;
    ev_d[2].cls      = ECLS_UNCORRECTED;
    ev_valid_d[3]    = (wr_pick != '0);
    ev_d[3].kind     = EKIND_TIMEOUT;
    ev_d[3].cls      = ECLS_FATAL;
    for (int unsigned i = 0; i < Ids; i++) begin
      if (rd_pick[i]) begin
        ev_d[2].addr     = rd_addr_q[i];
        ev_d[2].syndrome = 7'(i);
      end
      if (wr_pick[i]) begin
        ev_d[3].addr     = wr_addr_q[i];
        ev_d[3].syndrome = 7'(i);
        if (i >= 32'(L2AxiIdNs)) ev_d[3].cls = ECLS_UNCORRECTED;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ev_valid_q <= '0;
    else ev_valid_q <= ev_valid_d;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < 4; k++) begin
      if (ev_valid_d[k]) ev_q[k] <= ev_d[k];
    end
  end

  assign err_valid_o = ev_valid_q;
  assign err_o       = ev_q;
  assign perf_ar_o   = ar_hs;
  assign perf_aw_o   = aw_hs;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("ib_l2_axi: AR changed before it was taken");
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("ib_l2_axi: AW changed before it was taken");
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ))
  else $error("ib_l2_axi: W changed before it was taken");
  a_r_id_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> 32'(r_i.id) < Ids)
  else $error("ib_l2_axi: R with an ID the L2 does not issue");
  a_b_id_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> 32'(b_i.id) < Ids)
  else $error("ib_l2_axi: B with an ID the L2 does not issue");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_axi
