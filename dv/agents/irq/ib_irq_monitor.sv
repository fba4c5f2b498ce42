// ib_irq_monitor: records the cycle at which each interrupt source and the NMI were last seen
// rising at ib_top (the start of an interrupt-latency measurement).
class ib_irq_monitor;

  virtual ib_irq_if             vif;
  string                        name;
  longint unsigned              rise_cycle     [64];
  longint unsigned              nmi_rise_cycle;
  int unsigned                  n_rises;

  local bit              [63:0] prev;
  local bit                     prev_nmi;
  local longint unsigned        cycle;

  function new(string name, virtual ib_irq_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task run();
    forever begin
      // Wake on a change of the inputs only; record at the next sampling edge.
      @(vif.irq or vif.nmi);
      @(posedge vif.clk);
      cycle = vif.cycle;
      for (int s = 0; s < 64; s++) begin
        if (vif.irq[s] === 1'b1 && !prev[s]) begin
          rise_cycle[s] = cycle;
          n_rises++;
        end
      end
      if (vif.nmi === 1'b1 && !prev_nmi) nmi_rise_cycle = cycle;
      prev     = vif.irq;
      prev_nmi = (vif.nmi === 1'b1);
    end
  endtask

endclass : ib_irq_monitor
