// ib_ifetch_monitor: checker and monitor of the AXI4 instruction master (m_axi_i), written from
// the architecture's memory map and the I-cache chapter of the specification:
//  - reads only into AXI memory (cacheable line fills: WRAP bursts of one 32-byte line, full
//    bus-width beats; single transfers while the I-cache is disabled) or the AXI device region
//    (uncached fetch: single transfers of one beat);
//    never into a TCM, the core-local registers, the peripheral port or an unmapped address;
//    ARPROT[2] set (instruction access);
//  - at most one transaction outstanding per ID, and no new transaction on an ID whose late
//    response after a timeout has not ended (quarantine);
//  - per-ID progress timeout (limit in cycles, Cfg.AxiTimeoutReset): a transaction whose last
//    handshake (address or R beat) lies limit cycles back has expired in this cycle unless an R
//    beat of its ID handshakes in this cycle (then it is a normal response); its late beats are
//    counted and the ID is quarantined until the late RLAST.
// For the scoreboard it keeps, per 8-byte fetch block, whether the newest R beat that covered it
// answered an error (SLVERR or DECERR) or its transaction expired: fault_ok() accepts an
// instruction access fault at such an address. It counts reads per region, error beats by
// position (critical beat, later beat), reordered responses, the largest number of reads
// outstanding, expiries and late responses, and records the cycle of every address handshake
// and first beat (miss-latency measurement).
class ib_ifetch_monitor;

  typedef struct {
    bit [3:0]        id;
    bit [31:0]       addr;
    bit [7:0]        len;
    bit [2:0]        size;
    bit [1:0]        burst;
    bit [3:0]        cache;
    bit [2:0]        prot;
    longint unsigned t_ar;
    longint unsigned t_arvalid;   // first cycle of ARVALID for it
    longint unsigned t_first;     // first R beat (0: none yet)
    longint unsigned t_progress;  // last handshake
    int unsigned     beat;
    bit              expired;
    bit              device;
    longint unsigned seq;         // address-handshake order
    bit              err_seen;    // an error beat was answered
  } rd_t;

  // Error event the master must raise (one per transaction: its first error beat or expiry).
  typedef struct {
    ib_pkg::ib_err_kind_e kind;
    bit [31:0]            addr;
    bit [1:0]             resp;
  } exp_event_t;

  ib_axi_pkg::ib_axi_vif vif;
  ib_pkg::ib_cfg_t cfg;
  int unsigned limit;  // timeout in cycles without progress (0: no timeout model)
  bit failed;
  string fail_msg;
  bit verbose;  // print every read (+IFETCH_VERBOSE)
  // Statistics
  int unsigned n_ar_mem;  // reads of AXI memory (line fills and single transfers)
  int unsigned n_ar_single;  // single transfers into AXI memory
  int unsigned n_ar_dev;
  int unsigned n_err_crit;  // error on the first beat of a burst
  int unsigned n_err_later;  // error on a later beat
  int unsigned n_err_dev;  // error on an uncached transfer
  int unsigned n_reordered;  // a burst answered while an older one was outstanding
  int unsigned n_expired;
  int unsigned n_expiry_cycle_beats;  // first beat in the very cycle the counter would expire
  int unsigned n_late_beats;  // beats of expired transactions (dropped by the master)
  int unsigned n_late_done;  // late responses ended (quarantine cleared)
  int unsigned max_outstanding;
  longint unsigned cycle;
  rd_t done_q[$];  // completed reads (when keep)
  bit [31:0] err_beat_addr[$];  // address of every beat answered with an error
  bit [31:0] ar_addr_log[$];  // address of every read, in order
  longint unsigned ar_cycle_log[$];  // and the cycle of its address handshake
  bit keep;
  ib_coverage cov;  // cg_ifetch, when set
  exp_event_t exp_events[$];

  local bit arv_pending;  // ARVALID seen without its handshake yet
  local longint unsigned t_arv;
  local rd_t out[16];
  local bit busy[16];
  local bit quarantined[16];
  local longint unsigned seq;
  // Per 8-byte fetch block (address >> 3): newest beat answered an error or expired (1) or
  // OKAY (0); the cycle it was set.
  local bit blk_err[bit [28:0]];

  function new(ib_axi_pkg::ib_axi_vif vif, ib_pkg::ib_cfg_t cfg);
    this.vif = vif;
    this.cfg = cfg;
    limit    = cfg.AxiTimeoutReset;
    verbose  = $test$plusargs("IFETCH_VERBOSE");
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = {"m_axi_i: ", msg};
      $display("[%0d] ifetch monitor: %s", cycle, msg);
    end
  endfunction

  local function void cover_ev(ib_coverage::ifetch_ev_e e);
    if (cov != null) cov.sample_ifetch(e);
  endfunction

  // An instruction access fault at addr is explained by the bus: the newest beat covering its
  // fetch block answered an error, or its transaction expired.
  function bit fault_ok(bit [31:0] addr);
    bit [28:0] b = addr[31:3];
    return blk_err.exists(b) && blk_err[b];
  endfunction

  // Error beats whose address lies in [lo, lo + size).
  function int unsigned err_beats_in(bit [31:0] lo, bit [31:0] size);
    int unsigned n = 0;
    foreach (err_beat_addr[i]) if (err_beat_addr[i] >= lo && err_beat_addr[i] - lo < size) n++;
    return n;
  endfunction

  // Reads whose address lies in [lo, lo + size) with the address handshake in [from, to).
  function int unsigned reads_in(bit [31:0] lo, bit [31:0] size, longint unsigned from,
                                 longint unsigned to);
    int unsigned n = 0;
    foreach (ar_addr_log[i]) begin
      if (ar_addr_log[i] >= lo && ar_addr_log[i] - lo < size && ar_cycle_log[i] >= from &&
          ar_cycle_log[i] < to)
        n++;
    end
    return n;
  endfunction

  // Compares the master's error events with the expected ones (any order): kind, class, source,
  // requester, ARADDR and the first error RRESP (zero for a timeout). "" when they match.
  function string check_events(ib_pkg::ib_err_event_t got[$]);
    bit used[] = new[got.size()];
    foreach (exp_events[i]) begin
      int k = -1;
      foreach (got[j]) begin
        if (k < 0 && !used[j] && got[j].kind == exp_events[i].kind &&
            got[j].addr == exp_events[i].addr)
          k = j;
      end
      if (k < 0) begin
        return $sformatf(
            "no %s event of the master for the read %h",
            exp_events[i].kind.name(),
            exp_events[i].addr
        );
      end
      used[k] = 1'b1;
      if (got[k].src != ib_pkg::ESRC_AXI_I || got[k].requester != ib_pkg::EREQ_CORE_A ||
          got[k].cls != (exp_events[i].kind == ib_pkg::EKIND_BUS ? ib_pkg::ECLS_UNCORRECTED :
                                                                  ib_pkg::ECLS_FATAL) ||
          got[k].syndrome[1:0] != exp_events[i].resp) begin
        return $sformatf(
            "master event for %h: source %s requester %s class %s syndrome %b (RRESP %0d)",
            got[k].addr,
            got[k].src.name(),
            got[k].requester.name(),
            got[k].cls.name(),
            got[k].syndrome,
            exp_events[i].resp
        );
      end
    end
    foreach (got[j]) begin
      if (!used[j])
        return $sformatf("master event %s for %h not expected", got[j].kind.name(), got[j].addr);
    end
    return "";
  endfunction

  function int unsigned outstanding();
    int unsigned n = 0;
    for (int i = 0; i < 16; i++) n += busy[i];
    return n;
  endfunction

  function bit any_quarantined();
    for (int i = 0; i < 16; i++) if (quarantined[i]) return 1'b1;
    return 1'b0;
  endfunction

  function void reset_state();
    for (int i = 0; i < 16; i++) begin
      busy[i]        = 1'b0;
      quarantined[i] = 1'b0;
    end
  endfunction

  local function void mark(rd_t r, int unsigned beat, bit err);
    ib_axi_pkg::ib_axi_txn        t = new();
    bit                    [31:0] a;
    t.addr           = r.addr;
    t.len            = r.len;
    t.size           = r.size;
    t.burst          = r.burst;
    a                = t.beat_addr(beat);
    // A beat narrower than a fetch block marks the block it lies in.
    blk_err[a[31:3]] = err;
  endfunction

  local function void mark_all(rd_t r, bit err);
    for (int unsigned i = 0; i <= r.len; i++) mark(r, i, err);
  endfunction

  local function void check_ar(rd_t r);
    ib_pkg::ib_region_e rg = ib_pkg::ib_region(cfg, r.addr);
    int unsigned bus = vif.bus_bytes;
    int unsigned line_beats = cfg.CacheLineBytes / bus;
    bit single = r.len == 0 && r.burst == ib_pkg::AXI_BURST_INCR && (1 << r.size) == bus &&
        (r.addr % bus) == 0;
    bit fill = r.burst == ib_pkg::AXI_BURST_WRAP && 32'(r.len) + 1 == line_beats &&
        (1 << r.size) == bus && (r.addr % 8) == 0;
    if (busy[r.id])
      fail($sformatf("read %h on ID %0d, which has a read outstanding", r.addr, r.id));
    if (quarantined[r.id]) begin
      fail($sformatf("read %h on ID %0d, quarantined after a timeout", r.addr, r.id));
    end
    if (r.id >= cfg.AxiMaxReads) begin
      fail($sformatf(
           "read %h on ID %0d: the fill buffers use IDs 0 to %0d", r.addr, r.id, cfg.AxiMaxReads - 1
           ));
    end
    if (r.prot[2:1] != 2'b10) begin
      fail($sformatf("read %h: ARPROT %b is not a secure instruction access", r.addr, r.prot));
    end
    if (rg == ib_pkg::REGION_AXIMEM) begin
      // A line fill (write-back cacheable), or a single transfer of the uncached path while the
      // I-cache is disabled (normal non-cacheable bufferable).
      if (!(fill && r.cache == 4'b1111) && !(single && r.cache == 4'b0011)) begin
        fail($sformatf(
             "read %h: burst %0d len %0d size %0d cache %b, neither a line fill nor a single",
             r.addr,
             r.burst,
             r.len,
             r.size,
             r.cache
             ));
      end
    end else if (rg == ib_pkg::REGION_AXIDEV) begin
      if (!(single && r.cache == 4'b0000)) begin
        fail($sformatf(
             "uncached fetch %h: burst %0d len %0d size %0d cache %b, not a device single",
             r.addr,
             r.burst,
             r.len,
             r.size,
             r.cache
             ));
      end
    end else begin
      fail($sformatf(
           "read %h outside AXI memory and the AXI device region (region %s)", r.addr, rg.name()));
    end
  endfunction

  local function void on_ar();
    rd_t r;
    r.id         = vif.arid;
    r.addr       = vif.araddr;
    r.len        = vif.arlen;
    r.size       = vif.arsize;
    r.burst      = vif.arburst;
    r.cache      = vif.arcache;
    r.prot       = vif.arprot;
    r.t_ar       = cycle;
    r.t_arvalid  = t_arv;
    r.t_first    = 0;
    r.t_progress = cycle;
    r.beat       = 0;
    r.expired    = 1'b0;
    r.device     = ib_pkg::ib_region(cfg, r.addr) == ib_pkg::REGION_AXIDEV;
    r.seq        = seq++;
    r.err_seen   = 1'b0;
    check_ar(r);
    if (r.device) n_ar_dev++;
    else n_ar_mem++;
    if (!r.device && r.len == 0) n_ar_single++;
    cover_ev(
        r.device ? ib_coverage::IF_UNC_DEV :
             r.len == 0 ? ib_coverage::IF_UNC_MEM : ib_coverage::IF_FILL);
    ar_addr_log.push_back(r.addr);
    ar_cycle_log.push_back(cycle);
    if (verbose) begin
      $display("[%0d] m_axi_i: AR id %0d addr %h len %0d burst %0d cache %b prot %b", cycle, r.id,
               r.addr, r.len, r.burst, r.cache, r.prot);
    end
    out[r.id]  = r;
    busy[r.id] = 1'b1;
    if (outstanding() > max_outstanding) max_outstanding = outstanding();
    if (outstanding() >= 2) cover_ev(ib_coverage::IF_OUTSTANDING2);
  endfunction

  local function void on_r();
    bit [3:0] id = vif.rid;
    bit       err = vif.rresp != ib_pkg::AXI_RESP_OKAY;
    if (!busy[id] && !quarantined[id]) begin
      fail($sformatf("R beat on ID %0d without a read outstanding", id));
      return;
    end
    if (out[id].expired) begin
      n_late_beats++;
    end else begin
      if (out[id].beat == 0) begin
        out[id].t_first = cycle;
        // Answered while an older read of another ID is still waiting for its first beat.
        for (int i = 0; i < 16; i++) begin
          if (i != id && busy[i] && !out[i].expired && out[i].beat == 0 && out[i].seq < out[id].seq)
            begin
            n_reordered++;
            cover_ev(ib_coverage::IF_REORDER);
            break;
          end
        end
        if (limit != 0 && cycle - out[id].t_progress == limit) begin
          n_expiry_cycle_beats++;
          cover_ev(ib_coverage::IF_EXPIRY_BEAT);
        end
      end
      if (err) begin
        ib_axi_pkg::ib_axi_txn t = new();
        t.addr  = out[id].addr;
        t.len   = out[id].len;
        t.size  = out[id].size;
        t.burst = out[id].burst;
        err_beat_addr.push_back(t.beat_addr(out[id].beat));
        if (!out[id].err_seen) begin
          exp_event_t e;
          e.kind = ib_pkg::EKIND_BUS;
          e.addr = out[id].addr;
          e.resp = vif.rresp;
          exp_events.push_back(e);
        end
        out[id].err_seen = 1'b1;
        if (out[id].device) n_err_dev++;
        else if (out[id].beat == 0) n_err_crit++;
        else n_err_later++;
        if (!out[id].device) begin
          cover_ev(out[id].beat == 0 ? ib_coverage::IF_ERR_CRIT : ib_coverage::IF_ERR_LATER);
        end
      end
      mark(out[id], out[id].beat, err);
    end
    if (verbose) begin
      $display("[%0d] m_axi_i: R id %0d beat %0d resp %0d last %b%s", cycle, id, out[id].beat,
               vif.rresp, vif.rlast, out[id].expired ? " (late, dropped)" : "");
    end
    out[id].t_progress = cycle;
    out[id].beat++;
    if (vif.rlast === 1'b1) begin
      if (32'(out[id].beat) != 32'(out[id].len) + 1) begin
        fail($sformatf(
             "RLAST on beat %0d of a %0d-beat read on ID %0d", out[id].beat, out[id].len + 1, id));
      end
      if (out[id].expired) begin
        n_late_done++;
        quarantined[id] = 1'b0;
        cover_ev(ib_coverage::IF_LATE_DONE);
      end else if (keep) begin
        done_q.push_back(out[id]);
      end
      busy[id] = 1'b0;
    end
  endfunction

  // Expiry of the transactions without a beat in this cycle.
  local function void check_expiry(bit r_hs, bit [3:0] r_id);
    if (limit == 0) return;
    for (int i = 0; i < 16; i++) begin
      if (busy[i] && !out[i].expired && !(r_hs && r_id == 4'(i)) &&
          cycle - out[i].t_progress >= limit) begin
        out[i].expired = 1'b1;
        quarantined[i] = 1'b1;
        n_expired++;
        mark_all(out[i], 1'b1);
        if (!out[i].err_seen) begin
          exp_event_t e;
          e.kind = ib_pkg::EKIND_TIMEOUT;
          e.addr = out[i].addr;
          e.resp = 2'b00;
          exp_events.push_back(e);
        end
        cover_ev(ib_coverage::IF_EXPIRY);
        if (verbose) begin
          $display("[%0d] m_axi_i: read id %0d addr %h expired", cycle, i, out[i].addr);
        end
      end
    end
  endfunction

  task run();
    forever begin
      if (outstanding() == 0 && vif.arvalid !== 1'b1 && vif.rst_n === 1'b1) begin
        @(vif.arvalid or vif.rst_n);
      end
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        arv_pending = 1'b0;
        continue;
      end
      begin
        bit       r_hs = vif.rvalid === 1'b1 && vif.rready === 1'b1;
        bit [3:0] r_id = vif.rid;
        check_expiry(r_hs, r_id);
        if (r_hs) on_r();
        if (vif.arvalid === 1'b1) begin
          if (!arv_pending) t_arv = cycle;
          arv_pending = 1'b1;
          if (vif.arready === 1'b1) begin
            on_ar();
            arv_pending = 1'b0;
          end
        end
      end
    end
  endtask

endclass : ib_ifetch_monitor
