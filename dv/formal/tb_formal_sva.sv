// tb_formal_sva: Verilator run of the proof harnesses of the SECDED pair, ib_axi_id_timeout,
// ib_irq_tree and ib_store_buffer (both configurations), so that each proved property also runs
// as concurrent SVA. Inputs are random within each harness's assumptions (which Verilator checks
// as assertions); the run fails on any assertion and unless every case it counts was reached.
module tb_formal_sva;
  import ib_pkg::*;
  import ib_lsu_pkg::*;
  import ib_irq_ctrl_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // SECDED pair
  logic [31:0] sd_data = '0;
  logic [ 1:0] sd_nflip = '0;
  logic [ 5:0] sd_pos_a = '0;
  logic [ 5:0] sd_pos_b = '0;
  ib_secded_formal u_secded (
      .clk_i  (clk),
      .data_i (sd_data),
      .nflip_i(sd_nflip),
      .pos_a_i(sd_pos_a),
      .pos_b_i(sd_pos_b)
  );

  // AXI ID timeout
  logic        to_start;
  logic        to_start_id;
  logic        to_prog;
  logic        to_prog_id;
  logic        to_done;
  logic        to_done_id;
  logic [31:0] to_limit;
  logic        to_force;
  ib_axi_id_timeout_formal u_timeout (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .start_valid_i   (to_start),
      .start_id_i      (to_start_id),
      .progress_valid_i(to_prog),
      .progress_id_i   (to_prog_id),
      .done_valid_i    (to_done),
      .done_id_i       (to_done_id),
      .limit_i         (to_limit),
      .force_i         (to_force)
  );

  // Interrupt selection tree, ftl and channel
  logic [IbCfgFtl.IrqSources-1:0]                  it_elig;
  logic [IbCfgFtl.IrqSources-1:0][IrqPrioBits-1:0] it_prio;
  logic [        IrqPrioBits-1:0]                  it_level;
  ib_irq_tree_formal #(
      .Channel(1'b0)
  ) u_irq_ftl (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .elig_i (it_elig),
      .prio_i (it_prio),
      .level_i(it_level)
  );
  ib_irq_tree_formal #(
      .Channel(1'b1)
  ) u_irq_channel (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .elig_i (it_elig),
      .prio_i (it_prio),
      .level_i(it_level)
  );

  // Store buffer, ftl and channel
  logic [1:0]                sb_push;
  logic [1:0][WordAddrW-1:0] sb_addr;
  logic [1:0][          7:0] sb_be;
  logic [1:0][         63:0] sb_data;
  logic [1:0]                sb_commit;
  logic [1:0]                sb_flush;
  logic [1:0][WordAddrW-1:0] sb_lookup;
  logic [1:0]                sb_gnt;
  ib_store_buffer_formal #(
      .Channel(1'b0)
  ) u_sb_ftl (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .push_i       (sb_push[0]),
      .push_addr_i  (sb_addr[0]),
      .push_be_i    (sb_be[0]),
      .push_data_i  (sb_data[0]),
      .commit_i     (sb_commit[0]),
      .flush_i      (sb_flush[0]),
      .lookup_addr_i(sb_lookup[0]),
      .drain_gnt_i  (sb_gnt[0])
  );
  ib_store_buffer_formal #(
      .Channel(1'b1)
  ) u_sb_channel (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .push_i       (sb_push[1]),
      .push_addr_i  (sb_addr[1]),
      .push_be_i    (sb_be[1]),
      .push_data_i  (sb_data[1]),
      .commit_i     (sb_commit[1]),
      .flush_i      (sb_flush[1]),
      .lookup_addr_i(sb_lookup[1]),
      .drain_gnt_i  (sb_gnt[1])
  );

  // Cases reached (the run fails unless each is non-zero)
  int unsigned n_single;
  int unsigned n_double;
  int unsigned n_expire;
  int unsigned n_forced;
  int unsigned n_late;
  int unsigned n_req_ftl;
  int unsigned n_req_channel;
  int unsigned n_sb_full     [2];
  int unsigned n_sb_drain    [2];
  int unsigned n_sb_fwd      [2];
  int unsigned n_sb_flush    [2];

  // Store-buffer counts of the reference (the driver keeps the load-store unit's rules).
  function automatic int unsigned sb_cnt(int unsigned k);
    return k == 0 ? int'(u_sb_ftl.cnt_q) : int'(u_sb_channel.cnt_q);
  endfunction
  function automatic int unsigned sb_com(int unsigned k);
    return k == 0 ? int'(u_sb_ftl.com_q) : int'(u_sb_channel.com_q);
  endfunction

  task automatic drive();
    logic [1:0] busy;
    logic [1:0] quar;
    busy     = u_timeout.ref_busy_q;
    quar     = u_timeout.ref_quar_q;
    // SECDED
    sd_data  = $urandom();
    sd_nflip = 2'($urandom_range(2));
    sd_pos_a = 6'($urandom_range(38));
    sd_pos_b = 6'($urandom_range(38));
    if (sd_nflip == 2'd2 && sd_pos_b == sd_pos_a)
      sd_pos_b = (sd_pos_a == 6'd38) ? 6'd0 : sd_pos_a + 6'd1;
    // Timeout: start a free ID, progress and end outstanding or quarantined ones.
    to_start_id = 1'($urandom_range(1));
    to_start = ($urandom_range(3) == 0) && !busy[to_start_id] && !quar[to_start_id];
    to_prog_id = 1'($urandom_range(1));
    to_prog = ($urandom_range(5) == 0) && (busy[to_prog_id] || quar[to_prog_id]);
    to_done_id = 1'($urandom_range(1));
    to_done = ($urandom_range(7) == 0) && (busy[to_done_id] || quar[to_done_id]) &&
        !(to_start && to_start_id == to_done_id);
    to_force = ($urandom_range(30) == 0);
    if ($urandom_range(200) == 0) to_limit = $urandom_range(14);
    // Interrupt tree: sparse eligibility, few priority levels (ties), slow level changes.
    for (int unsigned n = 0; n < IbCfgFtl.IrqSources; n++) begin
      if ($urandom_range(3) == 0) it_elig[n] = ($urandom_range(5) == 0);
      if ($urandom_range(7) == 0) it_prio[n] = 3'($urandom_range(7));
    end
    if ($urandom_range(15) == 0) it_level = 3'($urandom_range(7));
    // Store buffers
    for (int unsigned k = 0; k < 2; k++) begin
      int unsigned n;
      n            = k == 0 ? IbCfgFtl.SbEntries : IbCfgChannel.SbEntries;
      sb_flush[k]  = ($urandom_range(15) == 0);
      sb_push[k]   = ($urandom_range(2) != 0) && sb_cnt(k) != n && !sb_flush[k];
      sb_commit[k] = ($urandom_range(2) == 0) && sb_com(k) != sb_cnt(k);
      sb_gnt[k]    = ($urandom_range(2) == 0);
      sb_addr[k]   = WordAddrW'($urandom_range(3));
      sb_lookup[k] = WordAddrW'($urandom_range(3));
      sb_be[k]     = 8'($urandom());
      sb_data[k]   = {$urandom(), $urandom()};
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      n_single += (sd_nflip == 2'd1);
      n_double += (sd_nflip == 2'd2);
      n_expire += (u_timeout.expire != '0);
      n_forced += (u_timeout.expire != '0) && (u_timeout.ref_forced_q != '0);
      n_late += (to_done && u_timeout.ref_quar_q[to_done_id]);
      n_req_ftl += u_irq_ftl.req;
      n_req_channel += u_irq_channel.req;
      n_sb_full[0] += u_sb_ftl.full;
      n_sb_full[1] += u_sb_channel.full;
      n_sb_drain[0] += u_sb_ftl.take;
      n_sb_drain[1] += u_sb_channel.take;
      n_sb_fwd[0] += (u_sb_ftl.cov != '0);
      n_sb_fwd[1] += (u_sb_channel.cov != '0);
      n_sb_flush[0] += sb_flush[0] && (sb_com(0) != sb_cnt(0));
      n_sb_flush[1] += sb_flush[1] && (sb_com(1) != sb_cnt(1));
    end
  end

  initial begin
    to_limit  = 32'd3;
    it_elig   = '0;
    it_prio   = '0;
    it_level  = '0;
    to_start  = 1'b0;
    to_prog   = 1'b0;
    to_done   = 1'b0;
    to_force  = 1'b0;
    sb_push   = '0;
    sb_commit = '0;
    sb_flush  = '0;
    sb_gnt    = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive();
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(negedge clk);
      drive();
    end
    $display("formal_sva: %0d single, %0d double flips; %0d expiries (%0d forced), %0d late",
             n_single, n_double, n_expire, n_forced, n_late);
    $display("formal_sva: %0d / %0d interrupt requests (ftl / channel)", n_req_ftl, n_req_channel);
    $display("formal_sva: store buffer (ftl / channel): full %0d / %0d, drains %0d / %0d",
             n_sb_full[0], n_sb_full[1], n_sb_drain[0], n_sb_drain[1]);
    $display("formal_sva: store buffer (ftl / channel): forwards %0d / %0d, flushes %0d / %0d",
             n_sb_fwd[0], n_sb_fwd[1], n_sb_flush[0], n_sb_flush[1]);
    if (n_single == 0 || n_double == 0 || n_expire == 0 || n_forced == 0 || n_late == 0
        || n_req_ftl == 0 || n_req_channel == 0 || n_sb_full[0] == 0 || n_sb_full[1] == 0
        || n_sb_drain[0] == 0 || n_sb_drain[1] == 0 || n_sb_fwd[0] == 0 || n_sb_fwd[1] == 0
        || n_sb_flush[0] == 0 || n_sb_flush[1] == 0) begin
      $display("FAIL formal_sva: a case was not reached");
      $fatal(1, "case not reached");
    end
    $display("PASS formal_sva (%0d cycles)", Cycles);
    $finish;
  end

endmodule : tb_formal_sva
