// ib_nmi_stim: NMI stimulus for the random and directed tests. While enabled it raises the NMI
// input of ib_top after a random gap of gap_min..gap_max cycles, or (trigger_dev) in the cycle a
// peripheral-port request appears, so that the NMI arrives while a device access is performed
// and its response is outstanding. The request is dropped when the retirement port shows the
// NMI taken (RET_INTR with nmi) or after hold_max cycles (mnstatus.NMIE may be clear). Counts
// raises, NMIs taken and raises made while a peripheral access was outstanding.
class ib_nmi_stim;

  virtual ib_probe_if probe;
  virtual ib_irq_if irq;
  virtual ib_periph_if periph;
  bit enable;
  bit trigger_dev;  // raise on a peripheral-port request instead of after a gap
  int unsigned gap_min = 20;
  int unsigned gap_max = 400;
  int unsigned hold_max = 200;
  int unsigned n_raised;
  int unsigned n_taken;
  int unsigned n_during_dev;  // raised while a peripheral access was outstanding

  function new(virtual ib_probe_if probe, virtual ib_irq_if irq, virtual ib_periph_if periph);
    this.probe  = probe;
    this.irq    = irq;
    this.periph = periph;
  endfunction

  local function bit nmi_retired();
    return probe.retire[0].kind == ib_pkg::RET_INTR && probe.retire[0].nmi === 1'b1;
  endfunction

  task run();
    bit dev_busy;
    forever begin
      int unsigned gap;
      if (!enable || probe.rst_n !== 1'b1) begin
        @(posedge probe.clk);
        continue;
      end
      if (trigger_dev) begin
        // A request, or give up after a while (the program may be in a part without accesses).
        gap = 0;
        do begin
          @(posedge probe.clk);
          gap++;
        end while (periph.req !== 1'b1 && gap < gap_max && enable);
        dev_busy = periph.req === 1'b1 && periph.rvalid !== 1'b1;
        if (!enable || (periph.req !== 1'b1 && $urandom % 4 != 0)) continue;
      end else begin
        gap = gap_min + $urandom % (gap_max - gap_min + 1);
        repeat (gap) @(posedge probe.clk);
        dev_busy = 1'b0;
        if (!enable) continue;
      end
      irq.nmi <= 1'b1;
      n_raised++;
      if (dev_busy) n_during_dev++;
      for (int unsigned c = 0; c < hold_max; c++) begin
        @(posedge probe.clk);
        if (nmi_retired()) begin
          n_taken++;
          break;
        end
        if (probe.rst_n !== 1'b1) break;
      end
      irq.nmi <= 1'b0;
    end
  endtask

endclass : ib_nmi_stim
