// ib_axi_mem_driver: AXI4 slave responder in front of an ib_axi_mem (for the instruction and
// data masters of ib_top). Accepts up to cfg.max_reads / max_writes bursts; answers each after a
// random latency; responses of one ID keep their order, different IDs are reordered at random
// (cfg.reorder); R beats of a burst are not interleaved with other bursts; random gaps between
// beats; SLVERR/DECERR injected per burst or by error window (or per beat, with junk data when
// configured); latencies given per address; a dropped burst is never answered
// (it keeps its ID blocked until reset). Writes apply their strobed bytes when not in error.
// All outputs change right after a rising edge; a valid stays up until its handshake.
class ib_axi_mem_driver;

  ib_axi_vif     vif;
  ib_axi_mem_cfg cfg;
  ib_axi_mem     mem;
  string         name;
  int unsigned   n_dropped;
  int unsigned   n_err_injected;

  typedef struct {
    ib_axi_txn       t;
    longint unsigned ready_at;  // first cycle it may be answered
    bit [1:0]        resp;
    bit              drop;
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

  // Response of a burst: error window, else random injection.
  local function bit [1:0] pick_resp(ib_axi_txn t);
    bit [31:0] first = t.addr;
    bit [31:0] last = t.beat_addr(t.beats() - 1);
    for (int i = 0; i < cfg.err_base.size() && !cfg.err_per_beat; i++) begin
      if ((first >= cfg.err_base[i] && first - cfg.err_base[i] < cfg.err_size[i]) ||
          (last >= cfg.err_base[i] && last - cfg.err_base[i] < cfg.err_size[i])) begin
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

  // Response of beat i: the burst's, or the error window holding the beat (per-beat windows).
  local function bit [1:0] beat_resp(job_t j, int unsigned i);
    bit [31:0] a = j.t.beat_addr(i);
    if (cfg.err_per_beat) begin
      for (int k = 0; k < cfg.err_base.size(); k++) begin
        if (a >= cfg.err_base[k] && a - cfg.err_base[k] < cfg.err_size[k]) return cfg.err_resp[k];
      end
    end
    return j.resp;
  endfunction

  local function job_t new_job(ib_axi_txn t, int unsigned lo, int unsigned hi);
    job_t j;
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
    j.resp = pick_resp(t);
    j.drop = chance(cfg.drop_pct);
    if (!t.is_write && cfg.data_at_ar) begin
      for (int unsigned i = 0; i < t.beats(); i++) t.data.push_back(read_beat(t, i));
    end
    if (j.drop) n_dropped++;
    return j;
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
    if (j.resp != ib_pkg::AXI_RESP_OKAY) return;
    for (int unsigned b = 0; b < vif.bus_bytes; b++) begin
      if (strb[b]) mem.write8(base + b, d[8*b+:8]);
    end
  endfunction

  function void reset_state();
    rd_jobs.delete();
    aw_jobs.delete();
    b_jobs.delete();
    r_active = 1'b0;
    rvalid_q = 1'b0;
    bvalid_q = 1'b0;
    w_beat   = 0;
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
      rd_jobs.push_back(new_job(t, cfg.lat_min, cfg.lat_max));
    end
    if (rvalid_q && vif.rready === 1'b1) begin
      rvalid_q = 1'b0;
      r_beat++;
      if (r_beat == r_cur.t.beats()) r_active = 1'b0;
    end
    // Next beat
    if (!rvalid_q) begin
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
        rvalid_q = 1'b1;
        vif.rid   <= r_cur.t.id;
        vif.rdata <= d;
        vif.rresp <= resp;
        vif.rlast <= (r_beat + 1 == r_cur.t.beats());
      end
    end
    vif.rvalid  <= rvalid_q;
    vif.arready <= (outstanding_reads() < cfg.max_reads) && chance(cfg.ar_ready_pct);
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
      aw_jobs.push_back(new_job(t, 0, 0));
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      if (aw_jobs.size() == 0) begin
        $error("%s: W beat accepted without a write burst", name);
      end else begin
        write_beat(aw_jobs[0], w_beat, vif.wdata, vif.wstrb);
        w_beat++;
        if (w_beat == aw_jobs[0].t.beats()) begin
          job_t j = aw_jobs.pop_front();
          j.ready_at = cycle + urange(cfg.b_lat_min, cfg.b_lat_max);
          b_jobs.push_back(j);
          w_beat = 0;
        end
      end
    end
    if (bvalid_q && vif.bready === 1'b1) begin
      bvalid_q = 1'b0;
    end
    if (!bvalid_q) begin
      int k = pick(b_jobs);
      if (k >= 0) begin
        b_cur = b_jobs[k];
        b_jobs.delete(k);
        bvalid_q = 1'b1;
        vif.bid   <= b_cur.t.id;
        vif.bresp <= b_cur.resp;
      end
    end
    vif.bvalid <= bvalid_q;
    vif.awready <= (aw_jobs.size() + b_jobs.size() + (bvalid_q ? 1 : 0) < cfg.max_writes) && chance(
        cfg.aw_ready_pct
    );
    // Data only for a burst whose address has been accepted.
    vif.wready <= (aw_jobs.size() != 0) && chance(cfg.w_ready_pct);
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
      step_read();
      step_write();
    end
  endtask

endclass : ib_axi_mem_driver
