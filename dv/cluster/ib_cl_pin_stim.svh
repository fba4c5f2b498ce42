// ib_cl_pin_stim: interrupt pulses on the external pins of both cores, for a program that sets
// up its interrupt controller with rising-edge sources (symbols: cl_pin_src, a bit per source n
// of 1 to 31 that the program enables; cl_pin_n, the pulses per core; cl_pin_ready, the DTCM
// word each core stores 1 to once its controller and handler are set up). After a core's ready
// store, the test raises cl_pin_n pulses on it, each on a random enabled source, 1 to 3 cycles
// wide, the next one 150 to 400 cycles after the last was taken (so an edge is never merged
// with the one before). Checked: each external interrupt record of the core names the source of
// the pulse in flight and comes after it; a pulse that is not taken within MaxWait cycles fails;
// at the end, the takes per core equal the pulses. The latency is counted as the interrupt
// chapter counts it: from the edge that first samples the pin high (E0) to the edge at which the
// record of the handler's first instruction is on the retirement port, checked against the
// chapter's target of 20 cycles.
class ib_cl_pin_stim;

  localparam int unsigned MaxWait = 2000;
  localparam int unsigned Target = 20;

  virtual ib_cl_if        vif;
  bit              [31:0] src_mask;
  int unsigned            n_pulse;
  bit              [31:0] ready_addr;
  bit                     en;
  bit                     ready      [2];
  int unsigned            n_sent     [2];
  int unsigned            n_taken    [2];
  int                     cur_src    [2];  // source of the pulse in flight (-1 none)
  longint unsigned        t_e0       [2];  // its E0
  bit                     in_handler [2];  // taken, first handler instruction not seen yet
  bit              [31:0] vec        [2];
  longint unsigned        next_at    [2];
  int                     width_left [2];
  int unsigned            lat        [$];
  bit                     failed;
  string                  fail_msg;

  function new(virtual ib_cl_if vif);
    this.vif = vif;
    foreach (cur_src[c]) cur_src[c] = -1;
  endfunction

  function void configure(ib_mem_image img);
    if (!img.has_sym("cl_pin_src") || !img.has_sym("cl_pin_n") || !img.has_sym("cl_pin_ready"))
      return;
    en         = 1'b1;
    src_mask   = img.sym("cl_pin_src") & 32'hFFFF_FFFE;
    n_pulse    = img.sym("cl_pin_n");
    ready_addr = img.sym("cl_pin_ready");
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[cl] cycle %0d FAIL: %s", vif.cycle, msg);
  endfunction

  // A record of core c (called before drive, at the falling edge).
  function void record(int c, ib_pkg::ib_retire_t r);
    if (!en) return;
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we && r.mem_addr == ready_addr &&
        r.mem_wdata == 1) begin
      ready[c]   = 1'b1;
      next_at[c] = vif.cycle + 200;
    end
    if (r.kind == ib_pkg::RET_INTR && !r.nmi && r.cause[31] && r.cause[30:0] >= 16) begin
      int n = int'(r.cause[30:0]) - 16;
      if (cur_src[c] < 0 || n != cur_src[c]) begin
        fail($sformatf(
             "core %0d: external interrupt of source %0d taken at pc %h, pulse in flight: %0d",
             c,
             n,
             r.pc,
             cur_src[c]
             ));
        return;
      end
      in_handler[c] = 1'b1;
      vec[c]        = r.next_pc;
    end else if (r.kind == ib_pkg::RET_INSN && in_handler[c] && r.pc == vec[c]) begin
      int unsigned l = int'(vif.cycle - t_e0[c]);
      lat.push_back(l);
      in_handler[c] = 1'b0;
      cur_src[c]    = -1;
      n_taken[c]++;
      next_at[c] = vif.cycle + 150 + $urandom_range(250);
    end
  endfunction

  // Drives the pins for the next rising edge (called at the falling edge).
  function void drive();
    if (!en) return;
    for (int c = 0; c < 2; c++) begin
      if (width_left[c] > 0) begin
        width_left[c]--;
        if (width_left[c] == 0) vif.irq[c] = '0;
      end
      if (cur_src[c] >= 0 && vif.cycle > t_e0[c] + MaxWait) begin
        fail($sformatf(
             "core %0d: the pulse of source %0d (E0 at cycle %0d) not taken in %0d cycles",
             c,
             cur_src[c],
             t_e0[c],
             MaxWait
             ));
        cur_src[c] = -1;
      end
      if (ready[c] && cur_src[c] < 0 && n_sent[c] < n_pulse && vif.cycle >= next_at[c]) begin
        int n;
        do n = $urandom_range(31, 1); while (!src_mask[n]);
        vif.irq[c]    = 64'h1 << n;
        width_left[c] = $urandom_range(3, 1);
        cur_src[c]    = n;
        t_e0[c]       = vif.cycle + 1;
        n_sent[c]++;
      end
    end
  endfunction

  function void report();
    int unsigned     mx = 0;
    longint unsigned sum = 0;
    if (!en) return;
    for (int c = 0; c < 2; c++) begin
      if (n_taken[c] != n_pulse || n_sent[c] != n_pulse) begin
        fail(
            $sformatf(
            "core %0d: %0d pulses sent, %0d taken (%0d expected)", c, n_sent[c], n_taken[c], n_pulse
            ));
      end
    end
    foreach (lat[i]) begin
      // The chapter's count: E0 to the edge that put the record on the port (the pin is driven
      // at a falling edge, the record seen at the falling edge after that edge).
      int unsigned l = lat[i];
      sum += l;
      if (l > mx) mx = l;
      if (l > Target) begin
        fail($sformatf("external interrupt latency %0d cycles, above the target of %0d", l, Target
             ));
      end
    end
    if (lat.size() != 0) begin
      $display("%s", $sformatf({"[cl] pins: %0d/%0d pulses taken per core; latency E0 to the ",
                                "handler's first record: mean %0.1f, max %0d cycles (target %0d)"},
                                 n_taken[0], n_taken[1], real'(sum) / lat.size(), mx, Target));
    end
  endfunction

endclass : ib_cl_pin_stim
