// ib_dcc_snp_agent: the snoop side of the L2 in the coherent D-cache bench. Sends random snoops
// (to Shared, to Invalid) standing for another core's transactions: mostly to lines the L1
// holds or has a request of, else to any line of the bench; never to a line whose transaction
// the L2 has started and not finished (for a fill, before its acknowledge), and one at a time
// per line (the L2 serializes a line's transactions), so the races are those of the race table:
// a stable line, a Shared line with its CleanUnique queued, a victim in the write-back buffer, an
// Evict on its way, a miss queued. A to-Invalid snoop may stand for a write of the other core:
// a word of the line that no store of the core waits for gets a new value in the L2 and the
// reference. Checks of every answer: one per snoop, by ID; data only for a line the L1 may hold
// dirty and only with was_present; was_present never for a line the L1 cannot hold; a dirty
// answer has the line's beats in ascending order and a clean one a single beat, last on the
// final beat; the data against the reference; a clean answer of a unique line (or a line granted
// Modified) leaves the L2's copy current; a line answered not present had left the array (evict
// pulse) and its Evict follows; a WriteBack queued in the L2 is answered with data; a to-Invalid
// snoop that took the line from the array pulses the line's eviction (the LSU clears a
// reservation there).
class ib_dcc_snp_agent;
  localparam int unsigned RaceStable = 0;  // no request of the L1 of the line in the L2
  localparam int unsigned RaceMiss = 1;  // a ReadShared or ReadUnique queued (no copy yet)
  localparam int unsigned RaceUpgrade = 2;  // a CleanUnique queued
  localparam int unsigned RaceWbb = 3;  // a victim in the write-back buffer (queued or not)
  localparam int unsigned RaceEvict = 4;  // an Evict on its way (queued or not)
  localparam int unsigned CoreIdle = 0;  // core-side activity at the answer
  localparam int unsigned CoreTraffic = 1;  // loads or stores outstanding
  localparam int unsigned CoreAmo = 2;  // an AMO granted, not done
  localparam int unsigned CoreLrsc = 3;  // between an LR and its SC's answer
  localparam int unsigned CoreCbo = 4;  // a cache-block operation or FENCE.I clean
  localparam int unsigned CoreWalk = 5;  // a whole-cache walk runs

  virtual ib_dc_coh_if cvif;
  virtual ib_dc_lsu_if lvif;
  ib_dc_cfg cfg;
  ib_dcc_cfg ccfg;
  ib_dcc_ref refm;
  ib_dcc_l2_agent l2;
  ib_dc_seq_agent seq;
  ib_dc_rd_agent rd;
  ib_dc_st_agent st;
  ib_dcc_snp cur;  // offered, not yet handshaken
  ib_dcc_snp open[$];
  logic [3:0] next_id;
  // Set by the test around its core-side operations (activity for the coverage; the line whose
  // words get no write of the other core while the operation runs)
  int unsigned core_op;
  logic [31:0] core_line;
  bit core_line_valid;
  logic [31:0] sc_addr;  // the SC of an LR/SC (granted, not done) and its data
  logic [31:0] sc_data;
  bit sc_lost;  // a to-Invalid snoop took its line while the SC ran
  bit sc_lost_done;  // ... with the SC's word in its data
  // Evict pulses owed by to-Invalid snoops that took the line from the array
  logic [31:0] pulse_line[$];
  longint unsigned pulse_since[$];
  longint unsigned pulse_deadline[$];
  // Counters and coverage
  int unsigned n_snp;
  int unsigned n_present;
  int unsigned n_data;
  int unsigned n_foreign;
  int unsigned hit[2][4][5];  // op x state x race
  int unsigned hit_core[2][6];  // op x core activity
  int cv_op;
  int cv_state;
  int cv_race;
  int cv_core;

  covergroup cg_snp;
    cp_op: coverpoint cv_op {bins to_shared = {0}; bins to_invalid = {1};}
    cp_state: coverpoint cv_state {
      bins invalid = {0}; bins shared = {1}; bins unique_clean = {2}; bins unique_dirty = {3};
    }
    cp_race: coverpoint cv_race {
      bins stable = {RaceStable};
      bins miss = {RaceMiss};
      bins upgrade = {RaceUpgrade};
      bins wbb = {RaceWbb};
      bins evict = {RaceEvict};
    }
    x_op_state_race: cross cp_op, cp_state, cp_race;
  endgroup

  covergroup cg_core;
    cp_op: coverpoint cv_op {bins to_shared = {0}; bins to_invalid = {1};}
    cp_core: coverpoint cv_core {
      bins idle = {CoreIdle};
      bins traffic = {CoreTraffic};
      bins amo = {CoreAmo};
      bins lrsc = {CoreLrsc};
      bins cbo = {CoreCbo};
      bins walk = {CoreWalk};
    }
    x_op_core: cross cp_op, cp_core;
  endgroup

  function new(virtual ib_dc_coh_if cvif, virtual ib_dc_lsu_if lvif, ib_dc_cfg cfg, ib_dcc_cfg ccfg,
               ib_dcc_ref refm, ib_dcc_l2_agent l2, ib_dc_seq_agent seq, ib_dc_rd_agent rd,
               ib_dc_st_agent st);
    this.cvif = cvif;
    this.lvif = lvif;
    this.cfg  = cfg;
    this.ccfg = ccfg;
    this.refm = refm;
    this.l2   = l2;
    this.seq  = seq;
    this.rd   = rd;
    this.st   = st;
    cg_snp    = new();
    cg_core   = new();
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d snoop: %s", lvif.cycle, what));
  endfunction

  function automatic void reset();
    cur = null;
    open.delete();
    pulse_line.delete();
    pulse_since.delete();
    pulse_deadline.delete();
    cvif.snp_valid = 1'b0;
    cvif.snp_op    = ib_coh_pkg::COH_SNP_TO_SHARED;
    cvif.snp_id    = '0;
    cvif.snp_line  = '0;
    cvif.sr_ready  = 1'b0;
  endfunction

  function automatic bit idle();
    return cur == null && open.size() == 0;
  endfunction

  function automatic bit wb_queued(ib_dcc_line ln);
    return ln.req != null && !ln.req.started && ln.req.op == ib_coh_pkg::COH_WRITE_BACK;
  endfunction

  function automatic int unsigned race_of(ib_dcc_snp s, ib_dcc_line ln);
    if (ln.req != null && !ln.req.started) begin
      case (ln.req.op)
        ib_coh_pkg::COH_READ_SHARED, ib_coh_pkg::COH_READ_UNIQUE: return RaceMiss;
        ib_coh_pkg::COH_CLEAN_UNIQUE:                             return RaceUpgrade;
        ib_coh_pkg::COH_WRITE_BACK:                               return RaceWbb;
        ib_coh_pkg::COH_EVICT:                                    return RaceEvict;
        default:                                                  ;
      endcase
    end
    // The line had left the array when the snoop was sent (its own invalidation pulses too)
    if (ln.dir != ib_coh_pkg::COH_I && !s.in_array) return s.data_valid ? RaceWbb : RaceEvict;
    return RaceStable;
  endfunction

  function automatic int unsigned core_of();
    if (lvif.dc_busy) return CoreWalk;
    if (core_op != 0) return core_op;
    if (!rd.idle() || !st.idle()) return CoreTraffic;
    return CoreIdle;
  endfunction

  // A line to snoop: one the L1 holds, has a request of, or had lately; else any line.
  function automatic logic [31:0] pick_line();
    logic [31:0] hot[$];
    // Half the snoops during an AMO, LR/SC or cache-block operation go to its line
    if (core_line_valid && $urandom_range(1) != 0) return line_of(core_line);
    if ($urandom_range(99) < ccfg.snp_hot_pct) begin
      foreach (l2.lines[l]) begin
        if (l2.lines[l].dir != ib_coh_pkg::COH_I || l2.lines[l].req != null) hot.push_back(l);
      end
      if (hot.size() != 0) return hot[$urandom_range(hot.size()-1)];
    end
    return $urandom_range(99) < 30 ? cfg.ro_line() : cfg.rw_line();
  endfunction

  function automatic void offer();
    logic       [31:0] l;
    ib_dcc_line        ln;
    l  = pick_line();
    ln = l2.line(l);
    // The L2 snoops no line whose transaction it serves (a fill until its acknowledge), and one
    // snoop per line at a time.
    if (ln.busy || ln.snp_open) return;
    foreach (open[k]) if (open[k].id[3:0] == next_id) return;
    cur = new();
    cur.op = $urandom_range(99) < ccfg.inval_pct ? ib_coh_pkg::COH_SNP_TO_INVALID :
        ib_coh_pkg::COH_SNP_TO_SHARED;
    cur.id = 8'(next_id);
    cur.line = l;
    cur.dir = ln.dir;
    cur.offer_cycle = lvif.cycle;
    cur.in_array = ln.dir != ib_coh_pkg::COH_I && !l2.dropped(ln);
    next_id++;
    ln.snp_open = 1;
    trace(l, lvif.cycle, $sformatf("offer %s (L2 view %s)", cur.name(), ln.dir.name()));
  endfunction

  // The other core writes a word of the line (at a to-Invalid snoop): a word no store, AMO or
  // SC of the core waits for.
  function automatic void foreign_write(logic [31:0] l);
    logic [31:0] a;
    logic [31:0] v;
    a = l + 4 * $urandom_range(7);
    if (core_line_valid && line_of(core_line) == l) return;
    for (int i = 0; i < 4; i++) if (refm.pending(a + i)) return;
    foreach (st.q[k]) if (line_of(st.q[k].addr) == l) return;
    v = $urandom();
    refm.foreign_write(a, v);
    for (int i = 0; i < 4; i++) l2.mem[a+i] = v[8*i+:8];
    n_foreign++;
    trace(a, lvif.cycle, $sformatf("other core writes %h", v));
  endfunction

  function automatic void answered(ib_dcc_snp s);
    ib_dcc_line  ln;
    int unsigned st_bin;
    ln = l2.line(s.line);
    n_snp++;
    trace(s.line, lvif.cycle, $sformatf(
          "%s answered present %0d data %0d (L2 view %s)",
          s.name(),
          s.present,
          s.data_valid,
          ln.dir.name()
          ));
    if (s.data_valid && !s.present) fail($sformatf("%s: data without was_present", s.name()));
    if (s.present && ln.dir == ib_coh_pkg::COH_I) begin
      fail($sformatf("%s: was_present for a line the L1 cannot hold", s.name()));
    end
    // Data only for a line held unique, or from the write-back buffer (race table) for a victim
    // whose data a to-Shared snoop took before
    if (s.data_valid && ln.dir != ib_coh_pkg::COH_E
        && !(ln.dir == ib_coh_pkg::COH_S && ln.last_snp_data && (wb_queued(
            ln
        ) || l2.dropped(
            ln
        )))) begin
      fail($sformatf("%s: data for a line held %s (cannot be dirty)", s.name(), ln.dir.name()));
    end
    if (s.beats != (s.data_valid ? Beats : 1)) begin
      fail($sformatf("%s: %0d beats with data_valid %0d", s.name(), s.beats, s.data_valid));
    end
    s.race = race_of(s, ln);
    if (s.present) n_present++;
    if (s.data_valid) begin
      n_data++;
      foreach (s.data[k]) begin
        l2.check_l1_beat(s.line + k * BusBytes, s.data[k], '1, s.name());
        for (int i = 0; i < BusBytes; i++) l2.mem[s.line+k*BusBytes+i] = s.data[k][8*i+:8];
      end
      ln.granted_m = 0;
    end else if (ln.dir == ib_coh_pkg::COH_E) begin
      if (wb_queued(ln)) begin
        fail($sformatf("%s: no data while the line's WriteBack is queued", s.name()));
      end
      if (ln.granted_m && s.present) begin
        fail($sformatf("%s: clean answer for a line granted Modified", s.name()));
      end
      l2.check_l2_copy(ln, s.name());
      ln.granted_m = 0;
    end
    if (!s.present && ln.dir != ib_coh_pkg::COH_I) begin
      // The L1 dropped the line: it left the array, and its Evict (or WriteBack) follows.
      if (!l2.dropped(ln))
        fail($sformatf("%s: not present, but no evict pulse since its fill", s.name()));
      if (ln.granted_m) fail($sformatf("%s: not present for a line granted Modified", s.name()));
      // (MEI: a line a to-Shared snoop gave up owes no Evict)
      if (!(ln.req != null && ln.req.op inside {ib_coh_pkg::COH_EVICT, ib_coh_pkg::COH_WRITE_BACK})
          && !(ccfg.shared_drop_ok && ln.dir == ib_coh_pkg::COH_S)) begin
        ln.evict_owed = 1;
      end
    end
    // Coverage
    st_bin = ln.dir == ib_coh_pkg::COH_I ? 0 : ln.dir == ib_coh_pkg::COH_S ? 1
           : s.data_valid ? 3 : 2;
    cv_op = s.op;
    cv_state = st_bin;
    cv_race = s.race;
    cv_core = core_of();
    hit[cv_op][cv_state][cv_race]++;
    hit_core[cv_op][cv_core]++;
    cg_snp.sample();
    cg_core.sample();
    // LR/SC: a snoop that takes the line while the SC runs lets the SC succeed only if the SC
    // wrote before (its word in the data)
    if (core_op == CoreLrsc && seq.op_open && s.line == line_of(
            sc_addr
        ) && s.present && s.op == ib_coh_pkg::COH_SNP_TO_INVALID) begin
      logic [63:0] b;
      b       = s.data_valid ? s.data[(sc_addr-s.line)/BusBytes] : '0;
      sc_lost = 1;
      if (s.data_valid && b[8*(sc_addr%BusBytes)+:32] == sc_data) sc_lost_done = 1;
    end
    // The state follows the snoop
    if (s.op == ib_coh_pkg::COH_SNP_TO_INVALID || !s.present) begin
      if (s.op == ib_coh_pkg::COH_SNP_TO_INVALID && s.present && s.in_array) begin
        pulse_line.push_back(s.line);
        pulse_since.push_back(ln.fill_cycle);
        pulse_deadline.push_back(lvif.cycle + 2);
      end
      ln.dir = ib_coh_pkg::COH_I;
      if (s.op == ib_coh_pkg::COH_SNP_TO_INVALID && $urandom_range(99) < ccfg.foreign_pct) begin
        foreign_write(s.line);
      end
    end else if (ln.dir == ib_coh_pkg::COH_E) begin
      ln.dir = ib_coh_pkg::COH_S;
    end
    ln.last_snp_valid = 1;
    ln.last_snp_data  = s.data_valid;
    ln.snp_data_since = ln.snp_data_since || s.data_valid;
    ln.snp_open       = 0;
    l2.snoop_answered(ln);
  endfunction

  function automatic void take_beat();
    ib_dcc_snp s;
    int        k;
    k = -1;
    foreach (open[i]) begin
      if (open[i].id[3:0] == cvif.sr_id[3:0]) begin
        k = i;
        break;
      end
    end
    if (k < 0) begin
      fail($sformatf("snoop answer with ID %0d, no such snoop outstanding", cvif.sr_id));
      return;
    end
    s = open[k];
    if (s.beats == 0) begin
      s.present    = cvif.sr_present;
      s.data_valid = cvif.sr_data_valid;
    end else if (cvif.sr_present !== s.present || cvif.sr_data_valid !== s.data_valid) begin
      fail($sformatf("%s: was_present or data_valid change within the answer", s.name()));
    end
    s.data.push_back(cvif.sr_data);
    s.beats++;
    if (cvif.sr_last === 1'b1) begin
      open.delete(k);
      answered(s);
    end else if (s.beats >= (s.data_valid ? Beats : 1)) begin
      fail($sformatf("%s: beat %0d without last", s.name(), s.beats));
    end
  endfunction

  function automatic void sample ();
    if (!lvif.rst_n) return;
    if (cur != null && cvif.snp_valid && cvif.snp_ready) begin
      cur.hs_cycle = lvif.cycle;
      l2.line(cur.line).snp_taken = 1;
      open.push_back(cur);
      cur = null;
    end
    if (cvif.sr_valid && cvif.sr_ready) take_beat();
    // Snoops never wait for the L1's own requests (rule 3): accepted and answered in time
    if (cur != null && lvif.cycle > cur.offer_cycle + ccfg.snp_limit) begin
      fail($sformatf("%s offered %0d cycles ago, not accepted", cur.name(), ccfg.snp_limit));
    end
    foreach (open[k]) begin
      if (lvif.cycle > open[k].hs_cycle + ccfg.snp_limit) begin
        fail($sformatf("%s accepted %0d cycles ago, not answered", open[k].name(), ccfg.snp_limit));
      end
    end
    // Evict pulses owed by to-Invalid snoops
    for (int k = 0; k < pulse_line.size(); k++) begin
      if (seq.evicted_since(pulse_line[k], pulse_since[k])) begin
        pulse_line.delete(k);
        pulse_since.delete(k);
        pulse_deadline.delete(k);
        k--;
      end else if (lvif.cycle > pulse_deadline[k]) begin
        fail($sformatf(
             "to-Invalid snoop took %h from the array: no evict pulse (%s)",
             pulse_line[k],
             "a reservation there is not cleared"
             ));
      end
    end
  endfunction

  // A directed snoop of line l (snoops off): offered in the next drive.
  function automatic void send(logic [31:0] l, ib_coh_pkg::coh_snp_op_e op);
    ib_dcc_line ln;
    ln              = l2.line(l);
    cur             = new();
    cur.op          = op;
    cur.id          = 8'(next_id);
    cur.line        = l;
    cur.dir         = ln.dir;
    cur.offer_cycle = lvif.cycle;
    cur.in_array    = ln.dir != ib_coh_pkg::COH_I && !l2.dropped(ln);
    next_id++;
    ln.snp_open = 1;
  endfunction

  function automatic void drive();
    if (!lvif.rst_n) begin
      reset();
      return;
    end
    cvif.sr_ready = $urandom_range(99) < ccfg.sr_ready_pct;
    if (cur == null && ccfg.snoop_en && open.size() < ccfg.snp_max && $urandom_range(
            99
        ) < ccfg.snp_pct) begin
      offer();
    end
    cvif.snp_valid = cur != null;
    if (cur != null) begin
      cvif.snp_op   = cur.op;
      cvif.snp_id   = cur.id;
      cvif.snp_line = cur.line[31:5];
    end
  endfunction

  // The cases the snoop mode must reach: per operation, each state with a stable line, a miss
  // queued, an upgrade queued, a victim in the write-back buffer answered with data, an Evict on
  // its way; each core activity.
  // Without Shared grants (MEI) the Shared state and the upgrade race are not required.
  function automatic void check_cov(bit mei);
    string names[6] = '{"idle", "traffic", "AMO", "LR/SC", "CBO", "walk"};
    for (int o = 0; o < 2; o++) begin
      int unsigned ev;
      for (int s = 0; s < 4; s++) begin
        if (hit[o][s][RaceStable] == 0 && !(mei && s == 1)) begin
          fail($sformatf("coverage: op %0d state %0d stable", o, s));
        end
      end
      if (hit[o][0][RaceMiss] == 0) fail($sformatf("coverage: op %0d with a miss queued", o));
      if (hit[o][1][RaceUpgrade] == 0 && !mei)
        fail($sformatf("coverage: op %0d with an upgrade queued", o));
      if (hit[o][3][RaceWbb] == 0)
        fail($sformatf("coverage: op %0d of a write-back buffer line", o));
      ev = 0;
      for (int s = 0; s < 4; s++) ev += hit[o][s][RaceEvict];
      if (ev == 0) fail($sformatf("coverage: op %0d with an Evict on its way", o));
      for (int c = CoreTraffic; c <= CoreWalk; c++) begin
        if (hit_core[o][c] == 0) fail($sformatf("coverage: op %0d during %s", o, names[c]));
      end
    end
  endfunction

  function automatic void report();
    $display("%s: snoop op x state (I S E M) x race (stable miss upgrade wbb evict):", Name);
    for (int o = 0; o < 2; o++) begin
      for (int s = 0; s < 4; s++) begin
        $display("%s:   op %0d state %0d: %0d %0d %0d %0d %0d", Name, o, s, hit[o][s][0],
                 hit[o][s][1], hit[o][s][2], hit[o][s][3], hit[o][s][4]);
      end
      $display("%s:   op %0d core idle traffic AMO LR/SC CBO walk: %0d %0d %0d %0d %0d %0d", Name,
               o, hit_core[o][0], hit_core[o][1], hit_core[o][2], hit_core[o][3], hit_core[o][4],
               hit_core[o][5]);
    end
    $display("%s: snoops %0d (present %0d, with data %0d), writes of the other core %0d", Name,
             n_snp, n_present, n_data, n_foreign);
  endfunction
endclass : ib_dcc_snp_agent
