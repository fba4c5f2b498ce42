// ib_ic_axi_slave: AXI4 read slave on the instruction master's pins, written from the AXI4
// rules and the I-cache chapter ("AXI4 instruction master", "Miss, critical beat and
// streaming", "Uncached fetch"). ARREADY is random; each accepted read waits a random latency;
// in every cycle one beat of a random ready transaction is sent, so responses of different IDs
// are reordered and interleaved. Error injection: SLVERR or DECERR on a random beat (with
// garbage data), and stalls past the timeout limit (the late beats carry garbage and must be
// dropped). Checks: AR payload stable while ARVALID waits, an ID never reused while outstanding,
// one device read at a time (a timed-out one no longer counts), the AR fields of a cacheable
// WRAP fill and of an uncached single transfer (ARPROT[0] from the
// user bit of the read the fill interface took for that ID), RREADY high.
// Reports to the fetch checker the blocks that may be answered with err (blk_mb) and to the
// event checker the error events the master owes (ev_mb).
class ib_ic_axi_slave;

  virtual ib_axi_if vif;
  ib_ic_mem_model mem;
  mailbox #(ib_ic_blk_err) blk_mb;
  mailbox #(ib_ic_ev_exp) ev_mb;
  int unsigned bus_bytes;
  int unsigned beats;  // beats per line
  // Knobs (percent or cycles)
  int unsigned ar_ready_pct = 70;
  int unsigned r_busy_pct = 25;  // cycles without a beat although one is ready
  int unsigned lat_max = 24;
  int unsigned err_pct = 4;  // transactions with an error beat
  int unsigned stall_pct = 2;  // transactions stalled past the timeout
  int unsigned limit = 200;  // the master's timeout limit (cycles without progress)
  // State
  ib_ic_axi_txn outst[bit [3:0]];
  bit ar_wait;  // ARVALID seen without ARREADY in the previous cycle
  bit [3:0] ar_id_q;
  bit [31:0] ar_addr_q;
  bit [7:0] ar_len_q;
  bit [1:0] ar_burst_q;
  bit r_busy;  // a beat is on the R channel
  ib_ic_axi_txn r_txn;
  bit id_user[4];  // user bit of the read the fill interface last took for each ID
  // Statistics
  int unsigned n_ar;
  int unsigned n_wrap;
  int unsigned n_single;
  int unsigned n_err;
  int unsigned n_stall;
  int unsigned n_beats;
  int unsigned max_outst;

  function new(virtual ib_axi_if vif, ib_ic_mem_model mem, mailbox#(ib_ic_blk_err) blk_mb,
               mailbox#(ib_ic_ev_exp) ev_mb);
    this.vif       = vif;
    this.mem       = mem;
    this.blk_mb    = blk_mb;
    this.ev_mb     = ev_mb;
    this.bus_bytes = vif.bus_bytes;
    this.beats     = 32 / vif.bus_bytes;
  endfunction

  function void fail(string msg);
    ib_common_tb_pkg::tb_fail("icache", $sformatf("cycle %0d: AXI: %s", vif.cycle, msg));
  endfunction

  // Reset of the bus with the core: outstanding reads are dropped.
  function void reset();
    outst.delete();
    ar_wait = 1'b0;
    r_busy  = 1'b0;
  endfunction

  // The line of a random outstanding WRAP read, or dflt when there is none.
  function bit [26:0] filling_line(bit [26:0] dflt);
    bit [26:0] ls[$];
    foreach (outst[i]) if (outst[i].burst == 2'b10) ls.push_back(outst[i].addr[31:5]);
    if (ls.size() == 0) return dflt;
    return ls[$urandom_range(ls.size()-1, 0)];
  endfunction

  function bit idle();
    return outst.size() == 0 && !r_busy;
  endfunction

  function bit fill_user(bit [3:0] id);
    return id < 4 ? id_user[id[1:0]] : 1'b0;
  endfunction

  // A block address covered by a beat at beat address a.
  function void notice_err(bit [31:0] a, longint unsigned last_cycle);
    ib_ic_blk_err n;
    n = new({a[31:3], 3'b000}, last_cycle);
    void'(blk_mb.try_put(n));
  endfunction

  function void check_ar();
    ib_pkg::ib_region_e       reg_k;
    bit                 [2:0] sz;
    sz    = 3'($clog2(bus_bytes));
    reg_k = ib_pkg::ib_region(ib_pkg::IbCfgDefault, vif.araddr);
    if (vif.arsize != sz) fail($sformatf("ARSIZE %0d, bus %0d bytes", vif.arsize, bus_bytes));
    if (vif.araddr % bus_bytes != 0) fail($sformatf("ARADDR %h not beat-aligned", vif.araddr));
    if (vif.arlock != 1'b0 || vif.arqos != 4'd0) fail("ARLOCK or ARQOS not zero");
    if (vif.arprot[2:1] != 2'b10) fail($sformatf("ARPROT %b: not instruction, secure", vif.arprot));
    if (vif.arburst == 2'b10) begin
      if (vif.arlen != 8'(beats - 1)) fail($sformatf("WRAP ARLEN %0d", vif.arlen));
      if (vif.arcache != ib_icache_pkg::IcArCacheWb)
        fail($sformatf("WRAP ARCACHE %b", vif.arcache));
      if (reg_k != ib_pkg::REGION_AXIMEM)
        fail($sformatf("WRAP fill of %h outside AXI memory", vif.araddr));
    end else if (vif.arburst == 2'b01) begin
      if (vif.arlen != 8'd0) fail($sformatf("uncached ARLEN %0d", vif.arlen));
      if (reg_k == ib_pkg::REGION_AXIMEM) begin
        if (vif.arcache != ib_icache_pkg::IcArCacheNc)
          fail($sformatf("uncached memory ARCACHE %b", vif.arcache));
      end else if (reg_k == ib_pkg::REGION_AXIDEV) begin
        if (vif.arcache != ib_icache_pkg::IcArCacheDev)
          fail($sformatf("device ARCACHE %b", vif.arcache));
      end else begin
        fail($sformatf("read of %h outside AXI memory and device", vif.araddr));
      end
    end else begin
      fail($sformatf("ARBURST %b", vif.arburst));
    end
    if (vif.arprot[0] != !fill_user(vif.arid))
      fail($sformatf("ARPROT[0] %b for a read with user %b", vif.arprot[0], fill_user(vif.arid)));
    if (vif.arid >= 4) fail($sformatf("ARID %0d: only four fill buffers", vif.arid));
  endfunction

  // AR handshake: build the transaction from the memory image of this cycle.
  function void accept_ar();
    ib_ic_axi_txn        t;
    bit           [31:0] a;
    bit           [31:0] line_base;
    int unsigned         r;
    check_ar();
    if (outst.exists(vif.arid)) fail($sformatf("ARID %0d reused while outstanding", vif.arid));
    if (ib_pkg::ib_region(ib_pkg::IbCfgDefault, vif.araddr) == ib_pkg::REGION_AXIDEV) begin
      foreach (outst[i])
      if (ib_pkg::ib_region(
              ib_pkg::IbCfgDefault, outst[i].addr
          ) == ib_pkg::REGION_AXIDEV && !outst[i].stalled)
        fail($sformatf(
             "device read of %h while the device read of %h is outstanding",
             vif.araddr,
             outst[i].addr
             ));
    end
    t         = new();
    t.id      = vif.arid;
    t.addr    = vif.araddr;
    t.len     = vif.arlen;
    t.size    = vif.arsize;
    t.burst   = vif.arburst;
    t.cache   = vif.arcache;
    t.prot    = vif.arprot;
    line_base = {vif.araddr[31:5], 5'd0};
    for (int unsigned k = 0; k <= t.len; k++) begin
      if (t.burst == 2'b10) a = line_base + ((vif.araddr - line_base + k * bus_bytes) % 32);
      else a = vif.araddr;
      t.beat_addr.push_back(a);
      if (bus_bytes == 8) t.data.push_back(mem.block(a));
      else t.data.push_back({32'd0, mem.word(a)});
      t.resp.push_back(2'b00);
    end
    t.ready_at = vif.cycle + 1 + $urandom_range(lat_max, 0);
    if ($urandom_range(99, 0) < 10) t.ready_at += $urandom_range(4 * lat_max, 0);
    r = $urandom_range(99, 0);
    if (r < stall_pct) begin
      t.stalled    = 1'b1;
      t.stall_beat = $urandom_range(t.len, 0);
      if (t.stall_beat == 0) t.ready_at = vif.cycle + limit + 20 + $urandom_range(80, 0);
      n_stall++;
      begin
        ib_ic_ev_exp e;
        e = new(ib_pkg::EKIND_TIMEOUT, t.addr, 2'b00, int'(t.id), vif.cycle);
        void'(ev_mb.try_put(e));
      end
      for (int unsigned k = t.stall_beat; k <= t.len; k++)
      notice_err(t.beat_addr[k], vif.cycle + 4 * limit + 4000);
    end else if (r < stall_pct + err_pct) begin
      int unsigned       eb;
      bit          [1:0] rr;
      eb         = $urandom_range(t.len, 0);
      rr         = $urandom_range(1, 0) ? 2'b10 : 2'b11;
      t.resp[eb] = rr;
      t.data[eb] = {ib_ic_mem_model::hash(t.addr ^ 32'h0bad_0bad), ib_ic_mem_model::hash(t.addr)};
      n_err++;
      begin
        ib_ic_ev_exp e;
        e = new(ib_pkg::EKIND_BUS, t.addr, rr, int'(t.id), vif.cycle);
        void'(ev_mb.try_put(e));
      end
      notice_err(t.beat_addr[eb], vif.cycle + 4 * limit + 4000);
    end
    outst[t.id] = t;
    n_ar++;
    if (t.burst == 2'b10) n_wrap++;
    else n_single++;
    if (outst.size() > max_outst) max_outst = outst.size();
  endfunction

  // Next beat: a random transaction whose next beat is due.
  function ib_ic_axi_txn pick();
    ib_ic_axi_txn due[$];
    foreach (outst[id]) if (outst[id].ready_at <= vif.cycle) due.push_back(outst[id]);
    if (due.size() == 0) return null;
    return due[$urandom_range(due.size()-1, 0)];
  endfunction

  // Falling edge: handshakes of the cycle.
  function void sample ();
    if (ar_wait) begin
      if (!vif.arvalid) fail("ARVALID dropped before ARREADY");
      if (vif.arid != ar_id_q || vif.araddr != ar_addr_q || vif.arlen != ar_len_q ||
          vif.arburst != ar_burst_q)
        fail("AR payload changed while ARVALID waited");
    end
    ar_wait    = vif.arvalid && !vif.arready;
    ar_id_q    = vif.arid;
    ar_addr_q  = vif.araddr;
    ar_len_q   = vif.arlen;
    ar_burst_q = vif.arburst;
    if (vif.arvalid && vif.arready) accept_ar();
    if (vif.rvalid) begin
      if (!vif.rready) fail("RREADY low with RVALID (the master always accepts)");
      r_busy = 1'b0;
      n_beats++;
      r_txn.next++;
      if (r_txn.next > r_txn.len) begin
        outst.delete(r_txn.id);
      end else begin
        r_txn.ready_at = vif.cycle + 1 +
            longint'($urandom_range(99, 0) < 20 ? $urandom_range(6, 0) : 0);
        if (r_txn.stalled && r_txn.next == r_txn.stall_beat)
          r_txn.ready_at = vif.cycle + limit + 20 + $urandom_range(80, 0);
      end
    end
  endfunction

  // Rising edge + 1 ps: drive ARREADY and the next beat.
  function void drive();
    ib_ic_axi_txn t;
    vif.arready = ($urandom_range(99, 0) < ar_ready_pct);
    vif.rvalid  = 1'b0;
    if ($urandom_range(99, 0) < r_busy_pct) return;
    t = pick();
    if (t == null) return;
    r_txn      = t;
    r_busy     = 1'b1;
    vif.rvalid = 1'b1;
    vif.rid    = t.id;
    vif.rresp  = t.resp[t.next];
    vif.rlast  = (t.next == t.len);
    vif.rdata  = t.data[t.next];
    // Beats after the expiry are dropped by the master: garbage shows their use.
    if (t.stalled && t.next >= t.stall_beat)
      vif.rdata = {ib_ic_mem_model::hash(vif.cycle), ib_ic_mem_model::hash(~t.addr)};
    if (bus_bytes == 4) vif.rdata[63:32] = 32'd0;
  endfunction

endclass : ib_ic_axi_slave
