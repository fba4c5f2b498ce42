// ib_irq_driver: drives the interrupt inputs and the NMI of ib_top. Levels are set or cleared per
// source, pulsed for a number of cycles, or toggled at random (run_random). Changes are applied
// right after a rising edge.
class ib_irq_driver;

  virtual ib_irq_if        vif;
  string                   name;
  bit               [63:0] level;
  bit                      nmi;

  function new(string name, virtual ib_irq_if vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  local task apply();
    bit [63:0] mask = (vif.num_src >= 64) ? '1 : ((64'h1 << vif.num_src) - 1);
    vif.irq <= level & mask;
    vif.nmi <= nmi;
  endtask

  task drive_idle();
    level = '0;
    nmi   = 1'b0;
    apply();
  endtask

  task set_irq(int unsigned src, bit value);
    @(posedge vif.clk);
    level[src] = value;
    apply();
  endtask

  task set_nmi(bit value);
    @(posedge vif.clk);
    nmi = value;
    apply();
  endtask

  // Raises source src for n cycles.
  task pulse_irq(int unsigned src, int unsigned n);
    set_irq(src, 1'b1);
    repeat (n) @(posedge vif.clk);
    level[src] = 1'b0;
    apply();
  endtask

  // Random levels: every cycle each connected source flips with probability 1/flip_div, for n
  // cycles; the NMI is not touched.
  task run_random(int unsigned n, int unsigned flip_div);
    repeat (n) begin
      @(posedge vif.clk);
      for (int unsigned s = 0; s < vif.num_src; s++) begin
        if ($urandom % flip_div == 0) level[s] = !level[s];
      end
      apply();
    end
  endtask

endclass : ib_irq_driver
