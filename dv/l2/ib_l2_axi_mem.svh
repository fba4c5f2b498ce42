// ib_l2_axi_mem: AXI4 memory slave of the L2's master: random ready, random latency per burst,
// bursts of different IDs answered out of order (one ID's in order), SLVERR on a fraction of
// the reads (data then random) and of the uncached writes (the data are written). It checks the
// burst forms of the L2's IDs (doc/l2.rst: line reads WRAP, write-backs INCR, a line each), one
// transaction per ID, and that each core's NoSnoop requests arrive in the core's order.
// Exclusive accesses (AMBA AXI4, exclusive accesses): one monitor per ID; an exclusive read sets
// its ID's monitor to its address, size and length and is answered EXOKAY; an exclusive write
// succeeds (EXOKAY, memory written) only when its ID's monitor holds the same address, size and
// length and no write has reached those bytes since, else it is answered OKAY and writes
// nothing; every write that reaches memory clears the monitors of the bytes it writes. An
// exclusive write whose ID still has a read outstanding is an error (the write part starts
// after the read part has completed).
// Knobs for the directed scenarios: AW acceptance rate, B latency counted from the commit of
// the write (its last W beat and its AW), and writes that reach memory only at their B.
class ib_l2_axi_mem;
  virtual ib_l2_axi_if vif;
  ib_l2_ref ref_m;
  ib_l2_agent agents[2];
  byte unsigned mem[int unsigned];
  int unsigned lat_max = 30;
  int unsigned rd_err_pm = 20;  // per mille of reads answered with SLVERR
  int unsigned wr_err_pm = 50;  // per mille of uncached writes answered with SLVERR
  int unsigned ready_pct = 70;
  int aw_ready_pct = -1;  // AW acceptance in percent (-1: ready_pct)
  int unsigned b_lat_min = 0;  // with b_lat_max > 0: B this many cycles after the commit ...
  int unsigned b_lat_max = 0;  // ... to this many (else the AW's random latency)
  bit wr_at_b = 0;  // a write's data reach memory at its B handshake (else at its commit)
  // Exclusive monitors, per ID
  bit excl_v[int unsigned];
  logic [31:0] excl_lo[int unsigned];  // first byte monitored
  logic [31:0] excl_hi[int unsigned];  // byte after the last
  logic [7:0] excl_len[int unsigned];
  logic [2:0] excl_size[int unsigned];
  int unsigned n_excl_rd, n_excl_ok, n_excl_fail;
  ib_l2_axi_burst rq[$];  // reads accepted
  ib_l2_axi_burst cur_r;
  ib_l2_axi_burst awq[$];  // writes waiting for their W beats
  ib_l2_axi_burst wcur;  // W beats collected
  ib_l2_axi_burst wdone[$];  // W bursts complete, waiting for their AW
  ib_l2_axi_burst bq[$];  // writes done, B to send
  ib_l2_axi_burst cur_b;
  bit r_hold;
  bit ar_seen, aw_seen;  // the address shown is still waiting for ready
  bit rd_busy[int unsigned];
  bit wr_busy[int unsigned];
  int unsigned n_ar, n_aw, n_rerr, n_berr, n_line_rd, n_line_wr;

  function byte unsigned rd_byte(logic [31:0] a);
    return mem.exists(a) ? mem[a] : mem_init(a);
  endfunction

  // NoSnoop IDs (l2 chapter, AXI IDs): 12 to 15, core c on 12 + c (and 14 + c if the master
  // uses a second ID per core); -1 for the line reads and write-backs.
  function int ns_core(int unsigned id);
    return (id >= 12 && id < 16) ? int'((id - 12) % 2) : -1;
  endfunction

  // Bytes [lo, hi) of a burst (INCR or WRAP: the whole container of a WRAP burst).
  function void span(ib_l2_axi_burst b, output logic [31:0] lo, output logic [31:0] hi);
    int unsigned nb = (b.len + 1) << b.size;
    lo = b.addr & ~32'((1 << b.size) - 1);
    if (b.burst == 2'b10) lo = lo & ~32'(nb - 1);
    hi = lo + nb;
  endfunction

  // A write reaches bytes [lo, hi): the monitors of those bytes are cleared.
  function void excl_clear(logic [31:0] lo, logic [31:0] hi);
    foreach (excl_v[i]) if (excl_v[i] && lo < excl_hi[i] && excl_lo[i] < hi) excl_v[i] = 0;
  endfunction

  function void apply(ib_l2_axi_burst a);
    for (int unsigned k = 0; k < a.wdata.size(); k++) begin
      logic [31:0] ba = a.beat_addr(k) & ~32'(BusBytes - 1);
      for (int unsigned b = 0; b < BusBytes; b++) if (a.wstrb[k][b]) mem[ba+b] = a.wdata[k][b*8+:8];
    end
  endfunction

  function void ns_order(int unsigned c, bit w, logic [31:0] a);
    ib_l2_agent ag = agents[c];
    if (ag.nsq_w.size() == 0 || ag.nsq_w[0] != w || ag.nsq_a[0] != a) begin
      if (ag.nsq_w.size() == 0)
        ref_m.err(
            $sformatf(
            "core %0d NoSnoop %s %h at the AXI master without a request", c, w ? "write" : "read", a
            ));
      else
        ref_m.err($sformatf(
                  "core %0d NoSnoop %s %h at the AXI master; next in order: %s %h",
                  c,
                  w ? "write" : "read",
                  a,
                  ag.nsq_w[0] ? "write" : "read",
                  ag.nsq_a[0]
                  ));
      // Resynchronize on the request seen, so that one reordering is reported once.
      foreach (ag.nsq_a[i])
      if (ag.nsq_w[i] == w && ag.nsq_a[i] == a) begin
        ag.nsq_w.delete(i);
        ag.nsq_a.delete(i);
        break;
      end
      return;
    end
    void'(ag.nsq_w.pop_front());
    void'(ag.nsq_a.pop_front());
  endfunction

  function void check_form(string ch, int unsigned id, int unsigned len, int unsigned size,
                           logic [1:0] burst);
    bit wrap_ok = (id < L2AxiIdWbb && ch == "AR") ? burst == 2'b10 : burst == 2'b01;
    if (id >= 16) ref_m.err($sformatf("%s id %0d not an ID of the L2", ch, id));
    else if (ns_core(id) < 0 && (len != Beats - 1 || size != SizeBus || !wrap_ok))
      ref_m.err($sformatf(
                "%s id %0d: len %0d size %0d burst %0d is not a line", ch, id, len, size, burst));
  endfunction

  function ib_l2_axi_burst mk(logic [7:0] id, logic [31:0] addr, logic [7:0] len, logic [2:0] size,
                              logic [1:0] burst);
    ib_l2_axi_burst b = new();
    b.id    = id;
    b.addr  = addr;
    b.len   = len;
    b.size  = size;
    b.burst = burst;
    b.due   = ref_m.cycle + 1 + $urandom_range(0, lat_max);
    if ($urandom_range(0, 9) == 0) b.due += 3 * lat_max;
    return b;
  endfunction

  function void commit(ib_l2_axi_burst a, ib_l2_axi_burst w);
    logic [31:0] lo, hi;
    bit write = 1;
    if (w.wdata.size() != a.len + 1)
      ref_m.err($sformatf("AW id %0d len %0d: %0d W beats", a.id, a.len, w.wdata.size()));
    a.wdata = w.wdata;
    a.wstrb = w.wstrb;
    a.resp  = 2'b00;
    span(a, lo, hi);
    if (a.lock) begin
      write = excl_v.exists(a.id) && excl_v[a.id] && excl_lo[a.id] == lo && excl_hi[a.id] == hi &&
          excl_len[a.id] == a.len && excl_size[a.id] == a.size;
      if (write) n_excl_ok++;
      else n_excl_fail++;
      a.resp = write ? 2'b01 : 2'b00;
    end
    if (write) excl_clear(lo, hi);
    if (write && !wr_at_b) apply(a);
    if (!write) a.wdata.delete();
    a.err = !a.lock && ns_core(a.id) >= 0 && $urandom_range(0, 999) < wr_err_pm;
    if (a.err) n_berr++;
    if (ns_core(a.id) >= 0) agents[ns_core(a.id)].ns_wr_resp.push_back(a.err ? 2'b10 : a.resp);
    if (a.id >= L2AxiIdWbb && ns_core(a.id) < 0) n_line_wr++;
    if (b_lat_max > 0) a.due = ref_m.cycle + $urandom_range(b_lat_min, b_lat_max);
    bq.push_back(a);
  endfunction

  // The oldest burst of each ID whose time has come; one of them at random.
  function ib_l2_axi_burst pick(ref ib_l2_axi_burst q[$]);
    int cand[$];
    bit seen[int unsigned];
    foreach (q[i]) begin
      if (!seen.exists(q[i].id) && q[i].due <= ref_m.cycle) cand.push_back(i);
      seen[q[i].id] = 1;
    end
    if (cand.size() == 0) return null;
    begin
      int             i = cand[$urandom_range(0, cand.size()-1)];
      ib_l2_axi_burst b = q[i];
      q.delete(i);
      return b;
    end
  endfunction

  // The order of a core's NoSnoop requests is taken where each first shows valid (the
  // slave's ready does not reorder them); a write and a read shown first in one cycle may be
  // in either order.
  function void order_checks();
    bit ar_new = vif.arvalid && !ar_seen && ns_core(vif.arid) >= 0;
    bit aw_new = vif.awvalid && !aw_seen && ns_core(vif.awid) >= 0;
    if (ar_new && aw_new && ns_core(vif.arid) == ns_core(vif.awid)) begin
      ib_l2_agent ag = agents[ns_core(vif.awid)];
      if (ag.nsq_w.size() > 0 && ag.nsq_w[0]) begin
        ns_order(ns_core(vif.awid), 1, vif.awaddr);
        aw_new = 0;
      end
    end
    if (ar_new) ns_order(ns_core(vif.arid), 0, vif.araddr);
    if (aw_new) ns_order(ns_core(vif.awid), 1, vif.awaddr);
    ar_seen = vif.arvalid && !vif.arready;
    aw_seen = vif.awvalid && !vif.awready;
  endfunction

  function void sample ();
    order_checks();
    if (vif.arvalid && vif.arready) begin
      ib_l2_axi_burst b = mk(vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst);
      n_ar++;
      check_form("AR", b.id, b.len, b.size, b.burst);
      if (rd_busy.exists(b.id) && rd_busy[b.id])
        ref_m.err($sformatf("AR id %0d: a read of this ID is outstanding", b.id));
      rd_busy[b.id] = 1;
      b.lock        = vif.arlock;
      b.err         = $urandom_range(0, 999) < rd_err_pm;
      if (b.lock && !b.err) begin
        logic [31:0] lo, hi;
        span(b, lo, hi);
        excl_v[b.id]    = 1;
        excl_lo[b.id]   = lo;
        excl_hi[b.id]   = hi;
        excl_len[b.id]  = b.len;
        excl_size[b.id] = b.size;
        n_excl_rd++;
      end
      if (b.err) n_rerr++;
      if (b.id < L2AxiIdWbb) n_line_rd++;
      // The read's data are taken when it is accepted: writes accepted later do not reach it.
      for (int unsigned k = 0; k <= b.len; k++) begin
        logic [31:0] ba = b.beat_addr(k) & ~32'(BusBytes - 1);
        logic [63:0] d = '0;
        for (int unsigned i = 0; i < BusBytes; i++) d[i*8+:8] = rd_byte(ba + i);
        b.wdata.push_back(b.err ? {$urandom, $urandom} : d);
      end
      if (ns_core(b.id) >= 0) begin
        agents[ns_core(b.id)].ns_rd_resp.push_back(b.err ? 2'b10 : (b.lock ? 2'b01 : 2'b00));
      end
      rq.push_back(b);
    end
    if (vif.awvalid && vif.awready) begin
      ib_l2_axi_burst b = mk(vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst);
      n_aw++;
      check_form("AW", b.id, b.len, b.size, b.burst);
      if (wr_busy.exists(b.id) && wr_busy[b.id])
        ref_m.err($sformatf("AW id %0d: a write of this ID is outstanding", b.id));
      wr_busy[b.id] = 1;
      b.lock        = vif.awlock;
      if (b.lock && rd_busy.exists(b.id) && rd_busy[b.id])
        ref_m.err($sformatf("exclusive AW id %0d while a read of this ID is outstanding", b.id));
      awq.push_back(b);
    end
    if (vif.wvalid && vif.wready) begin
      if (wcur == null) wcur = new();
      wcur.wdata.push_back(vif.wdata);
      wcur.wstrb.push_back(vif.wstrb);
      if (vif.wlast) begin
        wdone.push_back(wcur);
        wcur = null;
      end
    end
    while (awq.size() > 0 && wdone.size() > 0) commit(awq.pop_front(), wdone.pop_front());
    r_hold = vif.rvalid && !vif.rready;
    if (vif.rvalid && vif.rready) begin
      cur_r.beat++;
      if (cur_r.beat == cur_r.len + 1) begin
        if (cur_r.err && cur_r.id < L2AxiIdWbb) ref_m.err_cyc[cur_r.addr>>5] = ref_m.cycle;
        rd_busy[cur_r.id] = 0;
        cur_r             = null;
      end
    end
    if (vif.bvalid && vif.bready) begin
      if (wr_at_b) apply(cur_b);
      wr_busy[cur_b.id] = 0;
      cur_b             = null;
    end
  endfunction

  function void drive();
    vif.arready = $urandom_range(0, 99) < ready_pct;
    vif.awready = $urandom_range(0, 99) < (aw_ready_pct < 0 ? ready_pct : aw_ready_pct);
    vif.wready  = $urandom_range(0, 99) < ready_pct;
    if (cur_r == null) cur_r = pick(rq);
    vif.rvalid = cur_r != null && (r_hold || $urandom_range(0, 3) != 0);
    if (cur_r != null) begin
      vif.rid   = 8'(cur_r.id);
      vif.rdata = cur_r.wdata[cur_r.beat];
      vif.rresp = cur_r.err ? 2'b10 : (cur_r.lock ? 2'b01 : 2'b00);
      vif.rlast = cur_r.beat == cur_r.len;
    end
    if (cur_b == null) cur_b = pick(bq);
    vif.bvalid = cur_b != null;
    if (cur_b != null) begin
      vif.bid   = 8'(cur_b.id);
      vif.bresp = cur_b.err ? 2'b10 : cur_b.resp;
    end
  endfunction
endclass
