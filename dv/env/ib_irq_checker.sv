// ib_irq_checker: runs the interrupt-controller model (ib_irq_model) beside ib_top and checks
// the core's interrupts against it. Each core clock edge it passes the model the pin levels at
// ib_top, the core-local block's access to the interrupt-controller page (a read is checked
// against the model's prediction, data and error) and the entries and returns on the
// retirement port. At every external interrupt the core takes (RET_INTR, cause 16 + n) the
// model must have presented source n three edges before the record (the check register that
// the core's request register sampled; one edge of tolerance either way).
// Latency: a source whose pin rises (E0, the edge that samples it high) while it can be taken at
// once is armed: enabled, priority above the running level, not already pending, no eligible
// source that beats it, master enable and hardware inputs on, and the core open to it
// (mstatus.MIE or U-mode, mie.MEIE, mnstatus.NMIE in the reference model). It is disarmed by
// anything that may rightly delay it: a trap or NMI, a write to the page, a level dropped, the
// core closing, a source that beats it. An armed source must be taken within limit cycles; its
// latency is counted from E0 to the cycle in which the handler's first instruction (the
// instruction at the vector) is on the retirement port. Takes nested in another handler count
// as preemptions. Worst cases are kept per kind.
// Retake: a source taken again needs a new reason since its previous take: a rising edge at its
// pin, its pin high in level mode, or a software set (PSET), sampled from two edges before the
// previous take's record (an edge that arrives with the acknowledge is kept) up to four edges
// before this take's record (the shortest path from the pin to a take record); without one the
// same request was taken twice. The pins and the page writes are read directly, not the model.
// Progress (progress_limit > 0): the interrupted program, the instructions retired outside
// every trap and NMI handler (entries and MRET/MNRET counted on the retirement port), must
// retire one within progress_limit cycles of the last one; the worst gap is reported.
// Take cost: for an external interrupt taken by the program (no handler open) and served with
// no other entry before the program's next retirement, the cycles from the interrupt's record
// to that retirement (entry, the handler, MRET and the refetch of the interrupted instruction).
class ib_irq_checker;

  virtual ib_probe_if probe;
  virtual ib_irq_if irq;
  ib_pkg::ib_cfg_t cfg;
  ib_irq_model model;
  int unsigned limit = 20;  // cycles, E0 to the handler's first instruction
  bit failed;
  string fail_msg;
  // Results
  longint unsigned n_takes;
  longint unsigned n_reads;  // page reads checked
  longint unsigned n_writes;
  int unsigned take_offset_hist[3];  // presented 4, 3, 2 edges before the take record
  int unsigned n_lat;
  int unsigned n_lat_preempt;
  int unsigned worst_lat;
  int unsigned worst_lat_preempt;
  int unsigned n_armed;
  bit count_only;  // +IRQ_COUNT_UNMATCHED (diagnostic): count takes the model did not present
  int unsigned n_unmatched;
  int unsigned n_unmatched_edge;  // of them, sources in rising-edge mode
  int unsigned progress_limit;  // cycles between program retirements (0: not checked)
  longint unsigned worst_gap;  // longest run of cycles without a program retirement
  longint unsigned n_retakes;  // takes of a source taken before, each with its new reason
  int unsigned take_cost[$];  // cycles per isolated take (see above)

  local bit [63:0] pins_prev;
  local longint unsigned last_rise[64];  // edge at which each pin was last sampled rising
  local bit armed[64];
  local longint unsigned arm_e0[64];
  local bit lat_wait;  // waiting for the handler's first instruction
  local bit [31:0] lat_pc;
  local longint unsigned lat_e0;
  local bit lat_preempt;
  local int unsigned lat_src;
  // Retake check: reasons of the last edges per source (bit k: edge e-k), taken before, and a
  // reason old enough seen since the last take.
  localparam int unsigned ReasonDelay = 4;  // edges from a reason to the earliest take record
  local bit [7:0] reason_hist[64];
  local bit taken_before[64];
  local bit reason_since_take[64];
  // Progress check: open trap entries, open NMI entry, edge of the last program retirement.
  local int unsigned trap_depth;
  local bit in_nmi;
  local longint unsigned last_prog_edge;
  local longint unsigned gap_takes0;  // n_takes at the last program retirement
  local bit cost_wait;  // an isolated take waits for the program's next retirement
  local longint unsigned cost_e0;

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(virtual ib_probe_if probe, virtual ib_irq_if irq, ib_pkg::ib_cfg_t cfg);
    this.probe = probe;
    this.irq   = irq;
    this.cfg   = cfg;
    model      = new(cfg.IrqSources);
    count_only = $test$plusargs("IRQ_COUNT_UNMATCHED");
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
      $display("[%0d] irq checker: %s", probe.cycle, msg);
    end
  endfunction

  local function bit core_open();
    bit [31:0] mst = ib_ref_csr_peek_at(ref_inst, 32'h300);
    bit [31:0] mie = ib_ref_csr_peek_at(ref_inst, 32'h304);
    bit [31:0] mns = ib_ref_csr_peek_at(ref_inst, 32'h744);
    bit        u = ib_ref_get_priv_at(ref_inst) == 0;
    return (mst[3] || u) && mie[11] && mns[3];
  endfunction

  // Source n can be taken at once in the model's current state.
  local function bit takeable(int unsigned n);
    bit [63:0] el = model.eligible();
    if (!model.me || !model.hie || !model.enable[n] || model.prio[n] <= model.lvl) return 1'b0;
    for (int m = 0; m < cfg.IrqSources; m++) begin
      if (m != n && el[m] && model.beats(m, n)) return 1'b0;
    end
    return 1'b1;
  endfunction

  local function void disarm_all();
    foreach (armed[i]) armed[i] = 1'b0;
  endfunction

  local function void check_take(longint unsigned e, int unsigned n);
    bit [6:0] id;
    bit       ok = 1'b0;
    for (int d = 4; d >= 2; d--) begin
      if (!ok && model.presented_at(e - d, id) && id == n) begin
        ok = 1'b1;
        take_offset_hist[4-d]++;
      end
    end
    if (!ok && count_only) begin
      // Diagnostic only (+IRQ_COUNT_UNMATCHED, off in every make target): count and go on.
      n_unmatched++;
      if (model.mode[n]) n_unmatched_edge++;
      return;
    end
    if (!ok) begin
      string h = "";
      for (int d = 6; d >= 1; d--) begin
        bit p = model.presented_at(e - d, id);
        h = {h, $sformatf(" e-%0d:%s", d, p ? $sformatf("%0d", id) : "-")};
      end
      fail($sformatf(
           "core took source %0d but the model did not present it (presented:%s; level %0d, prio %0d, enable %0b, pending %0b, mode %0b, latch %0b, s %0b, pin now %0b, rose at %0d, me %0b hie %0b)",
           n,
           h,
           model.lvl,
           model.prio[n],
           model.enable[n],
           model.pending() >> n & 1,
           model.mode[n],
           model.latch[n],
           model.s[n],
           irq.irq[n],
           last_rise[n],
           model.me,
           model.hie
           ));
    end
  endfunction

  local function void check_read(bit [31:0] off, bit user);
    bit        err;
    bit [31:0] exp = model.read(off, err);
    bit [31:0] mask = '1;
    if (user) err = 1'b1;
    // HIGHEST without a request: only its valid bit is specified
    if (off == ib_irq_model::OffHighest && !exp[31]) mask = 32'h8000_0000;
    n_reads++;
    if (irq.local_err !== err) begin
      fail($sformatf(
           "interrupt page read at %03h: error %0b, model expects %0b", off, irq.local_err, err));
    end else if (!err && ((irq.local_rdata ^ exp) & mask) != 0) begin
      fail($sformatf("interrupt page read at %03h: %h, model expects %h", off, irq.local_rdata, exp
           ));
    end
  endfunction

  local function void retake_reset();
    foreach (reason_hist[i]) begin
      reason_hist[i]       = '0;
      taken_before[i]      = 1'b0;
      reason_since_take[i] = 1'b0;
    end
    trap_depth = 0;
    in_nmi     = 1'b0;
    cost_wait  = 1'b0;
  endfunction

  // Reasons for a new take of each source at this edge: a rise at the pin, the pin high in level
  // mode, a PSET write (pset: the written bits placed at their sources).
  local function void retake_sample(bit [63:0] pins, bit [63:0] pset);
    for (int n = 0; n < cfg.IrqSources; n++) begin
      bit r = (pins[n] && !pins_prev[n]) || (pins[n] && !model.mode[n]) || pset[n];
      reason_hist[n] = {reason_hist[n][6:0], r};
      if (reason_hist[n][ReasonDelay]) reason_since_take[n] = 1'b1;
    end
  endfunction

  local function void retake_check(longint unsigned e, int unsigned n);
    if (taken_before[n]) begin
      n_retakes++;
      if (!reason_since_take[n]) begin
        fail($sformatf(
             "source %0d taken again at cycle %0d without a new edge, level or software set since its previous take",
             n,
             e
             ));
      end
    end
    taken_before[n]      = 1'b1;
    // Reasons of the last edges belong to the next take (an edge with the acknowledge is kept).
    reason_since_take[n] = |reason_hist[n][ReasonDelay-1:0];
  endfunction

  // Entries, returns and program retirements of this edge's records; the gap check.
  local function void progress_step(longint unsigned e, ib_pkg::ib_retire_t r0,
                                    ib_pkg::ib_retire_t r1);
    ib_pkg::ib_retire_t r[2] = '{r0, r1};
    for (int k = 0; k < 2; k++) begin
      if (r[k].kind == ib_pkg::RET_INTR && r[k].nmi) begin
        in_nmi    = 1'b1;
        cost_wait = 1'b0;
      end else if (r[k].kind == ib_pkg::RET_INTR || r[k].kind == ib_pkg::RET_EXC) begin
        cost_wait = r[k].kind == ib_pkg::RET_INTR && r[k].cause[30:0] >= 16 && trap_depth == 0
                 && !in_nmi;
        cost_e0 = e;
        trap_depth++;
      end else if (r[k].kind == ib_pkg::RET_INSN) begin
        if (trap_depth == 0 && !in_nmi) begin
          last_prog_edge = e;
          gap_takes0     = n_takes;
          if (cost_wait) take_cost.push_back(int'(e - cost_e0));
          cost_wait = 1'b0;
        end
        if (r[k].insn == 32'h7020_0073) in_nmi = 1'b0;  // MNRET
        else if (r[k].insn == 32'h3020_0073 && !in_nmi && trap_depth != 0) trap_depth--;  // MRET
      end
    end
    if (e - last_prog_edge > worst_gap) worst_gap = e - last_prog_edge;
    if (progress_limit != 0 && e - last_prog_edge == progress_limit + 1) begin
      fail($sformatf(
           "the interrupted program retired nothing outside the handlers for %0d cycles (from cycle %0d; %0d trap entries open, %0d external takes since, %0d sources eligible now)",
           progress_limit,
           last_prog_edge,
           trap_depth,
           n_takes - gap_takes0,
           $countones(
               model.eligible()
           )
           ));
    end
  endfunction

  task run();
    forever begin
      ib_pkg::ib_retire_t        r0;
      ib_pkg::ib_retire_t        r1;
      longint unsigned           e;
      bit                 [63:0] pins;
      bit                        wr = 1'b0;
      bit                 [31:0] off = '0;
      bit                        take_ext = 1'b0;
      bit                 [ 6:0] take_id = '0;
      bit                        push_only = 1'b0;
      bit                        pop = 1'b0;
      bit                        trap = 1'b0;
      bit                 [63:0] pset;
      @(posedge probe.clk);
      e = probe.cycle;
      if (probe.rst_n !== 1'b1) begin
        model.reset();
        disarm_all();
        retake_reset();
        lat_wait       = 1'b0;
        pins_prev      = '0;
        last_prog_edge = e;
        continue;
      end
      pins = irq.irq;
      r0   = probe.retire[0];
      r1   = probe.retire[1];
      pset = '0;
      // Register access to the interrupt-controller page
      if (irq.local_valid === 1'b1 &&
          (irq.local_addr >> ib_pkg::IbLocalPageLog2) ==
          ((cfg.LocalBase >> ib_pkg::IbLocalPageLog2) + ib_pkg::LPAGE_IRQ)) begin
        off = irq.local_addr & ((1 << ib_pkg::IbLocalPageLog2) - 1);
        if (!irq.local_we) begin
          check_read(off, irq.local_user);
        end else if (!irq.local_user && irq.local_be != 0 && off[1:0] == 0) begin
          wr = 1'b1;
          n_writes++;
          if ((off & ~32'h4) == ib_irq_model::OffPset) begin
            bit [31:0] wm = {
              {8{irq.local_be[3]}}, {8{irq.local_be[2]}}, {8{irq.local_be[1]}}, {8{irq.local_be[0]}}
            };
            pset = off[2] ? {irq.local_wdata & wm, 32'h0} : {32'h0, irq.local_wdata & wm};
          end
          if (irq.local_err !== !model.mapped(off)) begin
            fail($sformatf(
                 "interrupt page write at %03h: error %0b, model expects %0b",
                 off,
                 irq.local_err,
                 !model.mapped(
                     off
                 )
                 ));
          end
        end
      end
      retake_sample(pins, pset);
      progress_step(e, r0, r1);
      // Entries and returns
      if (r0.kind == ib_pkg::RET_INTR) begin
        trap = 1'b1;
        if (!r0.nmi) begin
          bit [30:0] code = r0.cause[30:0];
          if (code >= 16) begin
            take_ext = 1'b1;
            take_id  = 7'(code - 16);
            n_takes++;
            check_take(e, code - 16);
            retake_check(e, code - 16);
          end else begin
            push_only = 1'b1;
          end
        end
      end else if (r0.kind == ib_pkg::RET_EXC || r1.kind == ib_pkg::RET_EXC) begin
        trap      = 1'b1;
        push_only = 1'b1;
      end else if ((r0.kind == ib_pkg::RET_INSN && r0.insn == 32'h3020_0073) ||
                   (r1.kind == ib_pkg::RET_INSN && r1.insn == 32'h3020_0073)) begin
        pop = 1'b1;
      end
      // Latency: the handler's first instruction
      if (lat_wait && r0.kind != ib_pkg::RET_NONE) begin
        if (r0.kind == ib_pkg::RET_INSN && r0.pc == lat_pc) begin
          int unsigned lat = int'(e - 1 - lat_e0);
          if (lat_preempt) begin
            n_lat_preempt++;
            if (lat > worst_lat_preempt) worst_lat_preempt = lat;
          end else begin
            n_lat++;
            if (lat > worst_lat) worst_lat = lat;
          end
          if (lat > limit) begin
            fail($sformatf(
                 "source %0d: %0d cycles from E0 (cycle %0d) to its handler's first instruction, above %0d%s",
                 lat_src,
                 lat,
                 lat_e0,
                 limit,
                 lat_preempt ? " (preemption)" : ""
                 ));
          end
        end
        lat_wait = 1'b0;
      end
      if (take_ext && armed[take_id]) begin
        lat_wait       = 1'b1;
        lat_pc         = r0.next_pc;
        lat_e0         = arm_e0[take_id];
        lat_preempt    = model.stack.size() != 0;
        lat_src        = take_id;
        armed[take_id] = 1'b0;
      end
      if (trap || wr) disarm_all();
      model.step(e, pins, wr, off, irq.local_be, irq.local_wdata, take_ext, take_id, push_only,
                 pop);
      // Arm on a rising pin; disarm what may rightly be delayed; armed and not taken in time
      for (int n = 0; n < cfg.IrqSources; n++) begin
        if (armed[n]) begin
          if (!core_open() || !takeable(n) || (!model.mode[n] && !pins[n])) armed[n] = 1'b0;
          else if (e - arm_e0[n] > limit) begin
            fail($sformatf(
                 "source %0d sampled high at cycle %0d and takeable since, not taken within %0d cycles",
                 n,
                 arm_e0[n],
                 limit
                 ));
            armed[n] = 1'b0;
          end
        end
        if (pins[n] && !pins_prev[n] && !model.latch[n] && !(model.pending() >> n & 1) &&
            core_open() && takeable(
                n
            ) && !lat_wait) begin
          armed[n]  = 1'b1;
          arm_e0[n] = e;
          n_armed++;
        end
      end
      for (int n = 0; n < 64; n++) if (pins[n] && !pins_prev[n]) last_rise[n] = e;
      pins_prev = pins;
    end
  endtask

  // Take cost over the isolated takes: minimum, median, mean and maximum cycles.
  function string cost_report();
    int unsigned     q       [$] = take_cost;
    longint unsigned sum = 0;
    if (q.size() == 0) return "no isolated take measured";
    q.sort();
    foreach (q[i]) sum += q[i];
    return $sformatf(
        "take cost over %0d isolated takes: min %0d, median %0d, mean %0.1f, max %0d cycles",
        q.size(),
        q[0],
        q[q.size()/2],
        real'(sum) / q.size(),
        q[q.size()-1]
    );
  endfunction

  function string report();
    string s = $sformatf(
        "%0d external interrupts taken (model presented them 4/3/2 edges before: %0d/%0d/%0d; %0d retakes of a source, each after a new reason), %0d page reads and %0d writes checked, stack depth up to %0d; latency worst %0d cycles over %0d, preemption worst %0d over %0d (limit %0d); program retirement gap worst %0d cycles (limit %0d)",
        n_takes,
        take_offset_hist[0],
        take_offset_hist[1],
        take_offset_hist[2],
        n_retakes,
        n_reads,
        n_writes,
        model.max_depth,
        worst_lat,
        n_lat,
        worst_lat_preempt,
        n_lat_preempt,
        limit,
        worst_gap,
        progress_limit
    );
    if (count_only) begin
      s = {
        s,
        $sformatf(
            "; %0d takes not presented by the model (%0d edge-mode)", n_unmatched, n_unmatched_edge
        )
      };
    end
    return s;
  endfunction

endclass : ib_irq_checker
