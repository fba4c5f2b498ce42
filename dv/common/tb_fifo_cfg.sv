// tb_fifo_cfg: random test of one ib_fifo configuration against a queue model.
// Stimulus: a producer that holds valid and data until accepted, a consumer with random ready,
// both with rates that change every 256 cycles (bursts, steady, full and empty phases), rare
// flushes and resets asserted asynchronously in the middle of traffic.
// Checks every cycle: push_ready_o = not full, pop_valid_o, pop_data_o of every pop (oldest
// entry; with FallThrough the entry pushed in the same cycle when empty), count_o.
module tb_fifo_cfg #(
    parameter int unsigned Depth       = 4,
    parameter bit          FallThrough = 1'b0,
    parameter int unsigned Cycles      = 20000,
    parameter string       Name        = "fifo"
) (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam int unsigned CntW = $clog2(Depth + 1);
  typedef logic [15:0] data_t;

  logic             clk;
  logic             rst_n;
  logic             flush;
  logic             push_valid;
  logic             push_ready;
  data_t            push_data;
  logic             pop_valid;
  logic             pop_ready;
  data_t            pop_data;
  logic  [CntW-1:0] count;

  ib_fifo #(
      .Depth      (Depth),
      .T          (data_t),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  data_t       model_q   [$];
  int unsigned push_pct;
  int unsigned pop_pct;
  int unsigned pops;
  int unsigned max_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  localparam int unsigned Rates[5] = '{0, 10, 50, 90, 100};  // percent of cycles

  function automatic int unsigned pick_rate();
    return Rates[$urandom_range(4)];
  endfunction

  task automatic do_reset();
    // Asynchronous assertion at a random point of the cycle, release after the clock edge.
    #(1 + $urandom_range(8));
    rst_n = 1'b0;
    model_q.delete();
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin : main
    bit push_fire;
    bit pop_fire;
    done_o     = 1'b0;
    rst_n      = 1'b0;
    flush      = 1'b0;
    push_valid = 1'b0;
    push_data  = '0;
    pop_ready  = 1'b0;
    push_pct   = 50;
    pop_pct    = 50;
    pops       = 0;
    max_count  = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      if (cyc % 256 == 0) begin
        push_pct = pick_rate();
        pop_pct  = pick_rate();
      end
      if (cyc % 3000 == 1500) begin
        do_reset();
        continue;
      end
      @(negedge clk);
      // Outputs against the model.
      if (push_ready !== (model_q.size() < Depth)) begin
        tb_fail(Name, $sformatf("push_ready %b with %0d entries", push_ready, model_q.size()));
      end
      if (pop_valid !== (model_q.size() > 0 || (FallThrough && push_valid))) begin
        tb_fail(Name, $sformatf("pop_valid %b with %0d entries", pop_valid, model_q.size()));
      end
      if (count !== CntW'(model_q.size())) begin
        tb_fail(Name, $sformatf("count %0d, model %0d", count, model_q.size()));
      end
      push_fire = push_valid && push_ready;
      pop_fire  = pop_valid && pop_ready;
      if (pop_fire) begin
        data_t exp;
        exp = (model_q.size() > 0) ? model_q[0] : push_data;
        if (pop_data !== exp) begin
          tb_fail(Name, $sformatf("popped %h, expected %h", pop_data, exp));
        end
        pops++;
      end
      @(posedge clk);
      if (flush) begin
        model_q.delete();
      end else begin
        if (push_fire) model_q.push_back(push_data);
        if (pop_fire) void'(model_q.pop_front());
      end
      if (model_q.size() > max_count) max_count = model_q.size();
      #1;
      // Next inputs: the producer holds an unaccepted entry.
      if (push_fire || !push_valid || flush) begin
        push_valid = chance(push_pct);
        push_data  = data_t'($urandom());
      end
      pop_ready = chance(pop_pct);
      flush     = ($urandom_range(999) == 0);
    end
    if (pops < Cycles / 8) tb_fail(Name, $sformatf("only %0d pops", pops));
    if (max_count != Depth) tb_fail(Name, $sformatf("never full (max %0d)", max_count));
    $display("%s: %0d pops, depth %0d reached", Name, pops, max_count);
    done_o = 1'b1;
  end

endmodule : tb_fifo_cfg
