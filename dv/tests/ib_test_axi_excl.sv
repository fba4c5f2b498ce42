// ib_test_axi_excl: exclusive accesses on the AXI slave port into DTCM and ITCM. The core does
// not run. One burst at a time (each waits for the last one's response, so the order of events
// is the order of issue), random among: exclusive reads and writes from all sixteen IDs (legal,
// and breaking the size, length or alignment rules), normal writes and normal reads, over four
// 32-byte granules in each TCM. A reference monitor written from the rules (one monitor per
// ID group, ID mod Cfg.ExclMonitors; 32-byte granule, 64 or 128 bytes for a larger exclusive;
// a write beat clears every monitor covering its granule) gives every expected response, and a
// shadow memory the expected read data. Cover counts: EXOKAY writes, OKAY after a clear by a
// normal write, by another ID's exclusive write and by monitor replacement, violating reads and
// writes. The env's DMA checkers, which assume no exclusive accesses, are off for this test.
class ib_test_axi_excl extends ib_test_base;

  typedef enum int {
    CLR_NONE,
    CLR_NORMAL_WR,
    CLR_EXCL_WR,
    CLR_REPLACED,
    CLR_NEVER
  } clr_cause_e;

  typedef struct {
    bit         valid;
    bit [3:0]   id;
    bit [31:5]  gran;
    bit [1:0]   xmask;
    clr_cause_e cause;  // why the monitor of this ID was lost
  } mon_t;

  int unsigned n_mon;
  mon_t mon[];
  clr_cause_e lost[16];  // per ID: why its last exclusive read no longer holds
  bit [7:0] shadow[bit [31:0]];
  ib_axi_pkg::ib_axi_txn recent[$];  // the last legal exclusive reads (pairs for the writes)
  int unsigned bus;
  int unsigned n_ops = 3000;
  // Cover counts
  int unsigned n_exokay_wr;
  int unsigned n_exokay_rd;
  int unsigned n_fail[5];  // per clr_cause_e
  int unsigned n_viol_rd;
  int unsigned n_viol_wr;

  function new(ib_tb_vifs vifs);
    super.new("axi_excl", vifs);
    max_cycles = 2_000_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
    env.dma_sb.enable = 1'b0;
    env.dma_wr.enable = 1'b0;
  endfunction

  // Rules (AMBA AXI4, "Exclusive accesses"): power-of-two beats up to 16, total at most 128
  // bytes, address aligned to the total.
  function bit legal(ib_axi_pkg::ib_axi_txn t);
    int unsigned beats = t.beats();
    int unsigned total = beats * t.bytes_per_beat();
    if (beats > 16 || (beats & (beats - 1)) != 0) return 1'b0;
    if (total > 128) return 1'b0;
    return (t.addr & (total - 1)) == 0;
  endfunction

  function bit [1:0] xmask_of(ib_axi_pkg::ib_axi_txn t);
    int unsigned total = t.beats() * t.bytes_per_beat();
    return (total >= 128) ? 2'b11 : (total >= 64) ? 2'b01 : 2'b00;
  endfunction

  function bit covers(mon_t m, bit [31:0] a);
    return m.valid && (m.gran[31:7] == a[31:7]) && (((m.gran[6:5] ^ a[6:5]) & ~m.xmask) == 0);
  endfunction

  // A write of byte address a: clears the monitors covering it.
  function void ref_write(bit [31:0] a, clr_cause_e cause);
    for (int unsigned m = 0; m < n_mon; m++) begin
      if (covers(mon[m], a)) begin
        mon[m].valid    = 1'b0;
        lost[mon[m].id] = cause;
      end
    end
  endfunction

  function ib_axi_dma_pkg::ib_axi_dma_txn make(bit is_write, bit lock, bit [31:0] base);
    ib_axi_dma_pkg::ib_axi_dma_txn t = new();
    int unsigned                   bl = $clog2(bus);
    int unsigned                   lens             [5] = '{0, 1, 3, 7, 15};
    int unsigned                   total;
    t.is_write = is_write;
    t.lock     = lock;
    t.id       = 4'($urandom);
    t.burst    = ib_pkg::AXI_BURST_INCR;
    t.size     = 3'($urandom % (bl + 1));
    t.len      = 8'(lens[$urandom%5]);
    // Keep it inside the test window of 128 bytes at base (at most 16 beats of the bus width).
    while ((t.beats() * t.bytes_per_beat()) > 128) t.len = 8'((t.beats() / 2) - 1);
    total  = t.beats() * t.bytes_per_beat();
    t.addr = base + (($urandom % 128) & ~(total - 1));
    // Rule breakers: an odd beat count, more than 16 beats, or a misaligned start.
    if (lock && $urandom % 100 < 12) begin
      case ($urandom % 3)
        0:       if (t.len != 0) t.len = t.len - 1;  // not a power of two beats (or 1 beat: legal)
        1: begin
          t.size = 3'(0);
          t.len  = 8'(16 + $urandom % 8);  // 17 to 24 single bytes
          t.addr = base + 32;
        end
        default: if (total > 1) t.addr = t.addr + 32'(t.bytes_per_beat());  // misaligned
      endcase
      if (t.addr + t.beats() * t.bytes_per_beat() > base + 128) t.addr = base;
    end
    // Most exclusive writes pair with a recent exclusive read (same ID, address, size, length).
    if (is_write && lock && recent.size() != 0 && $urandom % 100 < 70) begin
      ib_axi_pkg::ib_axi_txn r = recent[$urandom%recent.size()];
      t.id   = r.id;
      t.addr = r.addr;
      t.size = r.size;
      t.len  = r.len;
    end
    if (is_write) begin
      for (int unsigned i = 0; i < t.beats(); i++) begin
        t.data.push_back({$urandom, $urandom});
        t.strb.push_back(t.beat_lanes(i, bus));
      end
    end
    return t;
  endfunction

  function bit [31:0] lane_addr(ib_axi_pkg::ib_axi_txn t, int unsigned i, int unsigned b);
    return (t.beat_addr(i) & ~32'(bus - 1)) + b;
  endfunction

  task issue(ib_axi_pkg::ib_axi_txn t, output bit ok);
    if (t.is_write) env.dma.drv.queue_write(t);
    else env.dma.drv.queue_read(t);
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("%s did not complete", t.sprint()));
    if (ok) void'(env.dma.drv.done_q.pop_back());
  endtask

  // One burst, checked against the reference monitor and the shadow memory.
  task op(ib_axi_dma_pkg::ib_axi_dma_txn t, output bit ok);
    bit          [1:0] exp;
    bit                writes;
    int unsigned       mi = t.id % n_mon;
    issue(t, ok);
    if (!ok) return;
    if (t.is_write) begin
      writes = 1'b1;
      exp    = ib_pkg::AXI_RESP_OKAY;
      if (t.lock) begin
        if (!legal(t)) begin
          writes = 1'b0;
          n_viol_wr++;
        end else if (mon[mi].valid && mon[mi].id == t.id && mon[mi].gran == t.addr[31:5] &&
                     mon[mi].xmask == xmask_of(
                t
            )) begin
          exp = ib_pkg::AXI_RESP_EXOKAY;
          n_exokay_wr++;
        end else begin
          writes = 1'b0;
          n_fail[lost[t.id]]++;
        end
      end
      check(t.resp[0] == exp, $sformatf("%s: BRESP %0d, expected %0d", t.sprint(), t.resp[0], exp));
      if (writes) begin
        for (int unsigned i = 0; i < t.beats(); i++) begin
          for (int unsigned b = 0; b < bus; b++) begin
            if (t.strb[i][b]) shadow[lane_addr(t, i, b)] = t.data[i][8*b+:8];
          end
          ref_write(t.beat_addr(i), t.lock ? CLR_EXCL_WR : CLR_NORMAL_WR);
        end
      end
    end else begin
      exp = ib_pkg::AXI_RESP_OKAY;
      if (t.lock && legal(t)) begin
        exp = ib_pkg::AXI_RESP_EXOKAY;
        n_exokay_rd++;
        if (mon[mi].valid && mon[mi].id != t.id) lost[mon[mi].id] = CLR_REPLACED;
        mon[mi] = '{1'b1, t.id, t.addr[31:5], xmask_of(t), CLR_NONE};
        recent.push_back(t);
        if (recent.size() > 6) void'(recent.pop_front());
        lost[t.id] = CLR_NONE;
      end else if (t.lock) begin
        n_viol_rd++;
      end
      for (int unsigned i = 0; i < t.beats(); i++) begin
        check(t.resp[i] == exp, $sformatf(
              "%s beat %0d: RRESP %0d, expected %0d", t.sprint(), i, t.resp[i], exp));
        for (int unsigned b = 0; b < bus; b++) begin
          bit [31:0] a = lane_addr(t, i, b);
          bit [ 7:0] lanes = t.beat_lanes(i, bus);
          if (lanes[b] && shadow.exists(a)) begin
            check(t.data[i][8*b+:8] == shadow[a], $sformatf(
                  "%s beat %0d: byte %h read %h, expected %h",
                  t.sprint(),
                  i,
                  a,
                  t.data[i][8*b+:8],
                  shadow[a]
                  ));
          end
        end
      end
    end
  endtask

  task body();
    bit        ok;
    bit [31:0] base[2];
    n_mon = env.cfg.ExclMonitors;
    mon   = new[n_mon];
    bus   = vifs.axi_s.bus_bytes;
    foreach (lost[i]) lost[i] = CLR_NEVER;
    base[0] = env.cfg.DtcmBase + 32'h1000;
    base[1] = env.cfg.ItcmBase + env.cfg.ItcmBytes / 2;
    reset_dut();
    // Known contents of both windows.
    foreach (base[w]) begin
      for (int unsigned a = 0; a < 128; a += bus) begin
        ib_axi_dma_pkg::ib_axi_dma_txn t = new();
        t.is_write = 1'b1;
        t.id       = 4'(a);
        t.addr     = base[w] + a;
        t.len      = 0;
        t.size     = 3'($clog2(bus));
        t.burst    = ib_pkg::AXI_BURST_INCR;
        t.data.push_back({$urandom, $urandom});
        t.strb.push_back(8'((1 << bus) - 1));
        op(t, ok);
        if (!ok) return;
      end
    end
    for (int unsigned k = 0; k < n_ops && errors.size() == 0; k++) begin
      int unsigned                          kind = $urandom % 100;
      bit                            [31:0] b = base[$urandom%2];
      ib_axi_dma_pkg::ib_axi_dma_txn        t;
      if (kind < 35) t = make(1'b0, 1'b1, b);  // exclusive read
      else if (kind < 75) t = make(1'b1, 1'b1, b);  // exclusive write
      else if (kind < 90) t = make(1'b1, 1'b0, b);  // normal write
      else t = make(1'b0, 1'b0, b);  // normal read
      op(t, ok);
      if (!ok) break;
    end
    note($sformatf(
         {
           "%0d monitors; EXOKAY reads %0d, writes %0d; OKAY after a normal write %0d, ",
           "an exclusive write %0d, replacement %0d, no read %0d, another region %0d; ",
           "violating reads %0d, writes %0d"
         },
         n_mon,
         n_exokay_rd,
         n_exokay_wr,
         n_fail[CLR_NORMAL_WR],
         n_fail[CLR_EXCL_WR],
         n_fail[CLR_REPLACED],
         n_fail[CLR_NEVER],
         n_fail[CLR_NONE],
         n_viol_rd,
         n_viol_wr
         ));
    check(n_exokay_wr > 20, "fewer than 20 EXOKAY writes");
    check(n_fail[CLR_NORMAL_WR] > 5, "fewer than 5 failures after a normal write");
    check(n_fail[CLR_EXCL_WR] > 5, "fewer than 5 failures after another exclusive write");
    check(n_fail[CLR_REPLACED] > 5, "fewer than 5 failures after a replacement");
    check(n_viol_rd > 5 && n_viol_wr > 5, "fewer than 5 violating reads or writes");
  endtask

endclass : ib_test_axi_excl
