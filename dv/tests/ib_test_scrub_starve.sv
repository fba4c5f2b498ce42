// ib_test_scrub_starve: forward progress of the background scrubbers under a requester that
// takes their bank in every cycle, with program scrub_starve (scrubber starvation limit 8, one
// read per cycle). While the program runs, the test streams FIXED DMA bursts of 16 beats from a
// zero-wait master: writes to one DTCM word (bank 1) and reads of one ITCM word (bank 0), so the
// AXI slave, which wins over a scrubber, requests that bank in every cycle. Measured per TCM from
// the scrubber's request and grant at the controller: the longest wait of a scrub read (cycles
// from its request to its grant), the words read during the stream and the DMA beat rate.
// Required: every scrub read granted within limit + 6 cycles (the starvation bound of the TCM
// chapter) and scrub reads of the hammered bank during the stream; the DMA write rate is
// printed (the scrubber takes the bank once per starvation period).
class ib_test_scrub_starve extends ib_test_base;

  localparam int unsigned Limit = 8;  // TCM_SCRUB_STARVE written by the program
  localparam int unsigned Bound = Limit + 6;

  bit stop_dma;
  bit streaming;
  int unsigned max_wait[2];
  int unsigned cur_wait[2];
  int unsigned n_gnt[2];  // scrub reads granted while streaming
  int unsigned n_gnt_hot[2];  // ... of the hammered bank
  longint unsigned t_first;
  longint unsigned t_last;

  function new(ib_tb_vifs vifs);
    super.new("scrub_starve", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
    env.dma_sb.check_reads = 1'b0;
  endfunction

  task monitor();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      for (int t = 0; t < 2; t++) begin
        if (vifs.probe.scrub_valid[t] === 1'b1) begin
          cur_wait[t]++;
          if (vifs.probe.scrub_gnt[t] === 1'b1) begin
            // Wait in cycles before the grant (0: granted in the request cycle).
            if (streaming && cur_wait[t] - 1 > max_wait[t]) max_wait[t] = cur_wait[t] - 1;
            if (streaming) begin
              n_gnt[t]++;
              if (vifs.probe.scrub_bank[t] == 1'(t)) n_gnt_hot[t]++;
            end
            cur_wait[t] = 0;
          end
        end else begin
          cur_wait[t] = 0;
        end
      end
    end
  endtask

  // FIXED bursts of 16 beats, back to back: bank 1 of the DTCM (writes), bank 0 of the ITCM
  // (reads).
  task stream(bit is_write, bit [31:0] addr);
    int unsigned bus = vifs.axi_s.bus_bytes;
    int unsigned b = 0;
    while (!stop_dma) begin
      ib_axi_pkg::ib_axi_txn t = new();
      t.is_write = is_write;
      t.id       = is_write ? 4'h1 : 4'h2;
      t.addr     = addr;
      t.len      = 8'd15;
      t.size     = 3'($clog2(bus));
      t.burst    = ib_pkg::AXI_BURST_FIXED;
      if (is_write) begin
        for (int unsigned i = 0; i < 16; i++) begin
          t.data.push_back({$urandom, $urandom});
          t.strb.push_back(8'((1 << bus) - 1));
        end
        env.dma.drv.queue_write(t);
      end else begin
        env.dma.drv.queue_read(t);
      end
      b++;
      // Keep a few bursts queued: the stream has no gap.
      while (!stop_dma && env.dma.drv.n_done + 12 < 2 * b) clks(1);
    end
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit                 ok;
    bit          [31:0] waddr;
    bit          [31:0] raddr;
    real                rate;
    reset_dut();
    img = load_program("scrub_starve");
    if (errors.size() != 0) return;
    // A DTCM word in bank 1 that the program does not use; an ITCM word of the program in bank 0.
    waddr = (env.cfg.DtcmBase + env.cfg.DtcmBytes * 3 / 4) | 32'h8;
    raddr = img.sym("main") & ~32'hf;
    fork
      monitor();
    join_none
    env.dma.mon.clear_stats();
    fork
      stream(1'b1, waddr);
      stream(1'b0, raddr);
      begin
        // Measured once the scrubbers run (both requesting), until the program turns them off.
        wait (vifs.probe.scrub_valid === 2'b11);
        clks(20);
        t_first   = cycle();
        streaming = 1'b1;
      end
    join_none
    run_program(max_cycles - 20_000, code);
    streaming = 1'b0;
    t_last    = cycle();
    stop_dma  = 1'b1;
    env.dma.drv.wait_idle(20_000, ok);
    check(ok, "DMA streams did not drain");
    if (code != 0) fail($sformatf("exit code %0d", code));
    rate = real'(env.dma.mon.n_wbeats) /
           real'(env.dma.mon.last_wbeat_cycle - env.dma.mon.first_wbeat_cycle + 1);
    for (int t = 0; t < 2; t++) begin
      string tn = (t == 0) ? "ITCM" : "DTCM";
      note($sformatf(
           {
             "%s scrubber under a DMA stream on bank %0d: %0d reads in %0d cycles (%0d of that ",
             "bank), longest wait %0d cycles (limit %0d, bound %0d)"
           },
           tn,
           t,
           n_gnt[t],
           t_last - t_first,
           n_gnt_hot[t],
           max_wait[t],
           Limit,
           Bound
           ));
      check(n_gnt_hot[t] > 100, $sformatf(
            "%s: %0d scrub reads of the hammered bank", tn, n_gnt_hot[t]));
      check(max_wait[t] <= Bound, $sformatf(
            "%s: a scrub read waited %0d cycles, bound %0d", tn, max_wait[t], Bound));
    end
    // The scrubber takes the bank once per starvation period: reported, not a requirement (the
    // DMA figure is measured with the scrubbers off, dma_tput).
    note($sformatf("DMA write rate during the stream: %.3f beats/cycle", rate));
  endtask

endclass : ib_test_scrub_starve
