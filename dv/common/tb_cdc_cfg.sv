// tb_cdc_cfg: test of ib_cdc_pulse, ib_cdc_handshake and ib_sync between two unrelated clocks
// (periods SrcPeriod and DstPeriod in ps, each half period with random jitter of up to 10 %).
// ib_cdc_pulse: source pulses at random spacings no closer than the documented minimum
// (2 destination periods + 1 source period); every pulse must arrive once, in order, within
// 3 destination periods plus one source period.
// ib_cdc_handshake: a random data stream with a producer that holds valid and data and a consumer
// with random ready; the destination must deliver the same sequence.
// ib_sync: a slow random level; the output may only show values the input had, must not change
// at the first destination edge after a change (two flops), and must follow within 3
// destination periods.
// Both resets are asserted together in the middle of traffic; the models restart.
module tb_cdc_cfg #(
    parameter int unsigned SrcPeriod = 10,
    parameter int unsigned DstPeriod = 13,
    parameter int unsigned Transfers = 2000,
    parameter string       Name      = "cdc"
) (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  typedef logic [23:0] data_t;

  logic  src_clk;
  logic  dst_clk;
  logic  src_rst_n;
  logic  dst_rst_n;
  // ib_cdc_pulse
  logic  src_pulse;
  logic  dst_pulse;
  // ib_cdc_handshake
  logic  hs_src_valid;
  logic  hs_src_ready;
  data_t hs_src_data;
  logic  hs_dst_valid;
  logic  hs_dst_ready;
  data_t hs_dst_data;
  // ib_sync
  logic  sync_d;
  logic  sync_q;

  ib_cdc_pulse u_pulse (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_pulse_i(src_pulse),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_pulse_o(dst_pulse)
  );

  ib_cdc_handshake #(
      .T(data_t)
  ) u_handshake (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_valid_i(hs_src_valid),
      .src_ready_o(hs_src_ready),
      .src_data_i (hs_src_data),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(hs_dst_valid),
      .dst_ready_i(hs_dst_ready),
      .dst_data_o (hs_dst_data)
  );

  ib_sync #(
      .Stages    (2),
      .ResetValue(1'b0),
      .Width     (1)
  ) u_sync (
      .clk_i (dst_clk),
      .rst_ni(dst_rst_n),
      .d_i   (sync_d),
      .q_o   (sync_q)
  );

  // Clocks with jitter: unrelated frequencies and a drifting phase.
  initial begin
    src_clk = 1'b0;
    forever #(SrcPeriod / 2 + $urandom_range(SrcPeriod / 10)) src_clk = !src_clk;
  end
  initial begin
    dst_clk = 1'b0;
    #3;
    forever #(DstPeriod / 2 + $urandom_range(DstPeriod / 10)) dst_clk = !dst_clk;
  end

  localparam int unsigned MaxSrcPeriod = SrcPeriod + 2 * (SrcPeriod / 10);
  localparam int unsigned MaxDstPeriod = DstPeriod + 2 * (DstPeriod / 10);

  time         pulse_times  [$];  // source pulses not yet seen at the destination
  data_t       hs_sent      [$];  // handshake data sent, not yet received
  int unsigned pulses_sent;
  int unsigned pulses_recv;
  int unsigned hs_recv;
  int unsigned sync_changes;
  bit          in_reset;
  bit          stop;

  // Source pulse generator.
  initial begin : pulse_src
    src_pulse = 1'b0;
    wait (!in_reset);
    forever begin
      repeat (1 + (2 * MaxDstPeriod + MaxSrcPeriod) / SrcPeriod + $urandom_range(
          3
      )) begin
        @(posedge src_clk);
      end
      #1;
      if (stop) break;
      if (!in_reset) begin
        src_pulse = 1'b1;
        pulse_times.push_back($time);
        pulses_sent++;
        @(posedge src_clk);
        #1;
        src_pulse = 1'b0;
      end
    end
  end

  // Destination pulse checker.
  always @(posedge dst_clk) begin
    if (dst_rst_n && !in_reset && dst_pulse) begin
      time t0;
      if (pulse_times.size() == 0) tb_fail(Name, "destination pulse without source pulse");
      t0 = pulse_times.pop_front();
      if ($time - t0 > time'(3 * MaxDstPeriod) + time'(MaxSrcPeriod)) begin
        tb_fail(Name, $sformatf("pulse took %0t", $time - t0));
      end
      pulses_recv++;
    end
  end

  // Handshake producer: holds valid and data until taken.
  initial begin : hs_src
    hs_src_valid = 1'b0;
    hs_src_data  = '0;
    wait (!in_reset);
    forever begin
      bit fire;
      // Inputs change just after an edge and src_ready_o is a flop output: the values at the
      // falling edge are those the next rising edge samples.
      @(negedge src_clk);
      fire = hs_src_valid && hs_src_ready;
      @(posedge src_clk);
      if (fire && !in_reset) hs_sent.push_back(hs_src_data);
      #1;
      if (!hs_src_valid || fire || in_reset) begin
        hs_src_valid = !in_reset && !stop && ($urandom_range(3) != 0);
        hs_src_data  = data_t'($urandom());
      end
    end
  end

  // Handshake consumer with random ready.
  initial begin : hs_dst
    hs_dst_ready = 1'b0;
    forever begin
      bit fire;
      @(negedge dst_clk);
      fire = hs_dst_valid && hs_dst_ready && dst_rst_n;
      @(posedge dst_clk);
      if (fire && !in_reset) begin
        data_t exp;
        if (hs_sent.size() == 0) tb_fail(Name, "handshake data without a transfer");
        exp = hs_sent.pop_front();
        if (hs_dst_data !== exp) begin
          tb_fail(Name, $sformatf("handshake got %h, expected %h", hs_dst_data, exp));
        end
        hs_recv++;
      end
      #1;
      hs_dst_ready = ($urandom_range(2) != 0);
    end
  end

  // ib_sync: slow random level changes on the source clock.
  initial begin : sync_src
    sync_d = 1'b0;
    forever begin
      repeat (4 * MaxDstPeriod / SrcPeriod + 1 + $urandom_range(7)) @(posedge src_clk);
      #1;
      if (stop) break;
      // Asynchronous to the destination; changed away from its rising edges so that the
      // latency check below has no race with the clock.
      @(negedge dst_clk);
      sync_d = !sync_d;
      sync_changes++;
      // Two flops: the first destination edge after the change does not reach the output.
      fork
        begin : latency
          logic level;
          level = sync_d;
          @(posedge dst_clk);
          #1;
          if (!in_reset && sync_q === level) begin
            tb_fail(Name, "ib_sync output changed one edge after its input");
          end
        end
      join_none
      // The output follows within 3 destination periods.
      fork
        begin : follow
          logic level;
          level = sync_d;
          #(3 * MaxDstPeriod);
          if (!in_reset && sync_d == level && sync_q !== level) begin
            tb_fail(Name, "ib_sync output did not follow its input");
          end
        end
      join_none
    end
  end

  task automatic both_resets();
    in_reset  = 1'b1;
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    #(2 * MaxDstPeriod + 2 * MaxSrcPeriod);
    pulse_times.delete();
    hs_sent.delete();
    @(posedge src_clk);
    #1;
    src_rst_n = 1'b1;
    @(posedge dst_clk);
    #1;
    dst_rst_n = 1'b1;
    // Wait out the synchronizers before traffic is checked again.
    #(3 * MaxDstPeriod + 3 * MaxSrcPeriod);
    in_reset = 1'b0;
  endtask

  initial begin : main
    done_o       = 1'b0;
    stop         = 1'b0;
    pulses_sent  = 0;
    pulses_recv  = 0;
    hs_recv      = 0;
    sync_changes = 0;
    in_reset     = 1'b1;
    src_rst_n    = 1'b0;
    dst_rst_n    = 1'b0;
    #(4 * MaxDstPeriod + 4 * MaxSrcPeriod);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;
    #(3 * MaxDstPeriod);
    in_reset = 1'b0;
    wait (hs_recv >= Transfers / 2);
    // Reset both domains in the middle of traffic, at an arbitrary time.
    #($urandom_range(DstPeriod) + 1);
    $display("%s: reset at %0t after %0d transfers", Name, $time, hs_recv);
    both_resets();
    wait (hs_recv >= Transfers);
    stop = 1'b1;
    #(20 * MaxDstPeriod + 20 * MaxSrcPeriod);
    if (pulse_times.size() != 0) begin
      tb_fail(Name, $sformatf("%0d pulses lost", pulse_times.size()));
    end
    if (pulses_recv < Transfers / 4) tb_fail(Name, $sformatf("only %0d pulses", pulses_recv));
    if (sync_changes < 50) tb_fail(Name, "too few ib_sync changes");
    $display("%s: %0d pulses, %0d handshake transfers, %0d level changes", Name, pulses_recv,
             hs_recv, sync_changes);
    done_o = 1'b1;
  end

  // ib_sync output is the input or, for up to 3 destination periods after a change, the value
  // before the change (changes are further apart than that).
  logic sync_prev;
  always @(sync_d) sync_prev = !sync_d;
  always @(posedge dst_clk) begin
    if (dst_rst_n && !in_reset && sync_q !== sync_d && sync_q !== sync_prev) begin
      tb_fail(Name, "ib_sync output took a value its input did not have");
    end
  end

endmodule : tb_cdc_cfg
