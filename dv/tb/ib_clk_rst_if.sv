// ib_clk_rst_if: clock, active-low reset and a cycle counter of one clock domain of the
// testbench. The testbench top generates the clock; tests drive rst_n through the tasks below.
interface ib_clk_rst_if (
    input logic clk  // clock of the domain
);

  logic            rst_n;  // active-low reset, driven by the test
  longint unsigned cycle;  // rising edges since time zero
  longint unsigned period_ps;  // clock period, set by the top (a test may change it)
  bit              hold;  // 1: the top stops this clock (core clock only)

  initial begin
    cycle = 0;
    hold  = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Waits n rising edges.
  task automatic wait_clks(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Waits about n cycles without waking at every edge (coarse waits: watchdogs, polling).
  task automatic sleep_clks(int unsigned n);
    longint unsigned d;
    d = n * period_ps;
    #(d * 1ps);
  endtask

  // Power-on: reset high for a moment, then asserted, so that flops with an asynchronous reset
  // see its falling edge (they start from random values).
  task automatic power_on();
    rst_n = 1'b1;
    #10ps;
    rst_n = 1'b0;
  endtask

  // Asserts reset (asynchronously, between edges) for n cycles, then releases it after an edge.
  task automatic pulse_reset(int unsigned n);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (n) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

endinterface : ib_clk_rst_if
