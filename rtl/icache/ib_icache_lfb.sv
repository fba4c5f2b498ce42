// ib_icache_lfb: line fill buffers of the I-cache, one per outstanding read; buffer e always uses
// AXI ID e. A buffer is taken (create_*) for a demand miss, a prefetch or an uncached fetch,
// presents its read to the instruction master (fill_*; in the cycle it is taken when no other
// buffer waits to issue, else demand and uncached before prefetch, then the lowest index),
// takes its beats (beat_*, registered by the master) in WRAP order from its first beat, and is
// done when its last beat arrived or its ID expired (every missing beat then
// carries an error). A done, clean, cacheable buffer is allocated by the unit (alloc_*: read of
// its line, release after the write); any other done buffer is released once no request waits
// on it (hold_i). Uncached channel fetches read the two words of the block one after the other;
// an uncached buffer no longer held (its request flushed) makes no further transfer.
// Lookups are combinational from the registers; the block view (rd_*) includes the beat being
// written in this cycle, so a request is answered in the cycle its beat is written.
module ib_icache_lfb
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg     = IbCfgDefault,
    localparam int unsigned Ent     = Cfg.AxiMaxReads,
    localparam int unsigned EntW    = (Ent > 1) ? $clog2(Ent) : 1,
    localparam int unsigned NumIds  = 2 ** IcAxiIdW,
    localparam int unsigned BeatW   = Cfg.AxiDataWidth,
    localparam int unsigned Beats   = ic_beats(Cfg.AxiDataWidth),
    localparam int unsigned BeatIdW = $clog2(Beats),
    localparam int unsigned BlkBts  = Beats / IcBlocks              // beats per fetch block
) (
    // Clock and reset
    input  logic                            clk_i,              // clock
    input  logic                            rst_ni,             // asynchronous reset, active low
    // Taking a buffer
    input  logic                            create_valid_i,     // take buffer create_idx_o
    input  ic_fill_kind_e                   create_kind_i,      // demand, prefetch or uncached
    input  logic          [ IcBlkAddrW-1:0] create_addr_i,      // block address (critical block)
    input  logic                            create_dev_i,       // uncached: AXI device region
    input  logic                            create_user_i,      // U-mode fetch
    output logic          [       EntW-1:0] create_idx_o,       // lowest usable buffer
    output logic                            free_any_o,         // a buffer is usable
    output logic                            free_two_o,         // two buffers are usable
    output logic                            dev_busy_o,         // a device read is not done
    // Line match of the lookup stage and of the prefetch candidate
    input  logic          [IcLineAddrW-1:0] l_line_i,           // line of the request in L
    output logic                            l_match_o,          // a live cacheable buffer holds it
    output logic          [       EntW-1:0] l_match_idx_o,      // that buffer
    input  logic          [IcLineAddrW-1:0] pf_line_i,          // prefetch candidate line
    output logic                            pf_match_o,         // a live buffer holds it
    // Block view for the response
    input  logic          [       EntW-1:0] rd_idx_i,           // buffer read
    input  logic          [            1:0] rd_blk_i,           // block of the line
    output logic                            rd_ready_o,         // the block's beats are there
    output logic          [           63:0] rd_data_o,          // the block
    output logic                            rd_err_o,           // one of its beats has an error
    // Requests waiting on buffers
    input  logic          [        Ent-1:0] hold_i,             // a request waits on this buffer
    // Allocation
    input  logic                            ic_en_i,            // cache enabled
    output logic                            alloc_req_o,        // a done buffer can be allocated
    output logic          [       EntW-1:0] alloc_idx_o,        // lowest such buffer
    input  logic          [        Ent-1:0] alloc_lock_i,       // buffer under allocation
    input  logic          [       EntW-1:0] alloc_rd_idx_i,     // buffer whose line is read
    output logic          [IcLineAddrW-1:0] alloc_rd_line_o,    // its line address
    output logic          [    IcLineW-1:0] alloc_rd_data_o,    // its data
    output logic                            alloc_rd_ok_o,      // still done, clean, not stale
    input  logic                            alloc_free_i,       // release buffer alloc_rd_idx_i
    // Invalidation of buffers (stale: no lookup match, no allocation)
    input  logic                            stale_all_i,        // every buffer
    input  logic                            stale_line_i,       // buffers holding stale_addr_i
    input  logic          [IcLineAddrW-1:0] stale_line_addr_i,  // line invalidated
    // Instruction master
    output logic                            fill_valid_o,       // read request
    output ic_fill_req_t                    fill_req_o,
    input  logic                            fill_ready_i,       // taken by the AR FIFO
    input  logic                            beat_valid_i,       // R beat (registered)
    input  ic_fill_beat_t                   beat_i,
    input  logic          [     NumIds-1:0] expire_i,           // the ID's transaction expired
    input  logic          [     NumIds-1:0] quarantine_i        // the ID is not to be issued
);

  if (Ent < 2 || Ent > NumIds) begin : g_ent_err
    $error("ib_icache_lfb: AxiMaxReads must be 2 to 16");
  end
  if (BeatW != 32 && BeatW != 64) begin : g_beat_err
    $error("ib_icache_lfb: AxiDataWidth must be 32 or 64");
  end

  localparam logic [BeatIdW-1:0] LastBeat = BeatIdW'(Beats - 1);

  ic_lfb_state_e st_q[Ent];
  ic_fill_kind_e kind_q[Ent];
  logic [IcBlkAddrW-1:0] addr_q[Ent];
  logic dev_q[Ent];
  logic user_q[Ent];
  logic stale_q[Ent];
  logic [BeatIdW-1:0] cnt_q[Ent];  // beats received
  logic [Beats-1:0] bv_q[Ent];  // beat valid
  logic [Beats-1:0] be_q[Ent];  // beat error
  logic [IcLineW-1:0] data_q[Ent];

  logic [Ent-1:0] usable;  // free, ID not quarantined
  logic [Ent-1:0] live;  // cacheable, not free, not stale
  logic [Ent-1:0] wr_beat;  // the beat of this cycle is for this buffer
  logic [BeatIdW-1:0] wr_idx[Ent];  // its position in the line
  logic [Ent-1:0] eligible;  // done and can be allocated
  logic [Ent-1:0] issue_sel;  // one-hot: the buffer presented to the master
  logic fill_fire;
  logic [Ent-1:0] unc_drop;  // uncached buffer no longer waited on: no further transfer

  // ---------------------------------------------------------------------------------------------
  // Per-buffer status
  // ---------------------------------------------------------------------------------------------
  for (genvar e = 0; e < Ent; e++) begin : g_stat
    logic [BeatIdW-1:0] start;  // first beat of the burst in the line

    assign start = (kind_q[e] == IC_FILL_PREFETCH) ? '0 : BeatIdW'(addr_q[e][1:0] * BlkBts);
    assign usable[e] = (st_q[e] == IC_LFB_FREE) && !quarantine_i[e];
    assign live[e] = (st_q[e] != IC_LFB_FREE) && (kind_q[e] != IC_FILL_UNCACHED) && !stale_q[e];
    assign wr_beat[e] = beat_valid_i && (beat_i.id == IcAxiIdW'(e)) && (st_q[e] == IC_LFB_WAIT);
    assign wr_idx[e] = start + cnt_q[e];
    assign eligible[e] = (st_q[e] == IC_LFB_DONE) && (kind_q[e] != IC_FILL_UNCACHED) &&
                         !stale_q[e] && (be_q[e] == '0) && ic_en_i;
  end

  // Lowest usable buffer; at least two usable.
  always_comb begin
    create_idx_o = '0;
    free_any_o   = 1'b0;
    free_two_o   = 1'b0;
    for (int e = Ent - 1; e >= 0; e--) begin
      if (usable[e]) begin
        free_two_o   = free_two_o || free_any_o;
        free_any_o   = 1'b1;
        create_idx_o = EntW'(e);
      end
    end
  end

  // A buffer of an uncached device read holds it until its transfers are done.
  always_comb begin
    dev_busy_o = 1'b0;
    for (int unsigned e = 0; e < Ent; e++) begin
      dev_busy_o = dev_busy_o || ((st_q[e] == IC_LFB_ISSUE || st_q[e] == IC_LFB_WAIT) &&
                                  (kind_q[e] == IC_FILL_UNCACHED) && dev_q[e]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Matches
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    l_match_o     = 1'b0;
    l_match_idx_o = '0;
    pf_match_o    = 1'b0;
    for (int unsigned e = 0; e < Ent; e++) begin
      if (live[e] && (addr_q[e][IcBlkAddrW-1:2] == l_line_i)) begin
        l_match_o     = 1'b1;
        l_match_idx_o = l_match_idx_o | EntW'(e);
      end
      if (live[e] && (addr_q[e][IcBlkAddrW-1:2] == pf_line_i)) begin
        pf_match_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Block view: registered beats, or the beat written in this cycle
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_ready_o = 1'b1;
    rd_err_o   = 1'b0;
    rd_data_o  = '0;
    for (int unsigned j = 0; j < 64 / BeatW; j++) begin
      logic [BeatIdW-1:0] b;
      logic               byp;
      b = BeatIdW'(rd_blk_i * BlkBts + j);
      byp = wr_beat[rd_idx_i] && (wr_idx[rd_idx_i] == b);
      rd_ready_o = rd_ready_o && (bv_q[rd_idx_i][b] || byp);
      rd_err_o = rd_err_o || (byp ? beat_i.err : (bv_q[rd_idx_i][b] && be_q[rd_idx_i][b]));
      rd_data_o[BeatW*j+:BeatW] = byp ? beat_i.data[BeatW-1:0] : data_q[rd_idx_i][BeatW*b+:BeatW];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Issue: demand and uncached before prefetch, then the lowest index
  // ---------------------------------------------------------------------------------------------
  // An uncached buffer whose request no longer waits on it (flushed) makes no further transfer.
  for (genvar e = 0; e < Ent; e++) begin : g_unc_drop
    assign unc_drop[e] = (kind_q[e] == IC_FILL_UNCACHED) && !hold_i[e];
  end

  always_comb begin
    logic found;
    issue_sel = '0;
    found     = 1'b0;
    for (int unsigned e = 0; e < Ent; e++) begin
      if (!found && (st_q[e] == IC_LFB_ISSUE) && (kind_q[e] != IC_FILL_PREFETCH) &&
          !unc_drop[e]) begin
        issue_sel[e] = 1'b1;
        found        = 1'b1;
      end
    end
    for (int unsigned e = 0; e < Ent; e++) begin
      if (!found && (st_q[e] == IC_LFB_ISSUE) && !unc_drop[e]) begin
        issue_sel[e] = 1'b1;
        found        = 1'b1;
      end
    end
  end

  // Read request of a buffer: a WRAP burst of the line from the critical block (demand) or from
  // the line start (prefetch), or a single transfer of one word or block (uncached; the high
  // word second on a 32-bit bus).
  function automatic ic_fill_req_t fill_req(logic [EntW-1:0] id, ic_fill_kind_e kind,
                                            logic [IcBlkAddrW-1:0] addr, logic dev, logic user,
                                            logic second);
    ic_fill_req_t r;
    r      = '0;
    r.id   = IcAxiIdW'(id);
    r.user = user;
    unique case (kind)
      IC_FILL_UNCACHED: begin
        r.addr  = {addr, second, 2'b00};
        r.len   = 8'd0;
        r.burst = AXI_BURST_INCR;
        r.cache = dev ? IcArCacheDev : IcArCacheNc;
      end
      IC_FILL_PREFETCH: begin
        r.addr  = {addr[IcBlkAddrW-1:2], 5'd0};
        r.len   = 8'(Beats - 1);
        r.burst = AXI_BURST_WRAP;
        r.cache = IcArCacheWb;
      end
      default: begin
        r.addr  = {addr, 3'd0};
        r.len   = 8'(Beats - 1);
        r.burst = AXI_BURST_WRAP;
        r.cache = IcArCacheWb;
      end
    endcase
    return r;
  endfunction

  // A buffer taken while no other one waits to issue presents its read in the same cycle (no
  // registered issue cycle on a miss); otherwise the issuing buffer goes first.
  logic         issue_any;
  logic         direct;  // the buffer taken in this cycle has its read accepted at once
  ic_fill_req_t sel_req;

  assign issue_any = (issue_sel != '0);

  always_comb begin
    sel_req = '0;
    for (int unsigned e = 0; e < Ent; e++) begin
      if (issue_sel[e]) begin
        sel_req = fill_req(EntW'(e), kind_q[e], addr_q[e], dev_q[e], user_q[e], cnt_q[e] != '0);
      end
    end
  end

  assign fill_valid_o = issue_any || create_valid_i;
  assign fill_req_o = issue_any ? sel_req : fill_req(
      create_idx_o, create_kind_i, create_addr_i, create_dev_i, create_user_i, 1'b0
  );
  assign fill_fire = fill_valid_o && fill_ready_i;
  assign direct = create_valid_i && !issue_any && fill_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    alloc_req_o = 1'b0;
    alloc_idx_o = '0;
    for (int e = Ent - 1; e >= 0; e--) begin
      if (eligible[e] && !alloc_lock_i[e]) begin
        alloc_req_o = 1'b1;
        alloc_idx_o = EntW'(e);
      end
    end
  end

  assign alloc_rd_line_o = addr_q[alloc_rd_idx_i][IcBlkAddrW-1:2];
  assign alloc_rd_data_o = data_q[alloc_rd_idx_i];
  assign alloc_rd_ok_o   = eligible[alloc_rd_idx_i];

  // ---------------------------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------------------------
  for (genvar e = 0; e < Ent; e++) begin : g_ent
    logic          create;
    logic          release_done;  // a done buffer that is not allocated, no request waits
    logic          release_alloc;
    logic          expire;
    logic          second_word;  // an uncached block on a 32-bit bus needs its second transfer
    ic_lfb_state_e st_d;

    assign create = create_valid_i && (create_idx_o == EntW'(e));
    assign expire = expire_i[e] && (st_q[e] == IC_LFB_WAIT);
    assign release_done  = (st_q[e] == IC_LFB_DONE) && !eligible[e] && !hold_i[e] &&
                           !alloc_lock_i[e];
    assign release_alloc = alloc_free_i && (alloc_rd_idx_i == EntW'(e));
    assign second_word = (kind_q[e] == IC_FILL_UNCACHED) && (BlkBts > 1) && (cnt_q[e] == '0);

    always_comb begin
      st_d = st_q[e];
      unique case (st_q[e])
        IC_LFB_FREE: if (create) st_d = direct ? IC_LFB_WAIT : IC_LFB_ISSUE;
        IC_LFB_ISSUE: begin
          if (unc_drop[e]) begin
            st_d = IC_LFB_DONE;
          end else if (fill_fire && issue_sel[e]) begin
            st_d = IC_LFB_WAIT;
          end
        end
        IC_LFB_WAIT: begin
          if (expire) begin
            st_d = IC_LFB_DONE;
          end else if (wr_beat[e] && beat_i.last) begin
            st_d = (second_word && !unc_drop[e]) ? IC_LFB_ISSUE : IC_LFB_DONE;
          end
        end
        IC_LFB_DONE: if (release_done || release_alloc) st_d = IC_LFB_FREE;
        default:     st_d = IC_LFB_FREE;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        st_q[e] <= IC_LFB_FREE;
      end else begin
        st_q[e] <= st_d;
      end
    end

    // Stale: set by an invalidation of its line or of everything, cleared when taken.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stale_q[e] <= 1'b0;
      end else if (create) begin
        stale_q[e] <= 1'b0;
      end else if (stale_all_i ||
                   (stale_line_i && (addr_q[e][IcBlkAddrW-1:2] == stale_line_addr_i))) begin
        stale_q[e] <= 1'b1;
      end
    end

    // Beat bookkeeping (control: reset).
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[e] <= '0;
        bv_q[e]  <= '0;
        be_q[e]  <= '0;
      end else if (create) begin
        cnt_q[e] <= '0;
        bv_q[e]  <= '0;
        be_q[e]  <= '0;
      end else if (expire) begin
        bv_q[e] <= '1;
        be_q[e] <= be_q[e] | ~bv_q[e];
      end else if (wr_beat[e]) begin
        cnt_q[e]           <= cnt_q[e] + BeatIdW'(1);
        bv_q[e][wr_idx[e]] <= 1'b1;
        be_q[e][wr_idx[e]] <= beat_i.err;
      end
    end

    // Datapath: request fields at the creation, beat data as it arrives.
    always_ff @(posedge clk_i) begin
      if (create) begin
        kind_q[e] <= create_kind_i;
        addr_q[e] <= create_addr_i;
        dev_q[e]  <= create_dev_i;
        user_q[e] <= create_user_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_beat[e]) begin
        data_q[e][BeatW*wr_idx[e]+:BeatW] <= beat_i.data[BeatW-1:0];
      end
    end
  end

  logic unused_beat_data;
  assign unused_beat_data = ^{beat_i.data, expire_i, quarantine_i};

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_create_usable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) create_valid_i |-> free_any_o)
  else $error("ib_icache_lfb: buffer taken while none is usable");
  a_one_line_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      live & {Ent{1'b1}} & match_vec(l_line_i)
  ))
  else $error("ib_icache_lfb: a line in two live buffers");
  a_beat_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i |-> (32'(beat_i.id) < Ent) &&
                                    (st_q[beat_i.id[EntW-1:0]] == IC_LFB_WAIT))
  else $error("ib_icache_lfb: beat for ID %0d that waits for none", beat_i.id);
  a_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && (32'(beat_i.id) < Ent) &&
                   (kind_q[beat_i.id[EntW-1:0]] != IC_FILL_UNCACHED) |->
                   beat_i.last == (cnt_q[beat_i.id[EntW-1:0]] == LastBeat))
  else $error("ib_icache_lfb: RLAST not on the last beat of a line fill");
  a_uncached_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat_valid_i && (32'(beat_i.id) < Ent) &&
                   (kind_q[beat_i.id[EntW-1:0]] == IC_FILL_UNCACHED) |-> beat_i.last)
  else $error("ib_icache_lfb: uncached transfer of more than one beat");
  a_alloc_free_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_free_i |-> st_q[alloc_rd_idx_i] == IC_LFB_DONE)
  else $error("ib_icache_lfb: release of a buffer that is not done");
  a_issue_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue_sel))
  else $error("ib_icache_lfb: two buffers issued");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {create_valid_i, beat_valid_i, fill_ready_i, alloc_free_i, stale_all_i, stale_line_i}
  ))
  else $error("ib_icache_lfb: control unknown");
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [Ent-1:0] match_vec(logic [IcLineAddrW-1:0] line);
    logic [Ent-1:0] m;
    for (int unsigned e = 0; e < Ent; e++) begin
      m[e] = (addr_q[e][IcBlkAddrW-1:2] == line);
    end
    return m;
  endfunction
`endif

endmodule : ib_icache_lfb
