// ib_irq_stim: random interrupt sources at the pins of ib_top for the interrupt tests. While
// enabled, every cycle a source may start an event with probability 1/rate: a level held until
// the retirement port shows the source taken (the device clears its request when served, 0 to 2
// cycles later) or dropped after 1 to 40 cycles (sometimes before it is taken), or a pulse of 1
// to 3 cycles (edge sources; a one-cycle pulse is held across one sampling edge). Source 0 is
// the wake-up source: raised at least every wake_max cycles and held until taken, so that WFI
// always ends.
class ib_irq_stim;

  virtual ib_probe_if probe;
  virtual ib_irq_if irq;
  int unsigned n;
  bit enable;
  int unsigned rate = 40;
  int unsigned wake_max = 300;
  longint unsigned n_events;

  local bit [63:0] level;
  local int unsigned drop_at[64];  // cycles left (0: held until taken)
  local bit hold[64];  // held until taken
  local int unsigned clear_in[64];  // taken: drop after this many cycles (0: none pending)
  local int unsigned since_wake;

  function new(virtual ib_probe_if probe, virtual ib_irq_if irq, int unsigned n);
    this.probe = probe;
    this.irq   = irq;
    this.n     = n;
  endfunction

  local function void start(int unsigned s);
    if (level[s]) return;
    level[s] = 1'b1;
    n_events++;
    case ($urandom % 4)
      0: begin  // pulse
        hold[s]    = 1'b0;
        drop_at[s] = 1 + $urandom % 3;
      end
      1: begin  // level dropped after a while, taken or not
        hold[s]    = 1'b0;
        drop_at[s] = 1 + $urandom % 40;
      end
      default: begin  // level until served
        hold[s]    = 1'b1;
        drop_at[s] = 0;
      end
    endcase
  endfunction

  task run();
    forever begin
      ib_pkg::ib_retire_t r;
      @(posedge probe.clk);
      if (!enable || probe.rst_n !== 1'b1) begin
        level = '0;
        foreach (hold[i]) begin
          hold[i]     = 1'b0;
          clear_in[i] = 0;
        end
        irq.irq <= '0;
        since_wake = 0;
        continue;
      end
      r = probe.retire[0];
      if (r.kind == ib_pkg::RET_INTR && !r.nmi && r.cause[30:0] >= 16) begin
        int unsigned s = r.cause[30:0] - 16;
        if (s < n && level[s]) clear_in[s] = 1 + $urandom % 3;
      end
      for (int unsigned s = 0; s < n; s++) begin
        if (clear_in[s] != 0 && --clear_in[s] == 0) begin
          level[s] = 1'b0;
          hold[s]  = 1'b0;
        end
        if (level[s] && !hold[s] && drop_at[s] != 0 && --drop_at[s] == 0) level[s] = 1'b0;
        if (!level[s] && s != 0 && $urandom % (rate * n) == 0) start(s);
      end
      if (++since_wake >= wake_max || (!level[0] && $urandom % (rate * 4) == 0)) begin
        since_wake = 0;
        if (!level[0]) begin
          level[0]   = 1'b1;
          hold[0]    = 1'b1;
          drop_at[0] = 0;
          n_events++;
        end
      end
      irq.irq <= level;
    end
  endtask

endclass : ib_irq_stim
