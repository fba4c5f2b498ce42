// ib_dma_scoreboard: checks the bursts the DMA master completed on the AXI slave port, as seen by
// its bus monitor. Expected response: OKAY when every beat lies in one TCM, DECERR otherwise
// (SLVERR is accepted only where the test injected an uncorrectable error: expect_slverr). The
// written bytes reach the reference model through ib_dma_write_monitor, in the cycle they reach
// the TCM. An OKAY read beat is compared, lane by lane, with the model's memory when check_reads
// is set (the test sets it when the core does not write the bytes read). A read byte that a write
// burst in flight during the read could have written (overlapping address range, overlapping
// address-to-completion interval) is not compared: either value is legal.
class ib_dma_scoreboard;

  ib_axi_pkg::ib_axi_monitor mon;
  ib_pkg::ib_cfg_t cfg;
  bit check_reads = 1'b1;
  bit enable = 1'b1;  // cleared by a test that checks exclusive accesses itself
  bit expect_slverr;
  bit failed;
  string fail_msg;
  int unsigned n_writes;
  int unsigned n_reads;
  int unsigned n_decerr;
  int unsigned n_race_bytes;  // read bytes not compared (concurrent write)

  // Completed write bursts, kept while a read that overlaps them in time may still complete.
  local ib_axi_pkg::ib_axi_txn recent_wr[$];

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(ib_axi_pkg::ib_axi_monitor mon, ib_pkg::ib_cfg_t cfg);
    this.mon = mon;
    this.cfg = cfg;
  endfunction

  local function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
      $display("dma scoreboard: %s", msg);
    end
  endfunction

  static function int tcm_of(ib_pkg::ib_cfg_t cfg, bit [31:0] a);
    if (a >= cfg.ItcmBase && a - cfg.ItcmBase < cfg.ItcmBytes) return 0;
    if (a >= cfg.DtcmBase && a - cfg.DtcmBase < cfg.DtcmBytes) return 1;
    return -1;
  endfunction

  // OKAY when every beat lies in one TCM, else DECERR.
  static function bit [1:0] expected_resp(ib_pkg::ib_cfg_t cfg, ib_axi_pkg::ib_axi_txn t);
    int first = tcm_of(cfg, t.beat_addr(0));
    if (first < 0) return ib_pkg::AXI_RESP_DECERR;
    for (int unsigned i = 0; i < t.beats(); i++) begin
      bit [31:0] a = t.beat_addr(i);
      bit [31:0] hi = (a & ~(32'(t.bytes_per_beat()) - 1)) + t.bytes_per_beat() - 1;
      if (tcm_of(cfg, a) != first || tcm_of(cfg, hi) != first) return ib_pkg::AXI_RESP_DECERR;
    end
    return ib_pkg::AXI_RESP_OKAY;
  endfunction

  // True when a write burst in flight during read t may have written byte a.
  local function bit racing(ib_axi_pkg::ib_axi_txn t, bit [31:0] a,
                            ref ib_axi_pkg::ib_axi_txn wr[$]);
    foreach (wr[i]) begin
      bit [31:0] lo;
      bit [31:0] hi;
      if (wr[i].t_done != 0 && wr[i].t_done < t.t_addr) continue;
      if (wr[i].t_addr > t.t_done) continue;
      wr[i].byte_range(mon.vif.bus_bytes, lo, hi);
      if (a >= lo && a <= hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void check(ib_axi_pkg::ib_axi_txn t);
    bit          [1:0] exp = expected_resp(cfg, t);
    int unsigned       bus = mon.vif.bus_bytes;
    if (!enable) return;
    if (exp == ib_pkg::AXI_RESP_DECERR) n_decerr++;
    if (t.is_write) begin
      n_writes++;
      recent_wr.push_back(t);
      if (recent_wr.size() > 64) void'(recent_wr.pop_front());
      if (t.resp[0] != exp && !(expect_slverr && t.resp[0] == ib_pkg::AXI_RESP_SLVERR)) begin
        fail($sformatf("%s: BRESP %0d, expected %0d", t.sprint(), t.resp[0], exp));
        return;
      end
    end else begin
      ib_axi_pkg::ib_axi_txn wr[$];
      n_reads++;
      wr = recent_wr;
      mon.writes_in_flight(wr);
      for (int unsigned i = 0; i < t.beats(); i++) begin
        bit [31:0] base = t.beat_addr(i) & ~(bus - 1);
        bit [ 7:0] lanes = t.beat_lanes(i, bus);
        if (t.resp[i] != exp && !(expect_slverr && t.resp[i] == ib_pkg::AXI_RESP_SLVERR)) begin
          fail($sformatf("%s beat %0d: RRESP %0d, expected %0d", t.sprint(), i, t.resp[i], exp));
          return;
        end
        if (t.resp[i] == ib_pkg::AXI_RESP_OKAY && check_reads) begin
          for (int unsigned b = 0; b < bus; b++) begin
            bit [7:0] e;
            if (!lanes[b]) continue;
            if (racing(t, base + b, wr)) begin
              n_race_bytes++;
              continue;
            end
            e = ib_ref_mem_read8_at(ref_inst, base + b);
            if (t.data[i][8*b+:8] != e) begin
              fail($sformatf(
                   "%s beat %0d byte %h: read %h, model holds %h",
                   t.sprint(),
                   i,
                   base + b,
                   t.data[i][8*b+:8],
                   e
                   ));
              return;
            end
          end
        end
      end
    end
  endfunction

  task run();
    forever begin
      @(mon.done_ev);
      while (mon.done_q.size() != 0) check(mon.done_q.pop_front());
    end
  endtask

endclass : ib_dma_scoreboard
