// tb_tcm: unit test of ib_tcm_ctrl (ITCM and DTCM) and ib_axi_slave, written from the unit
// contract. The harness connects the AXI slave to both TCM controllers as the top level does;
// the testbench drives core A, core B, drain and scrubber ports of both TCMs and the AXI port.
// ib_tcm_ref checks every grant, response and error event of each TCM; ib_axi_master checks the
// AXI side. Phases:
//   1. random traffic from all requesters, random AXI bursts with backpressure, error injection,
//      random starvation limit, two resets in the middle of traffic, AXI and drain starvation
//      bound (max(limit, 1) + 6 unlocked cycles);
//   2. directed errors: dropped and corrected merges, SLVERR on B and R, two events in a cycle,
//      core A reads outside the window of words with errors (no event, no write-back);
//   3. DMA write throughput: full-strobe INCR writes into DTCM, zero-wait master, core idle,
//      >= 4096 beats (target: 0.9 beats per cycle with a 64-bit bus);
//   4. core DTCM waits under continuous DMA and drain traffic (core A bound: three cycles; AXI and
//      drain: starvation limit + 6);
//   5. AXI and drain progress under saturating core traffic (bound: starvation limit + 6 unlocked
//      cycles; DTCM core A: three cycles);
//   6. error injection through the injection port: one- and two-bit flips carried by core,
//      drain and AXI writes (full and merged halves), read back; an arm held after its done
//      pulse flips nothing more.
// Throughout, the reference models the write-back of every corrected read (ECC recovery; one
// core A read in four is reported dropped, which withholds its event and write-back; core A's
// reads outside the window, 5 % in phase 1, withhold theirs) and the corrected words are read
// back clean.
// Configuration: ib_pkg::IbCfgDefault (define IB_CFG_CHANNEL for the channel configuration).
`include "ib_axi_typedef.svh"

module tb_tcm;
  import ib_common_tb_pkg::*;
  import ib_tcm_tb_pkg::*;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam int unsigned DataW = Cfg.AxiDataWidth;
  // Scrubbers' starvation limit of this bench (the bound checked is the limit plus seven)
  localparam int unsigned ScrubStarve = 4;
  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam int unsigned BusBytes = DataW / 8;
  localparam string Name = "tcm";
  // RAM organization, for the back door (the wrapper's mapping of one TCM half).
  localparam int unsigned IDepth = Cfg.ItcmBytes / 16;
  localparam int unsigned DDepth = Cfg.DtcmBytes / 16;
  localparam int unsigned ISel = ib_tech_pkg::ib_sp_select(IDepth, 39);
  localparam int unsigned DSel = ib_tech_pkg::ib_sp_select(DDepth, 39);
  localparam int unsigned IMacroDepth = ib_tech_pkg::SpMacros[ISel].depth;
  localparam int unsigned DMacroDepth = ib_tech_pkg::SpMacros[DSel].depth;
  localparam int unsigned IRows = (IDepth + IMacroDepth - 1) / IMacroDepth;
  localparam int unsigned DRows = (DDepth + DMacroDepth - 1) / DMacroDepth;

  `IB_AXI_TYPEDEF_AX(ax_chan_t, IdW)
  `IB_AXI_TYPEDEF_W(w_chan_t, DataW)
  `IB_AXI_TYPEDEF_B(b_chan_t, IdW)
  `IB_AXI_TYPEDEF_R(r_chan_t, IdW, DataW)

  logic       clk;
  logic       rst_n;
  logic [7:0] starve_limit;
  logic [7:0] scrub_starve_limit;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------------------------
  ib_tcm_port_if ip_core_a (.clk(clk));
  ib_tcm_port_if ip_core_b (.clk(clk));
  ib_tcm_port_if ip_drain (.clk(clk));
  ib_tcm_port_if ip_axi (.clk(clk));
  ib_tcm_port_if ip_scrub (.clk(clk));
  ib_tcm_port_if dp_core_a (.clk(clk));
  ib_tcm_port_if dp_core_b (.clk(clk));
  ib_tcm_port_if dp_drain (.clk(clk));
  ib_tcm_port_if dp_axi (.clk(clk));
  ib_tcm_port_if dp_scrub (.clk(clk));
  ib_tcm_err_if ierr (.clk(clk));
  ib_tcm_err_if derr (.clk(clk));
  ib_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign ierr.rst_n = rst_n;
  assign derr.rst_n = rst_n;

  // ---------------------------------------------------------------------------------------------
  // DUT: AXI slave and both TCM controllers
  // ---------------------------------------------------------------------------------------------
  ax_chan_t aw;
  ax_chan_t ar;
  w_chan_t  w;
  b_chan_t  b;
  r_chan_t  r;

  assign aw = '{
          id: axi.awid,
          addr: axi.awaddr,
          len: axi.awlen,
          size: axi.awsize,
          burst: axi.awburst,
          lock: axi.awlock,
          cache: 4'd0,
          prot: 3'd0,
          qos: 4'd0
      };
  assign ar = '{
          id: axi.arid,
          addr: axi.araddr,
          len: axi.arlen,
          size: axi.arsize,
          burst: axi.arburst,
          lock: axi.arlock,
          cache: 4'd0,
          prot: 3'd0,
          qos: 4'd0
      };
  assign w = '{data: axi.wdata[DataW-1:0], strb: axi.wstrb[BusBytes-1:0], last: axi.wlast};
  assign axi.bid = b.id;
  assign axi.bresp = b.resp;
  assign axi.rid = r.id;
  assign axi.rdata = 64'(r.data);
  assign axi.rresp = r.resp;
  assign axi.rlast = r.last;

  ib_axi_slave #(
      .Cfg      (Cfg),
      .aw_chan_t(ax_chan_t),
      .w_chan_t (w_chan_t),
      .b_chan_t (b_chan_t),
      .ar_chan_t(ax_chan_t),
      .r_chan_t (r_chan_t)
  ) u_axi_slave (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .aw_valid_i      (axi.awvalid),
      .aw_i            (aw),
      .aw_ready_o      (axi.awready),
      .w_valid_i       (axi.wvalid),
      .w_i             (w),
      .w_ready_o       (axi.wready),
      .b_valid_o       (axi.bvalid),
      .b_o             (b),
      .b_ready_i       (axi.bready),
      .ar_valid_i      (axi.arvalid),
      .ar_i            (ar),
      .ar_ready_o      (axi.arready),
      .r_valid_o       (axi.rvalid),
      .r_o             (r),
      .r_ready_i       (axi.rready),
      .itcm_valid_o    (ip_axi.valid),
      .itcm_req_o      (ip_axi.req),
      .itcm_gnt_i      (ip_axi.gnt),
      .itcm_rsp_valid_i(ip_axi.rsp_valid),
      .itcm_rsp_i      (ip_axi.rsp),
      .itcm_wr_err_i   (ip_axi.wr_err),
      .dtcm_valid_o    (dp_axi.valid),
      .dtcm_req_o      (dp_axi.req),
      .dtcm_gnt_i      (dp_axi.gnt),
      .dtcm_rsp_valid_i(dp_axi.rsp_valid),
      .dtcm_rsp_i      (dp_axi.rsp),
      .dtcm_wr_err_i   (dp_axi.wr_err),
      .core_wr_valid_i (3'b000),
      .core_wr_addr_i  ('0),
      .core_wr_req_i   (2'b00),
      .drain_req_i     (2'b00),
      .drain_gran_i    ('0),
      .dma_wr_valid_o  (derr.dma_wr_valid),
      .dma_wr_o        (derr.dma_wr)
  );

  // Dropped data-port reads: in the cycle after a granted core A read the core reports it
  // dropped at random (one read in four); the reference then expects no error event and no
  // write-back from it. The requesters change their requests 1 ns after the edge.
  always @(posedge clk) begin
    ierr.data_drop <= rst_n && (ip_core_a.valid === 1'b1) && (ip_core_a.gnt === 1'b1)
                   && !ip_core_a.req.we && ($urandom_range(
        3
    ) == 0);
    derr.data_drop <= rst_n && (dp_core_a.valid === 1'b1) && (dp_core_a.gnt === 1'b1)
                   && !dp_core_a.req.we && ($urandom_range(
        3
    ) == 0);
  end

  // Write data and byte enables at the bank inputs (path of the TCM chapter).
  for (genvar gb = 0; gb < 2; gb++) begin : g_wprobe
    assign ierr.bank_wdata[gb] = u_itcm.g_bank[gb].u_bank.acc_wdata_i;
    assign ierr.bank_be[gb]    = u_itcm.g_bank[gb].u_bank.acc_be_i;
    assign derr.bank_wdata[gb] = u_dtcm.g_bank[gb].u_bank.acc_wdata_i;
    assign derr.bank_be[gb]    = u_dtcm.g_bank[gb].u_bank.acc_be_i;
  end

  assign ierr.dma_wr_valid  = 1'b0;
  assign ierr.dma_wr        = '0;
  assign ip_core_a.wr_err   = 1'b0;
  assign ip_core_b.wr_err   = 1'b0;
  assign ip_drain.wr_err    = 1'b0;
  assign ip_scrub.wr_err    = 1'b0;
  assign dp_core_a.wr_err   = 1'b0;
  assign dp_core_b.wr_err   = 1'b0;
  assign dp_drain.wr_err    = 1'b0;
  assign dp_scrub.wr_err    = 1'b0;
  assign ip_drain.rsp_valid = 1'b0;
  assign ip_drain.rsp       = '0;
  assign dp_drain.rsp_valid = 1'b0;
  assign dp_drain.rsp       = '0;

  ib_tcm_ctrl #(
      .Cfg      (Cfg),
      .SizeBytes(Cfg.ItcmBytes),
      .BaseAddr (Cfg.ItcmBase),
      .ErrSrc   (ib_pkg::ESRC_ITCM)
  ) u_itcm (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_a_valid_i    (ip_core_a.valid),
      .core_a_req_i      (ip_core_a.req),
      .core_a_gnt_o      (ip_core_a.gnt),
      .core_a_rsp_valid_o(ip_core_a.rsp_valid),
      .core_a_rsp_o      (ip_core_a.rsp),
      .core_b_valid_i    (ip_core_b.valid),
      .core_b_req_i      (ip_core_b.req),
      .core_b_gnt_o      (ip_core_b.gnt),
      .core_b_rsp_valid_o(ip_core_b.rsp_valid),
      .core_b_rsp_o      (ip_core_b.rsp),
      .drain_valid_i     (ip_drain.valid),
      .drain_req_i       (ip_drain.req),
      .drain_gnt_o       (ip_drain.gnt),
      .axi_valid_i       (ip_axi.valid),
      .axi_req_i         (ip_axi.req),
      .axi_gnt_o         (ip_axi.gnt),
      .axi_rsp_valid_o   (ip_axi.rsp_valid),
      .axi_rsp_o         (ip_axi.rsp),
      .axi_wr_err_o      (ip_axi.wr_err),
      .scrub_valid_i     (ip_scrub.valid),
      .scrub_req_i       (ip_scrub.req),
      .scrub_gnt_o       (ip_scrub.gnt),
      .scrub_rsp_valid_o (ip_scrub.rsp_valid),
      .scrub_rsp_o       (ip_scrub.rsp),
      .starve_limit_i    (starve_limit),
      .scrub_limit_i     (scrub_starve_limit),
      .err_valid_o       (ierr.err_valid),
      .err_o             (ierr.err),
      .inject_arm_i      (ierr.inject_arm),
      .inject_mask_i     (ierr.inject_mask),
      .inject_done_o     (ierr.inject_done),
      .core_a_dbl_i      (1'b0),
      .core_a_dbl_gnt_o  (),
      .core_a_rsp_hi_o   (),
      .data_drop_i       (ierr.data_drop),
      .data_stale_o      (ierr.data_stale)
  );

  ib_tcm_ctrl #(
      .Cfg      (Cfg),
      .SizeBytes(Cfg.DtcmBytes),
      .BaseAddr (Cfg.DtcmBase),
      .ErrSrc   (ib_pkg::ESRC_DTCM)
  ) u_dtcm (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_a_valid_i    (dp_core_a.valid),
      .core_a_req_i      (dp_core_a.req),
      .core_a_gnt_o      (dp_core_a.gnt),
      .core_a_rsp_valid_o(dp_core_a.rsp_valid),
      .core_a_rsp_o      (dp_core_a.rsp),
      .core_b_valid_i    (dp_core_b.valid),
      .core_b_req_i      (dp_core_b.req),
      .core_b_gnt_o      (dp_core_b.gnt),
      .core_b_rsp_valid_o(dp_core_b.rsp_valid),
      .core_b_rsp_o      (dp_core_b.rsp),
      .drain_valid_i     (dp_drain.valid),
      .drain_req_i       (dp_drain.req),
      .drain_gnt_o       (dp_drain.gnt),
      .axi_valid_i       (dp_axi.valid),
      .axi_req_i         (dp_axi.req),
      .axi_gnt_o         (dp_axi.gnt),
      .axi_rsp_valid_o   (dp_axi.rsp_valid),
      .axi_rsp_o         (dp_axi.rsp),
      .axi_wr_err_o      (dp_axi.wr_err),
      .scrub_valid_i     (dp_scrub.valid),
      .scrub_req_i       (dp_scrub.req),
      .scrub_gnt_o       (dp_scrub.gnt),
      .scrub_rsp_valid_o (dp_scrub.rsp_valid),
      .scrub_rsp_o       (dp_scrub.rsp),
      .starve_limit_i    (starve_limit),
      .scrub_limit_i     (scrub_starve_limit),
      .err_valid_o       (derr.err_valid),
      .err_o             (derr.err),
      .inject_arm_i      (derr.inject_arm),
      .inject_mask_i     (derr.inject_mask),
      .inject_done_o     (derr.inject_done),
      .core_a_dbl_i      (1'b0),
      .core_a_dbl_gnt_o  (),
      .core_a_rsp_hi_o   (),
      .data_drop_i       (derr.data_drop),
      .data_stale_o      (derr.data_stale)
  );

  // ---------------------------------------------------------------------------------------------
  // Back door into the RAM macro models (path documented by the TCM chapter and the RAM wrapper)
  // ---------------------------------------------------------------------------------------------
  logic               bd_req;  // toggles for each access
  logic               bd_ack;  // toggles when it is done
  int unsigned        bd_tcm;
  int unsigned        bd_bank;
  int unsigned        bd_half;
  int unsigned        bd_row;
  bit                 bd_write;
  logic        [38:0] bd_code;

  class tb_tcm_backdoor extends ib_tcm_backdoor;
    virtual task access (int unsigned tcm, int unsigned bank, int unsigned half, int unsigned row,
                         bit write, bit [38:0] code);
      bd_tcm   = tcm;
      bd_bank  = bank;
      bd_half  = half;
      bd_row   = row;
      bd_write = write;
      bd_code  = code;
      bd_req   = !bd_req;
      @(bd_ack);
    endtask
  endclass

  for (genvar gb = 0; gb < 2; gb++) begin : g_bd_bank
    for (genvar gh = 0; gh < 2; gh++) begin : g_bd_half
      for (genvar gr = 0; gr < IRows; gr++) begin : g_bd_itcm
        always @(bd_req) begin
          if (bd_tcm == 0 && bd_bank == gb && bd_half == gh && bd_row / IMacroDepth == gr) begin
            if (bd_write) begin
              u_itcm.g_bank[gb].u_bank.g_half[gh].u_ram.g_macro.g_row[gr].g_col[0].g_m.u_macro
                  .mem[bd_row%IMacroDepth][38:0] = bd_code;
            end else begin
              u_itcm.g_bank[gb].u_bank.g_half[gh].u_ram.g_macro.g_row[gr].g_col[0].g_m.u_macro
                  .mem[bd_row%IMacroDepth][38:0] ^= bd_code;
            end
            bd_ack = !bd_ack;
          end
        end
      end
      for (genvar gr = 0; gr < DRows; gr++) begin : g_bd_dtcm
        always @(bd_req) begin
          if (bd_tcm == 1 && bd_bank == gb && bd_half == gh && bd_row / DMacroDepth == gr) begin
            if (bd_write) begin
              u_dtcm.g_bank[gb].u_bank.g_half[gh].u_ram.g_macro.g_row[gr].g_col[0].g_m.u_macro
                  .mem[bd_row%DMacroDepth][38:0] = bd_code;
            end else begin
              u_dtcm.g_bank[gb].u_bank.g_half[gh].u_ram.g_macro.g_row[gr].g_col[0].g_m.u_macro
                  .mem[bd_row%DMacroDepth][38:0] ^= bd_code;
            end
            bd_ack = !bd_ack;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  ib_hsiao_model code;
  tb_tcm_backdoor backdoor;
  ib_tcm_grant_log glog;
  ib_axi_mem_model amem;
  ib_tcm_ref ref_i;
  ib_tcm_ref ref_d;
  ib_axi_master master;
  ib_tcm_requester rq[8];  // ITCM core A, core B, drain, scrub; DTCM the same
  bit axi_traffic;  // the random AXI burst generator runs
  int unsigned axi_write_pct;
  int unsigned resets_done;

  localparam int unsigned RqIA = 0;
  localparam int unsigned RqIB = 1;
  localparam int unsigned RqID = 2;
  localparam int unsigned RqIS = 3;
  localparam int unsigned RqDA = 4;
  localparam int unsigned RqDB = 5;
  localparam int unsigned RqDD = 6;
  localparam int unsigned RqDS = 7;

  initial begin : watchdog
    #20ms;
    tb_fail(Name, "watchdog");
  end

  // Per-cycle checks of both TCMs and of the DMA write notification, in a fixed order.
  task automatic check_loop();
    forever begin
      @(negedge clk);
      if (rst_n) begin
        if (derr.dma_wr_valid !== glog.dma_exp
            || (glog.dma_exp && derr.dma_wr.addr !== glog.dma_addr)) begin
          tb_fail(Name, $sformatf(
                  "dma_wr_valid_o %b addr %h, expected %b %h",
                  derr.dma_wr_valid,
                  derr.dma_wr.addr,
                  glog.dma_exp,
                  glog.dma_addr
                  ));
        end
      end
      glog.dma_exp = 1'b0;
      ref_i.step();
      ref_d.step();
    end
  endtask

  task automatic axi_generator();
    forever begin
      if (axi_traffic) begin
        master.issue_random($urandom_range(99) < axi_write_pct);
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // Changes the limit just after a clock edge: the reference uses it from the next falling edge
  // on, the controller from the next rising edge on.
  task automatic set_starve_limit(int unsigned n);
    @(posedge clk);
    #1;
    starve_limit       = 8'(n);
    ref_i.starve_limit = n;
    ref_d.starve_limit = n;
  endtask

  // Starvation bound of the AXI slave and the drain (TCM chapter, starvation counters):
  // max(limit, 1) lost cycles, then at most six more; lock cycles are not counted.
  function automatic int unsigned starve_bound(int unsigned n);
    return ((n == 0) ? 1 : n) + 6;
  endfunction

  function automatic void set_starve_bounds(int unsigned bound);
    ref_i.axi_wait_limit   = bound;
    ref_d.axi_wait_limit   = bound;
    ref_i.drain_wait_limit = bound;
    ref_d.drain_wait_limit = bound;
  endfunction

  // Changes the limit with the bounds checked: a request already waiting when the limit changes
  // may take the larger of both bounds.
  task automatic change_starve_limit(int unsigned n);
    int unsigned old_bound;
    int unsigned new_bound;
    old_bound = ref_i.axi_wait_limit;
    new_bound = starve_bound(n);
    set_starve_bounds((old_bound > new_bound) ? old_bound : new_bound);
    set_starve_limit(n);
    repeat (20) @(posedge clk);
    set_starve_bounds(new_bound);
  endtask

  task automatic traffic_off();
    foreach (rq[i]) begin
      rq[i].rate_pct = 0;
      rq[i].lock_pct = 0;
    end
    axi_traffic = 1'b0;
  endtask

  task automatic wait_quiet();
    int unsigned n;
    n = 0;
    while (!master.idle() || rq_busy()) begin
      @(posedge clk);
      n++;
      if (n > 200000) tb_fail(Name, "AXI or requester traffic did not finish");
    end
    repeat (8) @(posedge clk);
  endtask

  function automatic bit rq_busy();
    foreach (rq[i]) if (rq[i].vif.valid || rq[i].directed.size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Copies the model's view of the AXI windows into the AXI-level model.
  task automatic seed_axi_model(ib_tcm_ref t);
    for (int unsigned w = 0; w < t.mem.words / 2; w++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (t.mem.is_known(w, h) && t.mem.errs(w, h) < 2) begin
          bit [31:0] d;
          d = t.mem.read_data(w, h);
          for (int unsigned i = 0; i < 4; i++) begin
            amem.seed(t.base + 8 * w + 4 * h + i, d[8*i+:8]);
          end
        end
      end
    end
  endtask

  task automatic reset_under_traffic();
    int unsigned n_i;
    int unsigned n_d;
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    master.flush();
    glog.clear();
    repeat (3) @(posedge clk);
    ref_i.refill_unknown(n_i);
    ref_d.refill_unknown(n_d);
    seed_axi_model(ref_i);
    seed_axi_model(ref_d);
    @(posedge clk);
    #2;
    rst_n = 1'b1;
    resets_done++;
    $display("tcm: reset in traffic at %0t, %0d + %0d words rewritten", $time, n_i, n_d);
  endtask

  // Random traffic from every requester.
  task automatic phase_random(int unsigned cycles);
    int unsigned limits[5] = '{0, 1, 2, 3, 6};
    rq[RqIA].rate_pct      = 40;  // fetch
    rq[RqIA].out_pct       = 5;  // the data port's unused EX reads outside the window
    rq[RqDA].out_pct       = 5;
    rq[RqIB].rate_pct      = 30;  // loads from ITCM
    rq[RqID].rate_pct      = 15;  // stores into ITCM
    rq[RqID].write_pct     = 100;
    rq[RqIS].rate_pct      = 3;
    rq[RqIS].write_pct     = 30;
    rq[RqDA].rate_pct      = 50;
    rq[RqDA].write_pct     = 25;
    rq[RqDA].lock_pct      = 5;
    rq[RqDB].rate_pct      = 10;
    rq[RqDD].rate_pct      = 30;
    rq[RqDD].write_pct     = 100;
    rq[RqDS].rate_pct      = 3;
    rq[RqDS].write_pct     = 30;
    master.zero_wait       = 1'b0;
    master.gap_pct         = 20;
    master.b_ready_pct     = 60;
    master.r_ready_pct     = 60;
    axi_write_pct          = 50;
    axi_traffic            = 1'b1;
    ref_i.inject_per_mille = 8;
    ref_d.inject_per_mille = 8;
    for (int unsigned c = 0; c < cycles; c += 500) begin
      change_starve_limit(limits[$urandom_range(4)]);
      master.b_ready_pct = 20 + $urandom_range(80);
      master.r_ready_pct = 20 + $urandom_range(80);
      repeat (480) @(posedge clk);
      if (c / 500 == (cycles / 500) / 3 || c / 500 == (2 * (cycles / 500)) / 3) begin
        reset_under_traffic();
      end
    end
    traffic_off();
    rq[RqIA].out_pct       = 0;
    rq[RqDA].out_pct       = 0;
    ref_i.inject_per_mille = 0;
    ref_d.inject_per_mille = 0;
    wait_quiet();
    set_starve_bounds(0);
  endtask

  function automatic ib_pkg::ib_tcm_req_t mk_req(bit [31:0] a, bit we, bit [7:0] be, bit lock);
    ib_pkg::ib_tcm_req_t r;
    r.addr  = a;
    r.we    = we;
    r.be    = be;
    r.wdata = {$urandom(), $urandom()};
    r.lock  = lock;
    return r;
  endfunction

  task automatic inject(ib_tcm_ref t, int unsigned word, int unsigned h, int unsigned nbits);
    bit          [38:0] mask;
    int unsigned        b0;
    int unsigned        b1;
    b0 = $urandom_range(38);
    do b1 = $urandom_range(38); while (b1 == b0);
    mask = 39'd1 << b0;
    if (nbits == 2) mask |= 39'd1 << b1;
    // Start from a clean word: earlier random injections may have left a flip in it.
    if (t.mem.errs(word, h) != 0) begin
      bit [31:0] d;
      d = $urandom();
      t.backdoor(word, h, 1'b1, code.encode(d));
      t.mem.set_half(word, h, d);
    end
    t.backdoor(word, h, 1'b0, mask);
    t.mem.inject(word, h, mask);
  endtask

  // Directed error cases; the checks are those of the references and the AXI master.
  task automatic phase_errors();
    int unsigned w;
    ib_axi_burst t;
    for (int unsigned k = 0; k < 8; k++) begin
      // Drain partial write over a double error: dropped (fatal); core A read: uncorrectable.
      w = ref_d.mem.words / 2 + $urandom_range(ref_d.mem.words / 2 - 1);
      inject(ref_d, w, 0, 2);
      rq[RqDD].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b1, 8'h01, 1'b0));
      rq[RqDA].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b0, 8'h00, 1'b0));
      wait_quiet();
      // Drain partial write over a single error: corrected merge.
      w = ref_d.mem.words / 2 + $urandom_range(ref_d.mem.words / 2 - 1);
      inject(ref_d, w, 1, 1);
      rq[RqDD].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b1, 8'h30, 1'b0));
      rq[RqDA].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b0, 8'h00, 1'b0));
      wait_quiet();
      // Data-port reads outside the window, of a word with a single and of one with a double
      // error (the word of the address's offset bits): no event, no write-back; the reads of
      // the words in the window after them report both errors.
      w = $urandom_range(ref_d.mem.words - 1);
      inject(ref_d, w, k % 2, 1 + k % 2);
      rq[RqDA].directed.push_back(mk_req(rq[RqDA].out_addr(ref_d.base + 8 * w), 1'b0, 8'h00, 1'b0));
      rq[RqDA].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b0, 8'h00, 1'b0));
      w = $urandom_range(ref_i.mem.words - 1);
      inject(ref_i, w, k % 2, 2 - k % 2);
      rq[RqIA].directed.push_back(mk_req(rq[RqIA].out_addr(ref_i.base + 8 * w), 1'b0, 8'h00, 1'b0));
      rq[RqIA].directed.push_back(mk_req(ref_i.base + 8 * w, 1'b0, 8'h00, 1'b0));
      wait_quiet();
      // A data-port read outside the window, then a drain write to the word of its offset bits
      // (in the drain's window): the stale flag rises (core A is granted first).
      w = ref_i.mem.words / 2 + $urandom_range(ref_i.mem.words / 2 - 1);
      rq[RqIA].directed.push_back(mk_req(rq[RqIA].out_addr(ref_i.base + 8 * w), 1'b0, 8'h00, 1'b0));
      rq[RqID].directed.push_back(mk_req(ref_i.base + 8 * w, 1'b1, 8'hff, 1'b0));
      wait_quiet();
      // Two events in one cycle: single errors in both halves, one read (both reported).
      w = $urandom_range(ref_i.mem.words - 1);
      inject(ref_i, w, 0, 1);
      inject(ref_i, w, 1, 1);
      rq[RqIB].directed.push_back(mk_req(ref_i.base + 8 * w, 1'b0, 8'h00, 1'b0));
      wait_quiet();
      // Core A AMO over a double error: locked read, then the write (dropped if partial).
      w = ref_d.mem.words / 2 + $urandom_range(ref_d.mem.words / 2 - 1);
      inject(ref_d, w, 1, 2);
      rq[RqDA].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b0, 8'h00, 1'b1));
      rq[RqDA].directed.push_back(mk_req(ref_d.base + 8 * w, 1'b1, 8'hc0, 1'b0));
      wait_quiet();
      // AXI: narrow write into a half with a double error (SLVERR on B), reads of that word.
      w = $urandom_range(ref_d.mem.words / 2 - 1);
      inject(ref_d, w, 1, 2);
      t = master.make_burst(1'b1, ref_d.base + 8 * w + 4 + $urandom_range(3), 8'd0, 3'd0,
                            ib_pkg::AXI_BURST_INCR);
      master.fill_write(t, 1'b1);
      master.issue(t);
      wait_quiet();
      t = master.make_burst(1'b0, ref_d.base + 8 * w, 8'd0, 3'($clog2(BusBytes)),
                            ib_pkg::AXI_BURST_INCR);
      master.issue(t);
      t = master.make_burst(1'b0, ref_d.base + 8 * w + 4, 8'd0, 3'd2, ib_pkg::AXI_BURST_INCR);
      master.issue(t);
      t = master.make_burst(1'b0, ref_d.base + 8 * w, 8'd0, 3'd2, ib_pkg::AXI_BURST_INCR);
      master.issue(t);
      wait_quiet();
    end
  endtask

  // Full-strobe INCR writes into the DTCM, zero-wait master, core idle.
  task automatic phase_dma_throughput(int unsigned beats, int unsigned len);
    int unsigned        cycles;
    real                rate;
    bit          [31:0] a;
    traffic_off();
    set_starve_limit(Cfg.TcmStarveReset);
    master.zero_wait       = 1'b1;
    master.max_outstanding = 8;
    wait_quiet();
    master.measure        = 1'b1;
    master.w_window_beats = 0;
    a                     = ref_d.base;
    for (int unsigned n = 0; n < beats; n += len + 1) begin
      ib_axi_burst t;
      t = master.make_burst(1'b1, a, 8'(len), 3'($clog2(BusBytes)), ib_pkg::AXI_BURST_INCR);
      master.fill_write(t, 1'b1);
      master.issue(t);
      a = a + (len + 1) * BusBytes;
      if (a + (len + 1) * BusBytes > ref_d.base + ref_d.size_bytes / 2) a = ref_d.base;
    end
    wait_quiet();
    master.measure = 1'b0;
    cycles         = int'((master.w_last - master.w_first) / 10) + 1;
    rate           = real'(master.w_window_beats) / real'(cycles);
    $write("tcm: DMA write throughput %0.3f beats/cycle (%0d beats of %0d bits in %0d ", rate,
           master.w_window_beats, DataW, cycles);
    $display("cycles, %0d-beat bursts)", len + 1);
    if (master.w_window_beats < beats) tb_fail(Name, "throughput window too short");
    if (DataW == 64 && rate < 0.9) begin
      tb_fail(Name, $sformatf("DMA write throughput %0.3f beats/cycle below 0.9", rate));
    end
    master.zero_wait       = 1'b0;
    master.max_outstanding = 6;
  endtask

  // Continuous DMA into the DTCM with core A loads, stores and AMOs and the drain: every core A
  // request must be granted within three cycles (the requirement is four), every drain and AXI
  // request within the starvation bound.
  task automatic phase_core_wait(int unsigned cycles);
    traffic_off();
    set_starve_limit(Cfg.TcmStarveReset);
    wait_quiet();
    ref_d.max_wait[ib_tcm_ref::PCoreA] = 0;
    ref_d.max_wait[ib_tcm_ref::PDrain] = 0;
    ref_d.max_wait[ib_tcm_ref::PAxi]   = 0;
    ref_d.core_wait_limit              = 3;
    ref_d.max_drain_req_wait           = 0;
    set_starve_bounds(starve_bound(Cfg.TcmStarveReset));
    rq[RqDA].rate_pct  = 60;
    rq[RqDA].write_pct = 30;
    rq[RqDA].lock_pct  = 5;
    rq[RqDD].rate_pct  = 30;
    rq[RqDD].write_pct = 100;
    master.zero_wait   = 1'b1;
    fork
      begin
        // DMA: full-strobe writes with some partial-strobe beats (read-modify-write).
        bit [31:0] a;
        a = ref_d.base;
        repeat (cycles / 16) begin
          ib_axi_burst t;
          t = master.make_burst(1'b1, a, 8'd15, 3'($clog2(BusBytes)), ib_pkg::AXI_BURST_INCR);
          master.fill_write(t, $urandom_range(3) != 0);
          master.issue(t);
          a = a + 16 * BusBytes;
          if (a + 16 * BusBytes > ref_d.base + ref_d.size_bytes / 2) a = ref_d.base;
        end
      end
    join
    traffic_off();
    wait_quiet();
    ref_d.core_wait_limit = 0;
    set_starve_bounds(0);
    master.zero_wait = 1'b0;
    $write("tcm: under continuous DMA: max wait core A %0d, drain %0d, AXI %0d cycles (%0d ",
           ref_d.max_wait[ib_tcm_ref::PCoreA], ref_d.max_wait[ib_tcm_ref::PDrain],
           ref_d.max_wait[ib_tcm_ref::PAxi], ref_d.grants[ib_tcm_ref::PCoreA]);
    $display("core A grants, %0d drain grants, %0d drain starvation grants)",
             ref_d.grants[ib_tcm_ref::PDrain], ref_d.starve_wins_drain);
  endtask

  // Saturating core traffic: the AXI slave and the drain must still be served within the
  // starvation bound, DTCM core A (no core B there) within three cycles.
  task automatic phase_axi_progress(int unsigned cycles);
    int unsigned limits[3] = '{1, 2, 5};
    int unsigned done0;
    traffic_off();
    wait_quiet();
    done0                              = master.writes_done + master.reads_done;
    ref_i.max_axi_req_wait             = 0;
    ref_d.max_axi_req_wait             = 0;
    ref_i.max_wait[ib_tcm_ref::PAxi]   = 0;
    ref_d.max_wait[ib_tcm_ref::PAxi]   = 0;
    ref_i.max_drain_req_wait           = 0;
    ref_d.max_drain_req_wait           = 0;
    ref_d.max_wait[ib_tcm_ref::PCoreA] = 0;
    ref_d.core_wait_limit              = 3;
    rq[RqIA].rate_pct                  = 100;
    rq[RqIB].rate_pct                  = 100;
    rq[RqDA].rate_pct                  = 100;
    rq[RqDA].write_pct                 = 30;
    rq[RqDA].lock_pct                  = 5;
    rq[RqDD].rate_pct                  = 100;
    rq[RqDD].write_pct                 = 100;
    rq[RqID].rate_pct                  = 100;
    rq[RqID].write_pct                 = 100;
    master.zero_wait                   = 1'b0;
    master.gap_pct                     = 0;
    master.b_ready_pct                 = 100;
    master.r_ready_pct                 = 100;
    axi_write_pct                      = 50;
    axi_traffic                        = 1'b1;
    for (int unsigned c = 0; c < cycles; c += 1000) begin
      change_starve_limit(limits[$urandom_range(2)]);
      repeat (980) @(posedge clk);
    end
    traffic_off();
    wait_quiet();
    set_starve_bounds(0);
    ref_d.core_wait_limit = 0;
    $write("tcm: under saturating core traffic: %0d AXI bursts done, max AXI wait per ",
           master.writes_done + master.reads_done - done0);
    $display("request ITCM %0d, DTCM %0d, per port ITCM %0d, DTCM %0d", ref_i.max_axi_req_wait,
             ref_d.max_axi_req_wait, ref_i.max_wait[ib_tcm_ref::PAxi],
             ref_d.max_wait[ib_tcm_ref::PAxi]);
    $display(
        "tcm: under saturating core traffic: max drain wait ITCM %0d, DTCM %0d, core A DTCM %0d",
        ref_i.max_drain_req_wait, ref_d.max_drain_req_wait, ref_d.max_wait[ib_tcm_ref::PCoreA]);
    if (master.writes_done + master.reads_done - done0 < cycles / 200) begin
      tb_fail(Name, "AXI made too little progress under core traffic");
    end
  endtask

  // Error injection port: arm with a one- or two-bit mask, let a directed write carry it, keep
  // the arm a few cycles after the done pulse, then read the word back (the reference applies
  // the flips to its model and checks the responses and events).
  task automatic phase_inject(int unsigned n);
    traffic_off();
    wait_quiet();
    for (int unsigned k = 0; k < n; k++) begin
      ib_tcm_ref                   t;
      virtual ib_tcm_err_if        e;
      int unsigned                 rqi;
      int unsigned                 w;
      int unsigned                 b0;
      int unsigned                 b1;
      bit                   [38:0] mask;
      bit                   [ 7:0] be;
      int unsigned                 guard;
      t = (k % 2 == 0) ? ref_d : ref_i;
      if (k % 2 == 0) e = derr;
      else e = ierr;
      rqi = (k % 2 == 0) ? ((k % 4 == 0) ? RqDA : RqDD) : ((k % 4 == 1) ? RqID : RqIB);
      // The upper half of each TCM: the core and drain write window.
      w   = t.mem.words / 2 + $urandom_range(t.mem.words / 2 - 1);
      b0  = $urandom_range(38);
      do b1 = $urandom_range(38); while (b1 == b0);
      mask = 39'd1 << b0;
      if (k % 3 == 2) mask |= 39'd1 << b1;
      // Full word, one full half, or a partial half (merged in the second cycle).
      case (k % 5)
        0:       be = 8'hff;
        1:       be = 8'hf0;
        2:       be = 8'h0f;
        3:       be = 8'h06;
        default: be = 8'h30;
      endcase
      @(posedge clk);
      #1;
      e.inject_mask = mask;
      e.inject_arm  = 1'b1;
      rq[rqi].directed.push_back(mk_req(t.base + 8 * w, 1'b1, be, 1'b0));
      guard = 0;
      while (e.inject_done !== 1'b1) begin
        @(posedge clk);
        guard++;
        if (guard > 1000) tb_fail(Name, "injection not applied");
      end
      repeat (3) @(posedge clk);
      #1;
      e.inject_arm = 1'b0;
      wait_quiet();
      rq[(k%2==0)?RqDA : RqIB].directed.push_back(mk_req(t.base + 8 * w, 1'b0, 8'h00, 1'b0));
      wait_quiet();
    end
  endtask

  task automatic require(bit cond, string what);
    if (!cond) tb_fail(Name, {"not exercised: ", what});
  endtask

  initial begin : main
    int unsigned           random_cycles;
    virtual ib_tcm_port_if ivp           [5];
    virtual ib_tcm_port_if dvp           [5];
    // Power-on reset: a falling edge at once, so the asynchronous reset of every flop applies
    // before the backdoor load and the first clock edge (a reset that starts low has no edge).
    rst_n = 1'b1;
    #1;
    rst_n              = 1'b0;
    starve_limit       = Cfg.TcmStarveReset;
    scrub_starve_limit = 8'(ScrubStarve);
    ierr.inject_arm    = 1'b0;
    ierr.inject_mask   = '0;
    derr.inject_arm    = 1'b0;
    derr.inject_mask   = '0;
    bd_req             = 1'b0;
    bd_ack             = 1'b0;
    axi_traffic        = 1'b0;
    resets_done        = 0;
    random_cycles      = (Cfg.DtcmBytes > 16384) ? 30000 : 20000;
    code               = new();
    glog               = new();
    amem               = new();
    glog.clear();
    ref_i = new("ITCM", 0, ib_pkg::ESRC_ITCM, Cfg.ItcmBase, Cfg.ItcmBytes, code, glog);
    ref_d = new("DTCM", 1, ib_pkg::ESRC_DTCM, Cfg.DtcmBase, Cfg.DtcmBytes, code, glog);
    ivp = '{ip_core_a, ip_core_b, ip_drain, ip_axi, ip_scrub};
    dvp = '{dp_core_a, dp_core_b, dp_drain, dp_axi, dp_scrub};
    ref_i.vport = ivp;
    ref_d.vport = dvp;
    ref_i.verr = ierr;
    ref_d.verr = derr;
    ref_i.scrub_starve_limit = ScrubStarve;
    ref_d.scrub_starve_limit = ScrubStarve;
    ref_i.scrub_wait_limit = ScrubStarve + 7;
    ref_d.scrub_wait_limit = ScrubStarve + 7;
    backdoor = new();
    ref_i.bd = backdoor;
    ref_d.bd = backdoor;
    rq[RqIA] = new("ITCM core A", ip_core_a, ierr, Cfg.ItcmBase, Cfg.ItcmBytes);
    rq[RqIB] = new("ITCM core B", ip_core_b, ierr, Cfg.ItcmBase, Cfg.ItcmBytes);
    rq[RqID] = new("ITCM drain", ip_drain, ierr, Cfg.ItcmBase, Cfg.ItcmBytes);
    rq[RqIS] = new("ITCM scrub", ip_scrub, ierr, Cfg.ItcmBase, Cfg.ItcmBytes);
    rq[RqDA] = new("DTCM core A", dp_core_a, derr, Cfg.DtcmBase, Cfg.DtcmBytes);
    rq[RqDB] = new("DTCM core B", dp_core_b, derr, Cfg.DtcmBase, Cfg.DtcmBytes);
    rq[RqDD] = new("DTCM drain", dp_drain, derr, Cfg.DtcmBase, Cfg.DtcmBytes);
    rq[RqDS] = new("DTCM scrub", dp_scrub, derr, Cfg.DtcmBase, Cfg.DtcmBytes);
    rq[RqIS].full_word_writes = 1'b1;
    rq[RqDS].full_word_writes = 1'b1;
    amem.win_lo.push_back(Cfg.ItcmBase);
    amem.win_hi.push_back(Cfg.ItcmBase + Cfg.ItcmBytes / 2);
    amem.win_lo.push_back(Cfg.DtcmBase);
    amem.win_hi.push_back(Cfg.DtcmBase + Cfg.DtcmBytes / 2);
    master = new(axi, derr, BusBytes, Cfg.ItcmBase, Cfg.ItcmBytes, Cfg.DtcmBase, Cfg.DtcmBytes,
                 glog, amem);
    foreach (rq[i]) begin
      automatic int unsigned k = i;
      fork
        rq[k].run();
      join_none
    end
    master.run();
    // Contents: every word written with clean random data by the back door.
    #1;
    // (time advances between words: each back-door access is a scheduler iteration)
    for (int unsigned wd = 0; wd < ref_i.mem.words; wd++) begin
      ref_i.fill_word(wd);
      if (wd % 64 == 63) #1;
    end
    for (int unsigned wd = 0; wd < ref_d.mem.words; wd++) begin
      ref_d.fill_word(wd);
      if (wd % 64 == 63) #1;
    end
    seed_axi_model(ref_i);
    seed_axi_model(ref_d);
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    fork
      check_loop();
      axi_generator();
    join_none

    phase_random(random_cycles);
    $display("tcm: random phase done at %0t", $time);
    phase_errors();
    phase_dma_throughput(4352, 15);
    phase_dma_throughput(4352, 255);
    phase_core_wait(8000);
    phase_axi_progress(8000);
    phase_inject(40);

    $display("tcm: ITCM grants A %0d B %0d drain %0d AXI %0d scrub %0d, RMW %0d, starve wins %0d",
             ref_i.grants[0], ref_i.grants[1], ref_i.grants[2], ref_i.grants[3], ref_i.grants[4],
             ref_i.rmw_grants, ref_i.starve_wins);
    $write("tcm: DTCM grants A %0d B %0d drain %0d AXI %0d scrub %0d, RMW %0d, starve wins ",
           ref_d.grants[0], ref_d.grants[1], ref_d.grants[2], ref_d.grants[3], ref_d.grants[4],
           ref_d.rmw_grants);
    $display("%0d, locked reads %0d", ref_d.starve_wins, ref_d.locked_reads);
    $display("tcm: scrub starvation wins %0d, longest scrub wait %0d / %0d cycles (bound %0d)",
             ref_i.scrub_starve_wins + ref_d.scrub_starve_wins, ref_i.max_scrub_req_wait,
             ref_d.max_scrub_req_wait, ScrubStarve + 7);
    $write("tcm: responses checked %0d, injected single %0d double %0d, corr %0d uncorr ",
           ref_i.rsp_checked + ref_d.rsp_checked, ref_i.injected_single + ref_d.injected_single,
           ref_i.injected_double + ref_d.injected_double, ref_i.corr_seen + ref_d.corr_seen);
    $display("%0d, dropped merges %0d, events %0d (%0d cycles with two or more)",
             ref_i.uncorr_seen + ref_d.uncorr_seen, ref_i.dropped_merges + ref_d.dropped_merges,
             ref_i.events_checked + ref_d.events_checked, ref_i.lost_checked + ref_d.lost_checked);
    $write("tcm: AXI writes %0d reads %0d, W beats %0d, R beats %0d, beats paired %0d, ",
           master.writes_done, master.reads_done, master.w_beats, master.r_beats,
           master.beats_paired);
    $write("SLVERR %0d, DECERR %0d, AXI-model bytes checked %0d, W before AW %0d, resets ",
           master.slverr_seen, master.decerr_seen, amem.bytes_checked, master.w_before_aw);
    $display("%0d", resets_done);
    $display("tcm: write-backs loaded %0d, written %0d, cancelled %0d, not queued %0d; %s %0d",
             ref_i.fix_loads + ref_d.fix_loads, ref_i.fix_writes + ref_d.fix_writes,
             ref_i.fix_cancels + ref_d.fix_cancels, ref_i.fix_skipped + ref_d.fix_skipped,
             "injections through the port", ref_i.inj_applied + ref_d.inj_applied);
    $display("tcm: data-port stale flag raised %0d times (ITCM %0d, DTCM %0d)",
             ref_i.stale_sets + ref_d.stale_sets, ref_i.stale_sets, ref_d.stale_sets);
    require(ref_i.stale_sets > 0 && ref_d.stale_sets > 0, "data-port stale flag");
    $display("tcm: dropped data-port reads %0d, of which %0d with an event or write-back withheld",
             ref_i.drops + ref_d.drops, ref_i.drop_withheld + ref_d.drop_withheld);
    require(ref_i.drop_withheld + ref_d.drop_withheld > 0, "dropped read with an error");
    $display("tcm: data-port reads outside the window %0d (ITCM %0d, DTCM %0d), %0d %s",
             ref_i.out_reads + ref_d.out_reads, ref_i.out_reads, ref_d.out_reads,
             ref_i.out_withheld + ref_d.out_withheld, "of a word with an error");
    require(ref_i.out_withheld > 0 && ref_d.out_withheld > 0,
            "read outside the window of a word with an error");
    $display("tcm: write data checked at the bank inputs in %0d cycles (%0d with a read granted)",
             ref_i.wsel_checked + ref_d.wsel_checked, ref_i.wsel_read + ref_d.wsel_read);
    require(ref_i.wsel_read + ref_d.wsel_read > 0, "write data selected while a read is granted");
    require(ref_i.fix_writes + ref_d.fix_writes > 0, "write-back of a corrected read");
    require(ref_i.inj_applied + ref_d.inj_applied >= 40, "injection through the port");
    require(ref_i.starve_wins + ref_d.starve_wins > 0, "starvation win");
    require(ref_i.starve_wins_drain + ref_d.starve_wins_drain > 0, "drain starvation win");
    require(ref_i.turn_wins + ref_d.turn_wins > 0, "starvation grant with both starving");
    require(ref_i.hold_core_wins + ref_d.hold_core_wins > 0, "core grant in a hold cycle");
    require(ref_d.locked_reads > 0, "locked read");
    require(ref_i.rmw_grants + ref_d.rmw_grants > 0, "read-modify-write");
    require(ref_i.injected_single + ref_d.injected_single > 0, "single-bit injection");
    require(ref_i.injected_double + ref_d.injected_double > 0, "double-bit injection");
    require(ref_i.corr_seen + ref_d.corr_seen > 0, "corrected read");
    require(ref_i.uncorr_seen + ref_d.uncorr_seen > 0, "uncorrectable read");
    require(ref_i.dropped_merges + ref_d.dropped_merges > 0, "dropped merge");
    require(ref_i.lost_checked + ref_d.lost_checked > 0, "two events in one cycle");
    require(ref_i.scrub_starve_wins + ref_d.scrub_starve_wins > 0, "scrub starvation win");
    require(master.w_before_aw > 0, "W beat before its AW");
    require(master.slverr_seen > 0, "SLVERR");
    require(master.decerr_seen > 0, "DECERR");
    require(amem.bytes_checked > 1000, "AXI-level data checks");
    require(resets_done == 2, "resets in traffic");
    tb_pass(Name);
    $finish;
  end

endmodule : tb_tcm
