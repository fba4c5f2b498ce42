// ib_axi_mem_driver: AXI4 slave responder in front of an ib_axi_mem (for the instruction and
// data masters of ib_top). Accepts up to cfg.max_reads / max_writes bursts; answers each after a
// random latency; responses of one ID keep their order, different IDs are reordered at random
// (cfg.reorder); R beats of a burst are not interleaved with other bursts; random gaps between
// beats and random stalls of every channel; SLVERR/DECERR injected per burst, by error window
// (or per beat, with junk data when configured) or by error rule (one burst, optionally one
// beat); latencies given per address; a dropped burst is never answered (it keeps its ID blocked
// until reset) or, by a drop rule, answered late. Writes apply their strobed bytes when not in
// error. Logs: error and dropped bursts (err_log), write bursts per 32-byte line (line_writes),
// every accepted burst (keep_log). Exclusive accesses (cfg.excl_en): the monitors of the memory
// (ib_axi_mem); a legal exclusive read answered without error sets its ID's monitor when its
// address is accepted and answers EXOKAY on every beat; an exclusive write is decided at its
// first W beat: EXOKAY and written while the monitor holds (unless failed at random by
// cfg.excl_fail_pct), else OKAY and nothing written; errors are answered as for any burst.
// All outputs change right after a rising edge; a valid stays up until its handshake.
class ib_axi_mem_driver;

  ib_axi_vif      vif;
  ib_axi_mem_cfg  cfg;
  ib_axi_mem      mem;
  string          name;
  int unsigned    n_dropped;
  int unsigned    n_err_injected;
  int unsigned    n_late;  // bursts answered late by a drop rule
  int unsigned    n_excl_rd;  // exclusive reads that set a monitor (EXOKAY)
  int unsigned    n_excl_rd_okay;  // exclusive reads answered OKAY (no monitor, rules broken)
  int unsigned    n_excl_wr_ok;  // exclusive writes answered EXOKAY
  int unsigned    n_excl_wr_fail;  // exclusive writes answered OKAY
  int unsigned    n_excl_rand_fail;  // of them, failed at random with the monitor holding
  ib_axi_mem_peer peer;  // another master on the memory (optional)
  int unsigned    n_reads;  // read bursts accepted
  int unsigned    n_writes;  // write bursts accepted
  // Error and dropped bursts, in the order their address was accepted; resp is the response
  // (OKAY for a dropped or late burst).
  typedef struct {
    ib_axi_txn       t;
    bit [1:0]        resp;
    int              beat;     // -1 every beat, else the one read beat in error
    bit              dropped;  // never answered
    bit              late;     // answered late
    longint unsigned cycle;    // cycle of the address handshake
  } err_rec_t;
  err_rec_t err_log[$];
  // Write bursts whose last beat was accepted, per 32-byte line of their address (with error).
  int unsigned line_writes[bit [31:0]];
  bit keep_log = 1'b0;  // keep every accepted burst (with write data) in log_q
  ib_axi_txn log_q[$];

  typedef struct {
    ib_axi_txn       t;
    longint unsigned ready_at;  // first cycle it may be answered
    bit [1:0]        resp;
    int              err_beat;  // -1: resp on every beat, else only on this read beat
    bit              drop;
    bit              excl;      // exclusive access answered EXOKAY if it succeeds
    bit              excl_ok;   // exclusive write: decided to succeed
  } job_t;

  local job_t rd_jobs[$];  // accepted reads, oldest first
  local job_t aw_jobs[$];  // accepted writes waiting for data
  local job_t b_jobs[$];  // writes with data complete, waiting for B
  local job_t r_cur;  // burst being sent on R
  local bit r_active;
  local int unsigned r_beat;
  local bit rvalid_q;
  local bit bvalid_q;
  local job_t b_cur;
  local int unsigned w_beat;
  local longint unsigned cycle;
  local int unsigned stall_left;

  function new(string name, ib_axi_vif vif, ib_axi_mem_cfg cfg, ib_axi_mem mem);
    this.name = name;
    this.vif  = vif;
    this.cfg  = cfg;
    this.mem  = mem;
  endfunction

  local function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  local function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // True when the burst touches [base, base + size).
  local function bit touches(ib_axi_txn t, bit [31:0] base, bit [31:0] size);
    bit [31:0] lo;
    bit [31:0] hi;
    t.byte_range(vif.bus_bytes, lo, hi);
    return hi >= base && lo < base + size;
  endfunction

  // First rule of the burst's kind (error or drop) that the burst hits, consumed; -1 if none.
  local function int take_rule(ib_axi_txn t, bit drop);
    foreach (cfg.rules[i]) begin
      if (cfg.rules[i].count != 0 && cfg.rules[i].drop == drop &&
          cfg.rules[i].is_write == t.is_write && touches(
              t, cfg.rules[i].base, cfg.rules[i].size
          )) begin
        cfg.rules[i].count--;
        return i;
      end
    end
    return -1;
  endfunction

  // Response of a burst: error window, else random injection. Error rules are applied by
  // new_job.
  local function bit [1:0] pick_resp(ib_axi_txn t);
    for (int i = 0; i < cfg.err_base.size() && !cfg.err_per_beat; i++) begin
      if ((cfg.err_dir[i] == 2 || cfg.err_dir[i] == 32'(t.is_write)) && touches(
              t, cfg.err_base[i], cfg.err_size[i]
          )) begin
        return cfg.err_resp[i];
      end
    end
    if (chance(cfg.slverr_pct)) begin
      n_err_injected++;
      return ib_pkg::AXI_RESP_SLVERR;
    end
    if (chance(cfg.decerr_pct)) begin
      n_err_injected++;
      return ib_pkg::AXI_RESP_DECERR;
    end
    return ib_pkg::AXI_RESP_OKAY;
  endfunction

  // Response of beat i: the error window holding the beat (per-beat windows), else the burst's
  // (an error rule on one beat answers only that beat with its error).
  local function bit [1:0] beat_resp(job_t j, int unsigned i);
    bit [31:0] a = j.t.beat_addr(i);
    if (cfg.err_per_beat) begin
      for (int k = 0; k < cfg.err_base.size(); k++) begin
        if (a >= cfg.err_base[k] && a - cfg.err_base[k] < cfg.err_size[k]) return cfg.err_resp[k];
      end
    end
    if (j.err_beat >= 0 && j.err_beat != int'(i)) return ib_pkg::AXI_RESP_OKAY;
    return j.resp;
  endfunction

  local function job_t new_job(ib_axi_txn t, int unsigned lo, int unsigned hi);
    job_t     j;
    int       e = take_rule(t, 1'b0);
    int       d = take_rule(t, 1'b1);
    err_rec_t rec;
    j.t        = t;
    j.ready_at = cycle + urange(lo, hi);
    foreach (cfg.lat_base[k]) begin
      if (!t.is_write && t.addr >= cfg.lat_base[k] && t.addr - cfg.lat_base[k] < 32) begin
        j.ready_at = cycle + cfg.lat_cycles[k];
        cfg.lat_base.delete(k);
        cfg.lat_cycles.delete(k);
        break;
      end
    end
    j.err_beat = -1;
    if (e >= 0) begin
      j.resp     = cfg.rules[e].resp;
      j.err_beat = t.is_write ? -1 : cfg.rules[e].beat;
      n_err_injected++;
    end else begin
      j.resp = pick_resp(t);
    end
    j.drop   = chance(cfg.drop_pct);
    rec.late = 1'b0;
    if (d >= 0) begin
      if (cfg.rules[d].late != 0) begin
        j.drop   = 1'b0;
        rec.late = 1'b1;
        j.ready_at += cfg.rules[d].late;
        n_late++;
      end else begin
        j.drop = 1'b1;
      end
    end
    if (!t.is_write && cfg.data_at_ar) begin
      for (int unsigned i = 0; i < t.beats(); i++) t.data.push_back(read_beat(t, i));
    end
    if (j.drop) n_dropped++;
    if (j.drop || rec.late || j.resp != ib_pkg::AXI_RESP_OKAY) begin
      rec.t       = t;
      rec.resp    = j.resp;
      rec.beat    = j.err_beat;
      rec.dropped = j.drop;
      rec.cycle   = cycle;
      err_log.push_back(rec);
    end
    if (keep_log) log_q.push_back(t);
    if (t.is_write) n_writes++;
    else n_reads++;
    return j;
  endfunction

  // AMBA AXI4 exclusive access rules: 1 to 16 beats, a power of two; at most 128 bytes; the
  // address aligned to the total.
  local function bit excl_legal(ib_axi_txn t);
    int unsigned beats = t.beats();
    int unsigned total = beats * t.bytes_per_beat();
    return beats <= 16 && (beats & (beats - 1)) == 0 && total <= 128 && (t.addr & (total - 1)) == 0;
  endfunction

  // Read and write bursts accepted and not yet answered.
  function int unsigned outstanding();
    return rd_jobs.size() + (r_active ? 1 : 0) + aw_jobs.size() + b_jobs.size() +
        (bvalid_q ? 1 : 0);
  endfunction

  // Error-log entries whose burst touches [base, base + size), accepted at or after cycle `since`,
  // of direction dir (0 reads, 1 writes, 2 both).
  function int unsigned errors_at(bit [31:0] base, bit [31:0] size, longint unsigned since = 0,
                                  int unsigned dir = 2);
    int unsigned n = 0;
    foreach (err_log[i]) begin
      if (err_log[i].cycle >= since && touches(
              err_log[i].t, base, size
          ) && (dir == 2 || dir == 32'(err_log[i].t.is_write)))
        n++;
    end
    return n;
  endfunction

  // Index of the job to answer next, or -1: the oldest job of its ID, ready, not dropped; random
  // among the candidates when reordering.
  local function int pick(ref job_t jobs[$]);
    int        cand         [$];
    bit [15:0] id_seen = '0;
    for (int i = 0; i < jobs.size(); i++) begin
      bit [3:0] id = jobs[i].t.id;
      if (!id_seen[id]) begin
        id_seen[id] = 1'b1;
        if (!jobs[i].drop && jobs[i].ready_at <= cycle) begin
          cand.push_back(i);
          if (!cfg.reorder) break;
        end else if (!cfg.reorder) begin
          break;
        end
      end
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom%cand.size()];
  endfunction

  local function bit [63:0] read_beat(ib_axi_txn t, int unsigned i);
    bit [63:0] d = '0;
    bit [31:0] base = t.beat_addr(i) & ~(vif.bus_bytes - 1);
    bit [ 7:0] lanes = t.beat_lanes(i, vif.bus_bytes);
    for (int unsigned b = 0; b < vif.bus_bytes; b++) begin
      // Lanes outside the beat carry junk, so a master that uses them is caught.
      d[8*b+:8] = lanes[b] ? mem.read8(base + b) : 8'($urandom);
    end
    return d;
  endfunction

  local function void write_beat(job_t j, int unsigned i, bit [63:0] d, bit [7:0] strb);
    bit [31:0] base = j.t.beat_addr(i) & ~(vif.bus_bytes - 1);
    bit [ 7:0] lanes = j.t.beat_lanes(i, vif.bus_bytes);
    if ((strb & ~lanes) != 0) begin
      $error("%s: W beat %0d of %s strobes %h outside the lanes %h", name, i, j.t.sprint(), strb,
             lanes);
    end
    if (keep_log) begin
      j.t.data.push_back(d);
      j.t.strb.push_back(strb);
    end
    if (j.resp != ib_pkg::AXI_RESP_OKAY || (j.excl && !j.excl_ok)) return;
    for (int unsigned b = 0; b < vif.bus_bytes; b++) begin
      if (strb[b]) mem.write8(base + b, d[8*b+:8]);
    end
  endfunction

  function void reset_state();
    rd_jobs.delete();
    aw_jobs.delete();
    b_jobs.delete();
    r_active   = 1'b0;
    rvalid_q   = 1'b0;
    bvalid_q   = 1'b0;
    w_beat     = 0;
    stall_left = 0;
  endfunction

  task drive_idle();
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    vif.rid     <= '0;
    vif.rdata   <= '0;
    vif.rresp   <= '0;
    vif.rlast   <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.bid     <= '0;
    vif.bresp   <= '0;
  endtask

  function int unsigned outstanding_reads();
    return rd_jobs.size() + (r_active ? 1 : 0);
  endfunction

  local task step_read();
    // Handshakes of the last cycle
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      ib_axi_txn t = new();
      t.id    = vif.arid;
      t.addr  = vif.araddr;
      t.len   = vif.arlen;
      t.size  = vif.arsize;
      t.burst = vif.arburst;
      begin
        job_t j = new_job(t, cfg.lat_min, cfg.lat_max);
        if (vif.arlock === 1'b1) begin
          if (cfg.excl_en && excl_legal(
                  t
              ) && j.resp == ib_pkg::AXI_RESP_OKAY && j.err_beat < 0 && !j.drop &&
                  !(t.addr >= cfg.excl_none_base &&
                    t.addr - cfg.excl_none_base < cfg.excl_none_size)) begin
            bit [31:0] lo;
            bit [31:0] hi;
            t.byte_range(vif.bus_bytes, lo, hi);
            mem.excl_set(t.id, t.addr, lo, hi, t.size, t.len);
            j.excl = 1'b1;
            n_excl_rd++;
            if (peer != null) peer.on_excl_read(t.addr);
          end else begin
            n_excl_rd_okay++;
          end
        end
        rd_jobs.push_back(j);
      end
    end
    if (rvalid_q && vif.rready === 1'b1) begin
      rvalid_q = 1'b0;
      r_beat++;
      if (r_beat == r_cur.t.beats()) r_active = 1'b0;
    end
    // Next beat (none starts during a stall)
    if (!rvalid_q && stall_left == 0) begin
      if (!r_active) begin
        int k = pick(rd_jobs);
        if (k >= 0) begin
          r_cur = rd_jobs[k];
          rd_jobs.delete(k);
          r_active = 1'b1;
          r_beat   = 0;
        end
      end
      if (r_active && !(r_beat != 0 && chance(cfg.r_gap_pct))) begin
        bit [1:0] resp = beat_resp(r_cur, r_beat);
        // Data taken at the address handshake (data_at_ar), else now; junk on an error beat.
        bit [63:0] d = (r_beat < r_cur.t.data.size()) ? r_cur.t.data[r_beat] : read_beat(
            r_cur.t, r_beat
        );
        if (resp != ib_pkg::AXI_RESP_OKAY && cfg.err_junk) d = {$urandom, $urandom};
        if (resp == ib_pkg::AXI_RESP_OKAY && r_cur.excl) resp = ib_pkg::AXI_RESP_EXOKAY;
        rvalid_q = 1'b1;
        vif.rid   <= r_cur.t.id;
        vif.rdata <= d;
        vif.rresp <= resp;
        vif.rlast <= (r_beat + 1 == r_cur.t.beats());
      end
    end
    vif.rvalid <= rvalid_q;
    vif.arready <= (outstanding_reads() < cfg.max_reads) && chance(
        cfg.ar_ready_pct
    ) && stall_left == 0;
  endtask

  local task step_write();
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      ib_axi_txn t = new();
      t.is_write = 1'b1;
      t.id       = vif.awid;
      t.addr     = vif.awaddr;
      t.len      = vif.awlen;
      t.size     = vif.awsize;
      t.burst    = vif.awburst;
      begin
        job_t j = new_job(t, 0, 0);
        j.excl = cfg.excl_en && vif.awlock === 1'b1;
        aw_jobs.push_back(j);
      end
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      if (aw_jobs.size() == 0) begin
        $error("%s: W beat accepted without a write burst", name);
      end else begin
        // An exclusive write is decided when its first beat arrives.
        if (w_beat == 0 && aw_jobs[0].excl && aw_jobs[0].resp == ib_pkg::AXI_RESP_OKAY) begin
          ib_axi_txn t = aw_jobs[0].t;
          bit        holds = excl_legal(t) && mem.excl_holds(t.id, t.addr, t.size, t.len);
          bit        rand_fail = holds && chance(cfg.excl_fail_pct);
          aw_jobs[0].excl_ok = holds && !rand_fail;
          if (aw_jobs[0].excl_ok) n_excl_wr_ok++;
          else n_excl_wr_fail++;
          if (rand_fail) n_excl_rand_fail++;
        end
        write_beat(aw_jobs[0], w_beat, vif.wdata, vif.wstrb);
        w_beat++;
        if (w_beat == aw_jobs[0].t.beats()) begin
          job_t        j = aw_jobs.pop_front();
          bit   [31:0] line = j.t.addr & ~32'h1f;
          j.ready_at = (j.ready_at > cycle ? j.ready_at : cycle) +
              urange(cfg.b_lat_min, cfg.b_lat_max);
          if (!line_writes.exists(line)) line_writes[line] = 0;
          line_writes[line]++;
          b_jobs.push_back(j);
          w_beat = 0;
        end
      end
    end
    if (bvalid_q && vif.bready === 1'b1) begin
      bvalid_q = 1'b0;
    end
    if (!bvalid_q && stall_left == 0) begin
      int k = pick(b_jobs);
      if (k >= 0) begin
        b_cur = b_jobs[k];
        b_jobs.delete(k);
        bvalid_q = 1'b1;
        vif.bid <= b_cur.t.id;
        vif.bresp <= (b_cur.excl && b_cur.excl_ok && b_cur.resp == ib_pkg::AXI_RESP_OKAY) ?
            ib_pkg::AXI_RESP_EXOKAY : b_cur.resp;
      end
    end
    vif.bvalid <= bvalid_q;
    vif.awready <= (aw_jobs.size() + b_jobs.size() + (bvalid_q ? 1 : 0) < cfg.max_writes) && chance(
        cfg.aw_ready_pct
    ) && stall_left == 0;
    // Data only for a burst whose address has been accepted.
    vif.wready <= (aw_jobs.size() != 0) && chance(cfg.w_ready_pct) && stall_left == 0;
  endtask

  local function bit idle();
    return rd_jobs.size() == 0 && aw_jobs.size() == 0 && b_jobs.size() == 0 && !r_active &&
           !rvalid_q && !bvalid_q;
  endfunction

  task run();
    drive_idle();
    forever begin
      // Nothing to answer and no request: sleep (ready low) until a valid or the reset changes.
      if (idle() && vif.rst_n === 1'b1 && vif.arvalid !== 1'b1 && vif.awvalid !== 1'b1 &&
          vif.wvalid !== 1'b1) begin
        vif.arready <= 1'b0;
        vif.awready <= 1'b0;
        vif.wready  <= 1'b0;
        @(vif.arvalid or vif.awvalid or vif.wvalid or vif.rst_n);
      end
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        drive_idle();
        continue;
      end
      if (stall_left != 0) stall_left--;
      else if (chance(cfg.stall_pct)) stall_left = urange(1, cfg.stall_max);
      step_read();
      step_write();
    end
  endtask

endclass : ib_axi_mem_driver
