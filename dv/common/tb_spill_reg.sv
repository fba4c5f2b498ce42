// tb_spill_reg: random test of ib_spill_reg against a queue model: producer holds valid and data
// until accepted, consumer with random ready, rates changing every 256 cycles, rare flushes and
// a reset in the middle of traffic. Checks the order and values of all transfers, that
// in_ready_o and out_valid_o only change at clock edges (registered), and full throughput
// (one transfer per cycle) while both sides are always ready.
module tb_spill_reg (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam string Name = "spill_reg";
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Rates[4] = '{10, 50, 90, 100};  // percent of cycles
  typedef logic [19:0] data_t;

  logic  clk;
  logic  rst_n;
  logic  flush;
  logic  in_valid;
  logic  in_ready;
  data_t in_data;
  logic  out_valid;
  logic  out_ready;
  data_t out_data;

  ib_spill_reg #(
      .T(data_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  data_t       model_q          [$];
  int unsigned in_pct;
  int unsigned out_pct;
  int unsigned outs;
  int unsigned full_rate_outs;
  int unsigned full_rate_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  initial begin : main
    bit   in_fire;
    bit   out_fire;
    logic in_ready_early;
    logic out_valid_early;
    done_o           = 1'b0;
    rst_n            = 1'b0;
    flush            = 1'b0;
    in_valid         = 1'b0;
    in_data          = '0;
    out_ready        = 1'b0;
    in_pct           = 50;
    out_pct          = 50;
    outs             = 0;
    full_rate_outs   = 0;
    full_rate_cycles = 0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      if (cyc % 256 == 0) begin
        in_pct  = Rates[$urandom_range(3)];
        out_pct = Rates[$urandom_range(3)];
      end
      if (cyc == Cycles / 2) begin
        #2;
        rst_n = 1'b0;
        model_q.delete();
        #10;
        rst_n = 1'b1;
      end
      in_ready_early  = in_ready;
      out_valid_early = out_valid;
      @(negedge clk);
      if (in_ready !== in_ready_early || out_valid !== out_valid_early) begin
        tb_fail(Name, "in_ready_o or out_valid_o changed between clock edges");
      end
      if (in_ready !== (model_q.size() < 2)) begin
        tb_fail(Name, $sformatf("in_ready %b with %0d entries", in_ready, model_q.size()));
      end
      if (out_valid !== (model_q.size() > 0)) begin
        tb_fail(Name, $sformatf("out_valid %b with %0d entries", out_valid, model_q.size()));
      end
      in_fire  = in_valid && in_ready;
      out_fire = out_valid && out_ready;
      if (out_fire) begin
        if (out_data !== model_q[0]) begin
          tb_fail(Name, $sformatf("out %h, expected %h", out_data, model_q[0]));
        end
        outs++;
      end
      if (in_pct == 100 && out_pct == 100 && cyc % 256 > 4 && !flush) begin
        full_rate_cycles++;
        if (out_fire) full_rate_outs++;
      end
      @(posedge clk);
      if (flush) begin
        model_q.delete();
      end else begin
        if (out_fire) void'(model_q.pop_front());
        if (in_fire) model_q.push_back(in_data);
      end
      #1;
      if (in_fire || !in_valid || flush) begin
        in_valid = chance(in_pct);
        in_data  = data_t'($urandom());
      end
      out_ready = chance(out_pct);
      flush     = ($urandom_range(999) == 0);
    end
    if (outs < Cycles / 8) tb_fail(Name, $sformatf("only %0d transfers", outs));
    if (full_rate_cycles > 0 && full_rate_outs + 8 < full_rate_cycles) begin
      tb_fail(Name, $sformatf(
              "%0d transfers in %0d cycles at full rate", full_rate_outs, full_rate_cycles));
    end
    $display("%s: %0d transfers, %0d of %0d cycles at full rate", Name, outs, full_rate_outs,
             full_rate_cycles);
    done_o = 1'b1;
  end

endmodule : tb_spill_reg
