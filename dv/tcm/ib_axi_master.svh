// ib_axi_master: AXI4 master of the TCM testbench. Generates random bursts (INCR, WRAP, FIXED,
// narrow and unaligned, partial and out-of-lane strobes, exclusive flag, bursts the decode
// rejects), drives AW, W and AR with random gaps (W may lead its AW), holds valid and payload
// until ready, and applies random backpressure on B and R. It checks, from the AXI4
// specification: B and R only for outstanding bursts of that ID, in order per ID, RLAST on the
// last beat, B and R stable while not taken; from the TCM contract: responses in address order,
// the decode's DECERR and SLVERR, and, for TCM bursts, each beat against the access the TCM
// reference logged at its grant (word address, byte enables and data of writes; data lanes and
// SLVERR of reads), BRESP from the dropped merges; and read data against ib_axi_mem_model.
class ib_axi_master;

  virtual ib_axi_if vif;
  virtual ib_tcm_err_if vrst;
  int unsigned bus_bytes;
  bit [31:0] itcm_base;
  int unsigned itcm_size;
  bit [31:0] dtcm_base;
  int unsigned dtcm_size;
  ib_tcm_grant_log log;
  ib_axi_mem_model amem;

  ib_axi_burst aw_q[$];  // generated writes, AW not yet sent
  ib_axi_burst w_q[$];  // generated writes, W not yet all sent
  ib_axi_burst ar_q[$];  // generated reads, AR not yet sent
  ib_axi_burst wr_out[$];  // AW accepted, B not yet received
  ib_axi_burst rd_out[$];  // AR accepted, last R not yet received
  // Knobs
  bit zero_wait;  // valid at once, B and R always ready
  int unsigned gap_pct;  // chance of an idle cycle before a valid
  int unsigned b_ready_pct;
  int unsigned r_ready_pct;
  int unsigned max_outstanding;
  // Statistics
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned w_beats;
  int unsigned r_beats;
  int unsigned slverr_seen;
  int unsigned decerr_seen;
  int unsigned beats_paired;
  int unsigned w_before_aw;
  time w_first;
  time w_last;
  int unsigned w_window_beats;
  bit measure;

  function new(virtual ib_axi_if v, virtual ib_tcm_err_if r, int unsigned bus, bit [31:0] ib,
               int unsigned is, bit [31:0] db, int unsigned ds, ib_tcm_grant_log l,
               ib_axi_mem_model m);
    vif             = v;
    vrst            = r;
    bus_bytes       = bus;
    itcm_base       = ib;
    itcm_size       = is;
    dtcm_base       = db;
    dtcm_size       = ds;
    log             = l;
    amem            = m;
    zero_wait       = 1'b0;
    gap_pct         = 30;
    b_ready_pct     = 70;
    r_ready_pct     = 70;
    max_outstanding = 6;
    writes_done     = 0;
    reads_done      = 0;
    w_beats         = 0;
    r_beats         = 0;
    slverr_seen     = 0;
    decerr_seen     = 0;
    beats_paired    = 0;
    w_before_aw     = 0;
    measure         = 1'b0;
  endfunction

  function void fail(string msg);
    tb_fail("tcm", $sformatf("AXI: %s", msg));
  endfunction

  function int unsigned outstanding();
    return aw_q.size() + wr_out.size() + ar_q.size() + rd_out.size();
  endfunction

  function bit idle();
    return outstanding() == 0 && w_q.size() == 0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Generation
  // ---------------------------------------------------------------------------------------------
  // kind: 0 random, 1 full-strobe INCR write of len+1 full-width beats at addr.
  function ib_axi_burst make_burst(bit write, bit [31:0] a, bit [7:0] len, bit [2:0] size,
                                   bit [1:0] burst);
    ib_axi_burst t;
    t       = new();
    t.write = write;
    t.id    = 4'($urandom());
    t.addr  = a;
    t.len   = len;
    t.size  = size;
    t.burst = burst;
    // No exclusive accesses (the reference here has no exclusive monitor; top-level test axi_excl);
    // the draw is kept so that the stimulus of each seed stays the same.
    void'($urandom_range(15));
    t.lock = 1'b0;
    t.compute(bus_bytes);
    t.decode(itcm_base, itcm_size, dtcm_base, dtcm_size);
    return t;
  endfunction

  function void fill_write(ib_axi_burst t, bit full_strobes);
    t.data.delete();
    t.strb.delete();
    for (int unsigned k = 0; k <= t.len; k++) begin
      bit [7:0] s;
      t.data.push_back({$urandom(), $urandom()});
      if (full_strobes) s = '1;
      else begin
        case ($urandom_range(
            4
        ))
          0, 1:    s = '1;  // all lanes (and beyond: ignored outside the lanes)
          2:       s = 8'($urandom());
          3:       s = t.lanes(k) & 8'($urandom());
          default: s = t.lanes(k);
        endcase
      end
      if (bus_bytes == 4) s[7:4] = '0;
      t.strb.push_back(s);
    end
  endfunction

  // A random burst: write window is the AXI window (lower half of each TCM); reads anywhere;
  // a few bursts that the decode rejects.
  function ib_axi_burst random_burst(bit write);
    int unsigned        max_size;
    bit          [ 2:0] size;
    bit          [ 1:0] burst;
    bit          [ 7:0] len;
    bit          [31:0] a;
    bit          [31:0] tb;
    int unsigned        ts;
    int unsigned        span;
    int unsigned        kind;
    max_size = (bus_bytes == 8) ? 3 : 2;
    size     = 3'($urandom_range(max_size));
    if ($urandom_range(2) == 0) size = 3'(max_size);
    case ($urandom_range(
        9
    ))
      0, 1:    burst = ib_pkg::AXI_BURST_WRAP;
      2:       burst = ib_pkg::AXI_BURST_FIXED;
      default: burst = ib_pkg::AXI_BURST_INCR;
    endcase
    case (burst)
      ib_pkg::AXI_BURST_WRAP: len = 8'((2 << $urandom_range(3)) - 1);
      ib_pkg::AXI_BURST_FIXED: len = 8'($urandom_range(7));
      default: len = ($urandom_range(15) == 0) ? 8'($urandom_range(255)) : 8'($urandom_range(15));
    endcase
    if ($urandom_range(1) == 0) begin
      tb = itcm_base;
      ts = itcm_size;
    end else begin
      tb = dtcm_base;
      ts = dtcm_size;
    end
    span = (len + 1) << size;
    // Start inside the window, with the whole burst in it and within a 4 KiB page (INCR).
    a    = tb + $urandom_range((write ? ts / 2 : ts) - span - 1);
    if (burst == ib_pkg::AXI_BURST_INCR && ((a & 32'hfff) + span > 32'h1000)) begin
      a = (a & ~32'hfff) + (32'h1000 - span);
    end
    if (burst == ib_pkg::AXI_BURST_WRAP || $urandom_range(2) != 0) a = a & ~((32'd1 << size) - 1);
    kind = $urandom_range(39);
    if (kind == 0) begin
      a = 32'h2000_0000 + ($urandom_range(4095) & ~32'h7);  // no TCM: DECERR
    end else if (kind == 1) begin
      // INCR that runs past the end of the TCM: DECERR (no access at all).
      burst = ib_pkg::AXI_BURST_INCR;
      len   = 8'($urandom_range(15, 1));
      a     = tb + ts - ((len + 1) << size) / 2;
      a     = a & ~((32'd1 << size) - 1);
    end else if (kind == 2 && bus_bytes == 4) begin
      size = 3'd3;  // wider than the bus: SLVERR
    end else if (kind == 3) begin
      burst = 2'b11;  // reserved burst type: SLVERR
    end else if (kind == 4) begin
      burst = ib_pkg::AXI_BURST_WRAP;  // WRAP of 3 beats: SLVERR
      len   = 8'd2;
    end
    return make_burst(write, a, len, size, burst);
  endfunction

  // Queues a burst; waits while too many are outstanding.
  task issue(ib_axi_burst t);
    while (outstanding() >= max_outstanding) @(posedge vif.clk);
    t.issued_at = $time;
    if (t.write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endtask

  task issue_random(bit write);
    ib_axi_burst t;
    t = random_burst(write);
    if (write) fill_write(t, 1'b0);
    issue(t);
  endtask

  function bit gap();
    return !zero_wait && ($urandom_range(99) < gap_pct);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Channel drivers: signals change 1 ps after the rising edge, handshakes are sampled at the
  // falling edge.
  // ---------------------------------------------------------------------------------------------
  task aw_thread();
    ib_axi_burst cur;
    vif.awvalid = 1'b0;
    forever begin
      bit fire;
      @(negedge vif.clk);
      fire = vif.awvalid && vif.awready;
      @(posedge vif.clk);
      #1;
      if (!vrst.rst_n) begin
        vif.awvalid = 1'b0;
        continue;
      end
      if (fire) begin
        cur.aw_done = 1'b1;
        wr_out.push_back(cur);
        amem.write_start(cur);
        vif.awvalid = 1'b0;
      end
      if (!vif.awvalid && aw_q.size() > 0 && !gap()) begin
        cur         = aw_q.pop_front();
        vif.awvalid = 1'b1;
        vif.awid    = cur.id;
        vif.awaddr  = cur.addr;
        vif.awlen   = cur.len;
        vif.awsize  = cur.size;
        vif.awburst = cur.burst;
        vif.awlock  = cur.lock;
      end
    end
  endtask

  task w_thread();
    ib_axi_burst cur;
    int unsigned beat;
    bit          have;
    vif.wvalid = 1'b0;
    have       = 1'b0;
    forever begin
      bit fire;
      @(negedge vif.clk);
      fire = vif.wvalid && vif.wready;
      // A beat taken before its burst's address (AW not accepted now or earlier).
      if (fire && !cur.aw_done && !(vif.awvalid && vif.awready && vif.awaddr == cur.addr
                                    && vif.awid == cur.id)) begin
        w_before_aw++;
      end
      @(posedge vif.clk);
      #1;
      if (!vrst.rst_n) begin
        vif.wvalid = 1'b0;
        have       = 1'b0;
        continue;
      end
      if (fire) begin
        w_beats++;
        if (measure) begin
          if (w_window_beats == 0) w_first = $time;
          w_last = $time;
          w_window_beats++;
        end
        beat++;
        vif.wvalid = 1'b0;
        if (beat > cur.len) have = 1'b0;
      end
      if (!have && w_q.size() > 0) begin
        cur  = w_q.pop_front();
        beat = 0;
        have = 1'b1;
      end
      if (have && !vif.wvalid && !gap()) begin
        vif.wvalid = 1'b1;
        vif.wdata  = (bus_bytes == 8) ? cur.data[beat] : {32'd0, cur.data[beat][31:0]};
        vif.wstrb  = cur.strb[beat];
        vif.wlast  = (beat == cur.len);
      end
    end
  endtask

  task ar_thread();
    ib_axi_burst cur;
    vif.arvalid = 1'b0;
    forever begin
      bit fire;
      @(negedge vif.clk);
      fire = vif.arvalid && vif.arready;
      @(posedge vif.clk);
      #1;
      if (!vrst.rst_n) begin
        vif.arvalid = 1'b0;
        continue;
      end
      if (fire) begin
        cur.beats_done = 0;
        amem.read_start(cur);
        rd_out.push_back(cur);
        vif.arvalid = 1'b0;
      end
      if (!vif.arvalid && ar_q.size() > 0 && !gap()) begin
        cur         = ar_q.pop_front();
        vif.arvalid = 1'b1;
        vif.arid    = cur.id;
        vif.araddr  = cur.addr;
        vif.arlen   = cur.len;
        vif.arsize  = cur.size;
        vif.arburst = cur.burst;
        vif.arlock  = cur.lock;
      end
    end
  endtask

  // Index of the oldest outstanding burst with this ID, or -1.
  static function int find_id(ref ib_axi_burst q[$], bit [3:0] id);
    foreach (q[i]) if (q[i].id == id) return i;
    return -1;
  endfunction

  // Byte of the TCM word that lane i of beat k maps to (32-bit bus: the half a_k[2]).
  function int unsigned word_byte(ib_axi_burst t, int unsigned k, int unsigned i);
    return (bus_bytes == 8) ? i : 4 * t.beat_addr[k][2] + i;
  endfunction

  function void check_write_beats(ib_axi_burst t, output bit any_err);
    any_err = 1'b0;
    for (int unsigned k = 0; k <= t.len; k++) begin
      ib_tcm_grant       g;
      bit          [7:0] exp_be;
      bit          [7:0] beat_be;
      if (log.wr.size() == 0) fail($sformatf("%s beat %0d: no TCM write granted", t.describe(), k));
      g       = log.wr.pop_front();
      beat_be = t.strb[k] & t.lanes(k);
      exp_be  = (bus_bytes == 8) ? beat_be : (8'(beat_be[3:0]) << (4 * t.beat_addr[k][2]));
      if (g.tcm != t.tcm || g.addr[31:3] != t.beat_addr[k][31:3] || g.be !== exp_be) begin
        fail($sformatf(
             "%s beat %0d: TCM %0d write %h be %b, expected TCM %0d word %h be %b",
             t.describe(),
             k,
             g.tcm,
             g.addr,
             g.be,
             t.tcm,
             {
               t.beat_addr[k][31:3], 3'b000
             },
             exp_be
             ));
      end
      for (int unsigned i = 0; i < bus_bytes; i++) begin
        int unsigned wb;
        wb = word_byte(t, k, i);
        if (beat_be[i] && g.wdata[8*wb+:8] !== t.data[k][8*i+:8]) begin
          fail($sformatf(
               "%s beat %0d lane %0d: wrote %h, expected %h",
               t.describe(),
               k,
               i,
               g.wdata[8*wb+:8],
               t.data[k][8*i+:8]
               ));
        end
      end
      if (g.wr_err) any_err = 1'b1;
      beats_paired++;
    end
  endfunction

  task b_thread();
    vif.bready = 1'b0;
    forever begin
      bit       fire;
      bit       stalled;
      bit [3:0] id;
      bit [1:0] resp;
      @(negedge vif.clk);
      fire    = vif.bvalid && vif.bready;
      stalled = vif.bvalid && !vif.bready;
      id      = vif.bid;
      resp    = vif.bresp;
      if (vrst.rst_n && fire) begin
        int                i;
        ib_axi_burst       t;
        bit          [1:0] exp;
        bit                any_err;
        i = find_id(wr_out, id);
        if (i < 0) fail($sformatf("B id %0d without an outstanding write", id));
        if (i != 0) fail($sformatf("B id %0d not in address order", id));
        t = wr_out[i];
        wr_out.delete(i);
        exp = t.decode_resp;
        if (t.decode_resp == ib_pkg::AXI_RESP_OKAY) begin
          check_write_beats(t, any_err);
          if (any_err) exp = ib_pkg::AXI_RESP_SLVERR;
        end
        if (resp !== exp) fail($sformatf("%s: BRESP %0d, expected %0d", t.describe(), resp, exp));
        if (resp == ib_pkg::AXI_RESP_SLVERR) slverr_seen++;
        if (resp == ib_pkg::AXI_RESP_DECERR) decerr_seen++;
        amem.write_done(t, resp);
        writes_done++;
      end
      @(posedge vif.clk);
      #1;
      if (vrst.rst_n && stalled && (vif.bvalid !== 1'b1 || vif.bid !== id
                                    || vif.bresp !== resp)) begin
        fail("B changed before it was taken");
      end
      vif.bready = zero_wait || ($urandom_range(99) < b_ready_pct);
    end
  endtask

  function void check_read_beat(ib_axi_burst t, int unsigned k, bit [63:0] rdata, bit [1:0] rresp);
    ib_tcm_grant       g;
    bit          [1:0] exp_resp;
    bit          [1:0] halves;
    string             err;
    if (t.decode_resp != ib_pkg::AXI_RESP_OKAY) begin
      if (rresp !== t.decode_resp || rdata !== '0) begin
        fail($sformatf(
             "%s beat %0d: RRESP %0d data %h, expected %0d with zero data",
             t.describe(),
             k,
             rresp,
             rdata,
             t.decode_resp
             ));
      end
      return;
    end
    if (log.rd.size() == 0) fail($sformatf("%s beat %0d: no TCM read granted", t.describe(), k));
    g = log.rd.pop_front();
    if (g.tcm != t.tcm || g.addr[31:3] != t.beat_addr[k][31:3]) begin
      fail($sformatf(
           "%s beat %0d: TCM %0d read %h, expected TCM %0d word %h",
           t.describe(),
           k,
           g.tcm,
           g.addr,
           t.tcm,
           {
             t.beat_addr[k][31:3], 3'b000
           }
           ));
    end
    halves = '0;
    for (int unsigned i = t.lane_lo[k]; i <= t.lane_hi[k]; i++) begin
      halves[word_byte(t, k, i)/4] = 1'b1;
    end
    exp_resp = ((halves & g.uncorr) != '0) ? ib_pkg::AXI_RESP_SLVERR : ib_pkg::AXI_RESP_OKAY;
    if (rresp !== exp_resp) begin
      fail($sformatf(
           "%s beat %0d: RRESP %0d, expected %0d (uncorr %b)",
           t.describe(),
           k,
           rresp,
           exp_resp,
           g.uncorr
           ));
    end
    if (g.known) begin
      for (int unsigned i = t.lane_lo[k]; i <= t.lane_hi[k]; i++) begin
        int unsigned wb;
        wb = word_byte(t, k, i);
        if (rdata[8*i+:8] !== g.rdata[8*wb+:8]) begin
          fail($sformatf(
               "%s beat %0d lane %0d: read %h, TCM gave %h",
               t.describe(),
               k,
               i,
               rdata[8*i+:8],
               g.rdata[8*wb+:8]
               ));
        end
      end
    end
    if (rresp == ib_pkg::AXI_RESP_OKAY) begin
      err = amem.check_beat(t, k, rdata);
      if (err != "") fail($sformatf("%s beat %0d: %s", t.describe(), k, err));
    end else begin
      slverr_seen++;
    end
    beats_paired++;
  endfunction

  task r_thread();
    vif.rready = 1'b0;
    forever begin
      bit        fire;
      bit        stalled;
      bit [ 3:0] id;
      bit [63:0] data;
      bit [ 1:0] resp;
      bit        last;
      @(negedge vif.clk);
      fire    = vif.rvalid && vif.rready;
      stalled = vif.rvalid && !vif.rready;
      id      = vif.rid;
      data    = (bus_bytes == 8) ? vif.rdata : {32'd0, vif.rdata[31:0]};
      resp    = vif.rresp;
      last    = vif.rlast;
      if (vrst.rst_n && fire) begin
        int          i;
        ib_axi_burst t;
        i = find_id(rd_out, id);
        if (i < 0) fail($sformatf("R id %0d without an outstanding read", id));
        if (i != 0) fail($sformatf("R id %0d not in address order", id));
        t = rd_out[i];
        check_read_beat(t, t.beats_done, data, resp);
        if (last !== (t.beats_done == t.len)) begin
          fail($sformatf("%s beat %0d: RLAST %b", t.describe(), t.beats_done, last));
        end
        if (resp == ib_pkg::AXI_RESP_DECERR) decerr_seen++;
        t.beats_done++;
        r_beats++;
        if (t.beats_done > t.len) begin
          rd_out.delete(i);
          reads_done++;
        end
      end
      @(posedge vif.clk);
      #1;
      if (vrst.rst_n && stalled && (vif.rvalid !== 1'b1 || vif.rid !== id
                                    || vif.rresp !== resp || vif.rlast !== last
                                    || ((bus_bytes == 8) ? vif.rdata : {32'd0, vif.rdata[31:0]})
                                       !== data)) begin
        fail("R changed before it was taken");
      end
      vif.rready = zero_wait || ($urandom_range(99) < r_ready_pct);
    end
  endtask

  // Reset of master and slave together: everything outstanding is dropped.
  function void flush();
    aw_q.delete();
    w_q.delete();
    ar_q.delete();
    wr_out.delete();
    rd_out.delete();
    amem.clear();
  endfunction

  task run();
    fork
      aw_thread();
      w_thread();
      ar_thread();
      b_thread();
      r_thread();
    join_none
  endtask

endclass : ib_axi_master
