// ib_test_amo_rl_order: release ordering of an AMO or SC with .rl on the DTCM behind an older
// store to AXI memory that is not yet performed (load-store unit chapter, AMO and LR/SC: the AMO
// or SC starts only with an empty store buffer and every store drained to the D-cache performed;
// coherent interface chapter, rule 6: a store is performed once its line is written unique or
// it has its B), with program amo_rl_order (cases in its header) under the reference-model
// scoreboard. The AXI memory answers the first R beat ReadLat cycles after AR and B BLat cycles
// after the last W. Meanwhile the DMA master reads the four DTCM words of the cases through the
// AXI slave port, one beat each, round robin, for the whole run. The test's monitors record, per
// case: on the data master, the older store's start S (case 0, 1: the AW of its word; case 2,
// 3: the AR of its line's refill) and its performance P (the B of that AW's ID; the last R beat
// of that AR's ID); on the slave port, every R beat of the polling reads (cycle, word, data).
// Checks per case: S and P seen; the first read that returns the case's new word ends at P + 3
// or later (the AMO's or SC's DTCM write comes after P, a slave read granted after that write
// and its R two cycles after the grant: TCM chapter, AXI slave timing); at least one read that
// ended between S and P returned the old word (the observer sampled the window in which an
// early write would show); the new word is seen at all. The program checks the old values, the
// SC results and the words after each case; the scoreboard checks every retirement. The slave
// port's reads are not compared with the model (the core writes the words read).
class ib_test_amo_rl_order extends ib_test_dc_base;

  localparam int unsigned NCases = 4;
  localparam int unsigned ReadLat = 300;
  localparam int unsigned BLat = 300;
  localparam bit [31:0] OldWord = 32'h01d0_0000;  // word k at the start: OldWord + k
  localparam bit [31:0] NewWord = 32'h600d_0000;  // written by case k: NewWord + k
  localparam bit [31:0] LineMask = ~32'h1f;
  localparam int unsigned Margin = 3;

  bit [31:0] st_addr[NCases] = '{32'h8100_0300, 32'h8100_0400, 32'h8100_0104, 32'h8100_0208};
  bit [31:0] words;  // amo_words
  longint unsigned s_cyc[NCases];
  longint unsigned p_cyc[NCases];
  bit [3:0] s_id[NCases];
  longint unsigned first_new[NCases];
  int unsigned old_in_window[NCases];
  int unsigned n_polls[NCases];
  // R beats of the polling reads: cycle and data per word
  longint unsigned rd_cyc[NCases][$];
  bit [31:0] rd_word[NCases][$];
  bit polling;

  function new(ib_tb_vifs vifs);
    super.new("amo_rl_order", vifs);
    max_cycles = 100_000;
  endfunction

  function void configure();
    env.axi_d.cfg.lat_min      = ReadLat;
    env.axi_d.cfg.lat_max      = ReadLat;
    env.axi_d.cfg.b_lat_min    = BLat;
    env.axi_d.cfg.b_lat_max    = BLat;
    env.axi_d.cfg.ar_ready_pct = 100;
    env.axi_d.cfg.aw_ready_pct = 100;
    env.axi_d.cfg.w_ready_pct  = 100;
    env.axi_d.cfg.r_gap_pct    = 0;
    env.axi_d.cfg.stall_pct    = 0;
    env.dma.cfg.set_zero_wait();
  endfunction

  // Data master: the older store of each case (cases 0, 1 uncached: AW and B; cases 2, 3: the
  // refill's AR and last R beat), first occurrence each. Slave port: the polling reads' R beats
  // (ID k + 1 for word k).
  task watch_bus();
    forever begin
      @(posedge vifs.probe.clk);
      for (int unsigned k = 0; k < NCases; k++) begin
        if (k < 2) begin
          if (vifs.axi_d.awvalid === 1'b1 && vifs.axi_d.awready === 1'b1 && s_cyc[k] == 0 &&
              (vifs.axi_d.awaddr & ~32'h3) == st_addr[k]) begin
            s_cyc[k] = cycle();
            s_id[k]  = vifs.axi_d.awid;
          end else if (vifs.axi_d.bvalid === 1'b1 && vifs.axi_d.bready === 1'b1 &&
                       s_cyc[k] != 0 && p_cyc[k] == 0 && vifs.axi_d.bid == s_id[k]) begin
            p_cyc[k] = cycle();
          end
        end else begin
          if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1 && s_cyc[k] == 0 &&
              (vifs.axi_d.araddr & LineMask) == (st_addr[k] & LineMask)) begin
            s_cyc[k] = cycle();
            s_id[k]  = vifs.axi_d.arid;
          end else if (vifs.axi_d.rvalid === 1'b1 && vifs.axi_d.rready === 1'b1 &&
                       vifs.axi_d.rlast === 1'b1 && s_cyc[k] != 0 && p_cyc[k] == 0 &&
                       vifs.axi_d.rid == s_id[k]) begin
            p_cyc[k] = cycle();
          end
        end
      end
      if (vifs.axi_s.rvalid === 1'b1 && vifs.axi_s.rready === 1'b1 && vifs.axi_s.rid >= 1 &&
          vifs.axi_s.rid <= NCases) begin
        int unsigned k = vifs.axi_s.rid - 1;
        rd_cyc[k].push_back(cycle());
        rd_word[k].push_back(vifs.axi_s.rdata[31:0]);
      end
    end
  endtask

  // One-beat reads of the four words, round robin, while polling is set.
  task poll();
    int unsigned k = 0;
    bit          ok;
    while (polling && env.failure() == "") begin
      ib_axi_pkg::ib_axi_txn t = new();
      t.id    = 4'(k + 1);
      t.addr  = words + 8 * k;
      t.len   = 0;
      t.size  = 3'($clog2(vifs.axi_s.bus_bytes));
      t.burst = ib_pkg::AXI_BURST_INCR;
      env.dma.drv.queue_read(t);
      env.dma.drv.wait_done(t, 1000, ok);
      if (!ok) begin
        fail($sformatf("slave-port read of %h did not complete", t.addr));
        break;
      end
      k = (k + 1) % NCases;
    end
  endtask

  function void check_case(int unsigned k);
    if (s_cyc[k] == 0 || p_cyc[k] == 0) begin
      fail($sformatf(
           "case %0d: older store to %h not seen on the data master (start %0d, performed %0d)",
           k,
           st_addr[k],
           s_cyc[k],
           p_cyc[k]
           ));
      return;
    end
    foreach (rd_cyc[k][i]) begin
      if (rd_word[k][i] == NewWord + k && first_new[k] == 0) first_new[k] = rd_cyc[k][i];
      if (rd_word[k][i] == OldWord + k && rd_cyc[k][i] > s_cyc[k] && rd_cyc[k][i] < p_cyc[k])
        old_in_window[k]++;
      check(rd_word[k][i] == NewWord + k || rd_word[k][i] == OldWord + k, $sformatf(
            "case %0d: slave-port read at %0d returned %h", k, rd_cyc[k][i], rd_word[k][i]));
    end
    check(first_new[k] != 0, $sformatf("case %0d: the new word was never read", k));
    check(first_new[k] == 0 || first_new[k] >= p_cyc[k] + Margin, $sformatf(
          {
            "case %0d: the DTCM word of the .rl access was read at %0d, the older store to %h ",
            "started at %0d and was performed at %0d"
          },
          k,
          first_new[k],
          st_addr[k],
          s_cyc[k],
          p_cyc[k]
          ));
    check(old_in_window[k] != 0, $sformatf(
          "case %0d: no slave-port read of the old word between %0d and %0d", k, s_cyc[k], p_cyc[k]
          ));
    note($sformatf(
         {
           "case %0d: store started %0d, performed %0d; new word first read at %0d; %0d reads of ",
           "the old word in between"
         },
         k,
         s_cyc[k],
         p_cyc[k],
         first_new[k],
         old_in_window[k]
         ));
  endfunction

  task body();
    ib_mem_image img;
    reset_dut();
    img = load_dc_program("amo_rl_order");
    if (errors.size() != 0) return;
    init_axi(32'h1000);
    words                  = img.sym("amo_words");
    env.dma_sb.check_reads = 1'b0;
    polling                = 1'b1;
    fork
      watch_bus();
      poll();
    join_none
    finish_program(50_000);
    polling = 1'b0;
    for (int unsigned k = 0; k < NCases; k++) check_case(k);
  endtask

endclass : ib_test_amo_rl_order
