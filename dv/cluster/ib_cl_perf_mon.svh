// ib_cl_perf_mon: the cluster bench's measurement of the architecture's cluster targets, in core
// cycles, from time stamps taken once per cycle at the falling edge (ib_cl_mon_if, the L2's AXI
// master). Each D-side coherent request of a core to a line of the program's block (symbols
// cl_perf_base, cl_perf_size) is followed from its first valid cycle to its last response beat,
// with the core's last L1 miss (MSHR allocation pulse) before it, the L1's first read answer
// after its critical (first) beat, whether an AR of the L2's master read its line in between
// (an L2 miss) and whether the other core answered a snoop of the line with its dirty data.
// Modes (symbol cl_perf_mode):
//   1 L2 hit: ReadShared without AR and without snoop. Figure: the L1's miss to the critical
//     word answered to the core, bound 14 cycles (the architecture's cluster section: an L1
//     D-cache miss that hits in the L2 returns its critical word within 14 core cycles); also
//     the request handshake to the critical beat on the coherent interface, and from the
//     retirement trace the cycles per load of the program's two walks of dependent loads over
//     the block (the first of L2 hits, the second of L1 hits), reported only.
//   2 upgrade: ReadUnique or CleanUnique whose line the other core held dirty (its snoop answer
//     carried data). Figure: the store's L1 miss to the last beat (or completion) of the answer
//     that makes the line unique, bound 40 cycles (a store to a line Modified in the other core
//     completes within 40 cycles); also the request handshake to that beat.
//   3 streaming: ReadShared without AR, both cores at once. Figure per core: cycles per line
//     from the first beat of its first line to the last beat of its last line, divided by the
//     lines, bound 4 in ftl (the L2 streams a line per four cycles to each core at once) and 8
//     in channel (the L2 chapter: eight 32-bit beats per line there); the two cores' windows
//     must overlap. Reported with it: the most measured requests a core had outstanding and
//     the mean cycles between its request handshakes.
// Every mode expects cl_perf_lines measured transactions per core (a line that missed in the
// L2 where a hit was planned fails the test as a set-up error, it is not counted).
class ib_cl_perf_mon;

  localparam int unsigned HitBound = 14;
  localparam int unsigned UpgBound = 40;
  localparam int unsigned StreamBoundFtl = 4;  // cycles per line and core
  localparam int unsigned StreamBoundChannel = 8;

  typedef struct {
    int unsigned     core;
    bit [3:0]        op;
    bit [3:0]        id;
    bit [26:0]       line;
    longint unsigned t_valid;  // first cycle of the request's valid
    longint unsigned t_hs;     // its handshake
    longint          t_miss;   // the core's last L1 miss at or before t_valid (-1: none)
    longint          t_crit;   // first response beat
    longint          t_last;   // last response beat or the completion
    longint          t_ans;    // the L1's first read answer after t_crit
    bit              ar;       // an AR of the L2's master read the line meanwhile
    bit              snooped;  // the other core was snooped for the line meanwhile
    bit              dirty;    // ... and answered with data
  } txn_t;

  virtual ib_cl_mon_if mvif;
  ib_axi_pkg::ib_axi_vif avif;
  virtual ib_cl_if vif;
  int unsigned mode;  // 0: off
  bit [31:0] base;
  bit [31:0] size;
  int unsigned lines;  // expected measured transactions per core
  txn_t open_q[$];
  txn_t done_q[$];
  longint req_first[2];  // first valid cycle of the pending request
  bit req_pend[2];
  longint last_miss[2];
  bit [26:0] snp_pend_line[2];  // line of the snoop core c answers next
  longint unsigned ret_cyc[2][$];  // mode 1: cycles of the block's load records
  int unsigned max_open[2];  // most measured requests outstanding per core
  longint unsigned hs_cyc[2][$];  // handshakes of the measured requests
  int unsigned stream_bound;
  bit failed;
  string fail_msg;

  function new(virtual ib_cl_mon_if mvif, ib_axi_pkg::ib_axi_vif avif, virtual ib_cl_if vif);
    this.mvif = mvif;
    this.avif = avif;
    this.vif  = vif;
    foreach (last_miss[c]) last_miss[c] = -1;
`ifdef IB_CFG_CHANNEL
    stream_bound = StreamBoundChannel;
`else
    stream_bound = StreamBoundFtl;
`endif
  endfunction

  function void configure(ib_mem_image img);
    if (!img.has_sym("cl_perf_mode")) return;
    mode  = img.sym("cl_perf_mode");
    base  = img.sym("cl_perf_base");
    size  = img.sym("cl_perf_size");
    lines = img.sym("cl_perf_lines");
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[perf] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  local function bit in_block(bit [31:0] a);
    return a >= base && a - base < size;
  endfunction

  local function bit measured_op(bit [3:0] op);
    if (mode == 2)
      return op == 4'(ib_coh_pkg::COH_READ_UNIQUE) || op == 4'(ib_coh_pkg::COH_CLEAN_UNIQUE);
    return op == 4'(ib_coh_pkg::COH_READ_SHARED);
  endfunction

  // One cycle (falling edge: a valid and ready seen now are the handshake of the next edge).
  function void sample ();
    if (mode == 0 || vif.rst_n !== 1'b1) return;
    for (int c = 0; c < 2; c++) begin
      if (mvif.miss[c] === 1'b1) last_miss[c] = longint'(vif.cycle);
      // Read answers of the L1 close the transactions that wait for one.
      if (mvif.rd_answer[c] === 1'b1) begin
        foreach (open_q[i]) begin
          if (open_q[i].core == c && open_q[i].t_crit >= 0 && open_q[i].t_ans < 0 &&
              longint'(vif.cycle) > open_q[i].t_crit) begin
            open_q[i].t_ans = longint'(vif.cycle);
          end
        end
        foreach (done_q[i]) begin
          if (done_q[i].core == c && done_q[i].t_ans < 0 &&
              longint'(vif.cycle) > done_q[i].t_crit) begin
            done_q[i].t_ans = longint'(vif.cycle);
          end
        end
      end
      if (mvif.req_valid[c] === 1'b1 && !req_pend[c]) begin
        req_pend[c]  = 1'b1;
        req_first[c] = longint'(vif.cycle);
      end
      if (mvif.req_valid[c] === 1'b1 && mvif.req_ready[c] === 1'b1) begin
        req_pend[c] = 1'b0;
        if (in_block(mvif.req_addr[c]) && measured_op(mvif.req_op[c])) begin
          txn_t t;
          t.core    = c;
          t.op      = mvif.req_op[c];
          t.id      = mvif.req_id[c];
          t.line    = mvif.req_addr[c][31:5];
          t.t_valid = longint'(req_first[c]);
          t.t_hs    = vif.cycle;
          t.t_miss  = last_miss[c];
          t.t_crit  = -1;
          t.t_last  = -1;
          t.t_ans   = -1;
          t.ar      = 1'b0;
          t.snooped = 1'b0;
          t.dirty   = 1'b0;
          open_q.push_back(t);
          hs_cyc[c].push_back(vif.cycle);
          begin
            int unsigned k = 0;
            foreach (open_q[i]) if (open_q[i].core == c) k++;
            if (k > max_open[c]) max_open[c] = k;
          end
        end
      end
      if (mvif.snp_valid[c] === 1'b1 && mvif.snp_ready[c] === 1'b1) begin
        snp_pend_line[c] = mvif.snp_line[c];
        foreach (open_q[i]) begin
          if (open_q[i].core != c && open_q[i].line == mvif.snp_line[c]) open_q[i].snooped = 1'b1;
        end
      end
      if (mvif.srsp_valid[c] === 1'b1 && mvif.srsp_ready[c] === 1'b1 &&
          mvif.srsp_data[c] === 1'b1) begin
        foreach (open_q[i]) begin
          if (open_q[i].core != c && open_q[i].line == snp_pend_line[c]) open_q[i].dirty = 1'b1;
        end
      end
    end
    if (avif.arvalid === 1'b1 && avif.arready === 1'b1) begin
      foreach (open_q[i]) if (open_q[i].line == avif.araddr[31:5]) open_q[i].ar = 1'b1;
    end
    for (int c = 0; c < 2; c++) begin
      if (mvif.rsp_valid[c] !== 1'b1) continue;
      for (int i = 0; i < open_q.size(); i++) begin
        if (open_q[i].core != c || open_q[i].id != mvif.rsp_id[c]) continue;
        if (open_q[i].t_crit < 0) open_q[i].t_crit = longint'(vif.cycle);
        if (mvif.rsp_last[c] === 1'b1 || mvif.rsp_kind[c] == 1'(ib_coh_pkg::COH_RSP_COMP)) begin
          open_q[i].t_last = longint'(vif.cycle);
          done_q.push_back(open_q[i]);
          open_q.delete(i);
        end
        break;
      end
    end
  endfunction

  // A retirement record of core c (mode 1: the cycle of each load of the block).
  function void record(int c, ib_pkg::ib_retire_t r);
    if (mode != 1 || r.kind != ib_pkg::RET_INSN || !r.mem_valid || r.mem_we) return;
    if (in_block(r.mem_addr)) ret_cyc[c].push_back(vif.cycle);
  endfunction

  // Mean cycles between the records first + 1 .. first + n - 1 of core c and their previous.
  local function real walk_cpl(int c, int first, int n);
    if (ret_cyc[c].size() < first + n || n < 2) return 0.0;
    return real'(ret_cyc[c][first+n-1] - ret_cyc[c][first]) / real'(n - 1);
  endfunction

  local function bit counted(txn_t t);
    if (t.ar) return 1'b0;
    if (mode == 2) return t.dirty;
    return !t.snooped;
  endfunction

  // Mean, maximum and count of a list of figures.
  local function string stats(longint v[$], output longint mx, output real mean);
    longint sum = 0;
    mx = 0;
    foreach (v[i]) begin
      sum += v[i];
      if (v[i] > mx) mx = v[i];
    end
    mean = (v.size() != 0) ? real'(sum) / real'(v.size()) : 0.0;
    return $sformatf("mean %0.2f, max %0d, over %0d", mean, mx, v.size());
  endfunction

  function void report();
    longint fig   [2] [$];
    longint ifc   [2] [$];
    longint mx;
    real    mean;
    longint win_lo[2];
    longint win_hi[2];
    int     n     [2];
    if (mode == 0) return;
    if (open_q.size() != 0)
      fail($sformatf("%0d measured requests without their answer", open_q.size()));
    foreach (win_lo[c]) begin
      win_lo[c] = -1;
      win_hi[c] = -1;
      n[c]      = 0;
    end
    foreach (done_q[i]) begin
      txn_t t = done_q[i];
      if (!counted(t)) continue;
      n[t.core]++;
      if (t.t_miss < 0) begin
        fail($sformatf("core %0d line %h: no L1 miss before its request", t.core, t.line << 5));
        continue;
      end
      if (mode == 1) begin
        if (t.t_ans < 0) begin
          fail($sformatf(
               "core %0d line %h: no read answer after the critical beat", t.core, t.line << 5));
          continue;
        end
        fig[t.core].push_back(t.t_ans - t.t_miss);
        ifc[t.core].push_back(t.t_crit - longint'(t.t_hs));
        if (t.t_ans - t.t_miss > HitBound) begin
          $display("[perf] core %0d line %h: miss at cycle %0d, request %0d (handshake %0d), %s",
                   t.core, t.line << 5, t.t_miss, t.t_valid, t.t_hs,
                   $sformatf("critical beat %0d, answered at %0d: %0d cycles", t.t_crit, t.t_ans,
                             t.t_ans - t.t_miss));
        end
      end else if (mode == 2) begin
        fig[t.core].push_back(t.t_last - t.t_miss);
        ifc[t.core].push_back(t.t_last - longint'(t.t_hs));
        if (t.t_last - t.t_miss > UpgBound) begin
          $display("[perf] core %0d line %h: miss at cycle %0d, request %0d (handshake %0d), %s",
                   t.core, t.line << 5, t.t_miss, t.t_valid, t.t_hs,
                   $sformatf("last beat %0d: %0d cycles", t.t_last, t.t_last - t.t_miss));
        end
      end else begin
        if (win_lo[t.core] < 0 || t.t_crit < win_lo[t.core]) win_lo[t.core] = t.t_crit;
        if (t.t_last > win_hi[t.core]) win_hi[t.core] = t.t_last;
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (n[c] != int'(lines)) begin
        fail($sformatf("core %0d: %0d measured transactions, %0d planned", c, n[c], lines));
      end
      if (mode == 1) begin
        $display("[perf] core %0d L2 hit, L1 miss to critical word answered: %s (bound %0d)", c,
                 stats(fig[c], mx, mean), HitBound);
        if (mx > HitBound)
          fail($sformatf(
               "core %0d: an L2 hit answered %0d cycles after its L1 miss (bound %0d)",
               c,
               mx,
               HitBound
               ));
        $display("[perf] core %0d L2 hit, request handshake to critical beat: %s", c, stats(
                 ifc[c], mx, mean));
        $display("[perf] core %0d retirement trace: %0.2f cycles per dependent load %s %0.2f %s",
                 c, walk_cpl(c, 0, int'(lines)), "hitting in the L2,", walk_cpl(
                 c, int'(lines), int'(lines)), "per L1 hit");
        if (ret_cyc[c].size() != 2 * lines) begin
          fail($sformatf(
               "core %0d: %0d loads of the block retired, %0d planned",
               c,
               ret_cyc[c].size(),
               2 * lines
               ));
        end
      end else if (mode == 2) begin
        $display("[perf] core %0d upgrade of a line Modified in the other core, L1 miss to %s %s",
                 c, "the line unique:", $sformatf("%s (bound %0d)", stats(fig[c], mx, mean),
                                                  UpgBound));
        if (mx > UpgBound)
          fail($sformatf(
               "core %0d: a store to a line Modified in the other core took %0d cycles (bound %0d)",
               c,
               mx,
               UpgBound
               ));
        $display("[perf] core %0d upgrade, request handshake to its last beat: %s", c, stats(
                 ifc[c], mx, mean));
      end else if (n[c] > 0) begin
        real cpl = real'(win_hi[c] - win_lo[c] + 1) / real'(n[c]);
        real gap = (hs_cyc[c].size() > 1) ? real'(hs_cyc[c][$] - hs_cyc[c][0]) /
            real'(hs_cyc[c].size() - 1) : 0.0;
        $display("[perf] core %0d streaming: %0d lines in cycles %0d to %0d, %0.2f cycles %s", c,
                 n[c], win_lo[c], win_hi[c], cpl, $sformatf("per line (bound %0d)", stream_bound));
        $display("[perf] core %0d: at most %0d requests outstanding, %0.2f cycles between %s", c,
                 max_open[c], gap, "request handshakes");
        if (cpl > real'(stream_bound))
          fail($sformatf(
               "core %0d: %0.2f cycles per line streamed from the L2 (bound %0d)",
               c,
               cpl,
               stream_bound
               ));
      end
    end
    if (mode == 3 && n[0] > 0 && n[1] > 0 && (win_hi[0] < win_lo[1] || win_hi[1] < win_lo[0])) begin
      fail("the two cores' streams did not overlap");
    end
  endfunction

endclass : ib_cl_perf_mon
