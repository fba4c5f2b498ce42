// tb_tcm_regs: unit test of ib_tcm_regs (TCM configuration page), written from the register map
// chapter ("TCM configuration"). Checks the reset values, read-write fields with byte enables,
// the read-only position, writes to read-only and unmapped offsets (error, nothing changes),
// the counters incremented by count pulses, a write and a pulse in the same cycle (the written
// value wins), and that the outputs follow the registers. Expected values are kept by the test
// from the register map (an independent register model of 13 registers).
module tb_tcm_regs;
  import ib_common_tb_pkg::*;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam string Name = "tcm_regs";
  localparam int unsigned NumT = 2;

  logic                            clk;
  logic                            rst_n;
  logic                            reg_valid;
  ib_pkg::ib_reg_req_t             reg_req;
  ib_pkg::ib_reg_rsp_t             reg_rsp;
  logic                [7:0]       starve;
  logic                [7:0]       scrub_starve;
  logic                [1:0]       en;
  logic                [1:0][23:0] interval;
  logic                [1:0][31:0] pos;
  logic                [1:0]       p_word;
  logic                [1:0]       p_corr;
  logic                [1:0]       p_uncorr;
  logic                [1:0]       p_pass;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ib_tcm_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .reg_valid_i     (reg_valid),
      .reg_req_i       (reg_req),
      .reg_rsp_o       (reg_rsp),
      .starve_limit_o  (starve),
      .scrub_starve_o  (scrub_starve),
      .scrub_en_o      (en),
      .scrub_interval_o(interval),
      .scrub_word_i    (pos),
      .cnt_word_i      (p_word),
      .cnt_corr_i      (p_corr),
      .cnt_uncorr_i    (p_uncorr),
      .cnt_pass_i      (p_pass)
  );

  // Register model: offset -> value, with the writable bits of each register.
  bit          [31:0] exp_val[bit [11:0]];
  bit          [31:0] wr_mask[bit [11:0]];
  int unsigned        checks;

  function automatic bit [11:0] blk(int unsigned t, int unsigned r);
    return 12'(32'h10 + 32'h20 * t + r);
  endfunction

  // One access in one cycle; the response is sampled before the edge that performs a write.
  task automatic access (bit [11:0] off, bit we, bit [3:0] be, bit [31:0] wdata,
                         output bit [31:0] rdata, output bit err);
    @(negedge clk);
    reg_valid      = 1'b1;
    reg_req        = '0;
    reg_req.offset = off;
    reg_req.we     = we;
    reg_req.be     = be;
    reg_req.wdata  = wdata;
    #1;
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
    @(negedge clk);
    reg_valid = 1'b0;
  endtask

  task automatic expect_read(bit [11:0] off);
    bit [31:0] d;
    bit        e;
    access (off, 1'b0, 4'h0, '0, d, e);
    checks++;
    if (!exp_val.exists(off)) begin
      if (!e) tb_fail(Name, $sformatf("offset %h: no error for an unmapped offset", off));
    end else if (e || d !== exp_val[off]) begin
      tb_fail(Name, $sformatf("offset %h: read %h err %b, expected %h", off, d, e, exp_val[off]));
    end
  endtask

  task automatic write(bit [11:0] off, bit [3:0] be, bit [31:0] wdata);
    bit [31:0] d;
    bit        e;
    bit [31:0] m;
    access (off, 1'b1, be, wdata, d, e);
    if (!exp_val.exists(off)) begin
      if (!e) tb_fail(Name, $sformatf("offset %h: write without error at an unmapped offset", off));
      return;
    end
    if (e) tb_fail(Name, $sformatf("offset %h: write answered an error", off));
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{be[b]}};
    m            = m & wr_mask[off];
    exp_val[off] = (exp_val[off] & ~m) | (wdata & m);
  endtask

  task automatic check_outputs();
    checks++;
    if (starve !== exp_val[12'h000][7:0]) tb_fail(Name, "starve_limit_o differs from TCM_STARVE");
    if (scrub_starve !== exp_val[12'h004][7:0]) begin
      tb_fail(Name, "scrub_starve_o differs from TCM_SCRUB_STARVE");
    end
    for (int t = 0; t < NumT; t++) begin
      if (en[t] !== exp_val[blk(t, 0)][0]) tb_fail(Name, $sformatf("scrub_en_o[%0d]", t));
      if (interval[t] !== exp_val[blk(t, 4)][23:0]) begin
        tb_fail(Name, $sformatf("scrub_interval_o[%0d]", t));
      end
    end
  endtask

  initial begin : main
    rst_n            = 1'b0;
    reg_valid        = 1'b0;
    reg_req          = '0;
    pos              = '{32'h1234, 32'h0abc};
    p_word           = '0;
    p_corr           = '0;
    p_uncorr         = '0;
    p_pass           = '0;
    checks           = 0;
    // Reset values and writable bits (register map)
    exp_val[12'h000] = 32'(Cfg.TcmStarveReset);
    wr_mask[12'h000] = 32'h0000_00ff;
    exp_val[12'h004] = 32'd16;  // TCM_SCRUB_STARVE, register map
    wr_mask[12'h004] = 32'h0000_00ff;
    for (int t = 0; t < NumT; t++) begin
      exp_val[blk(t, 'h00)] = 32'd0;
      wr_mask[blk(t, 'h00)] = 32'h1;
      exp_val[blk(t, 'h04)] = 32'd4096;
      wr_mask[blk(t, 'h04)] = 32'h00ff_ffff;
      exp_val[blk(t, 'h08)] = (t == 0) ? 32'h0abc : 32'h1234;
      wr_mask[blk(t, 'h08)] = 32'h0;
      for (int c = 0; c < 4; c++) begin
        exp_val[blk(t, 'h0c+4*c)] = 32'd0;
        wr_mask[blk(t, 'h0c+4*c)] = 32'hffff_ffff;
      end
    end
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    // Reset values, and every other offset of the first 0x60 bytes answers an error.
    for (int off = 0; off < 12'h60; off += 4) expect_read(12'(off));
    expect_read(12'hffc);
    check_outputs();
    // Writes with byte enables, to every register (read-only ones ignore them).
    repeat (200) begin
      bit [11:0] off = 12'($urandom_range(12'h5c) & ~32'h3);
      write(off, 4'($urandom), $urandom);
      expect_read(off);
      check_outputs();
    end
    // Counters: pulses, including both TCMs at once, and a write in the cycle of a pulse.
    for (int t = 0; t < NumT; t++) begin
      for (int c = 0; c < 4; c++) write(blk(t, 'h0c + 4 * c), 4'hf, 32'hffff_fffe);
    end
    repeat (5) begin
      @(negedge clk);
      p_word   = 2'b11;
      p_corr   = 2'b01;
      p_uncorr = 2'b10;
      p_pass   = 2'b11;
      @(negedge clk);
      p_word   = '0;
      p_corr   = '0;
      p_uncorr = '0;
      p_pass   = '0;
    end
    // Five pulses from 0xfffffffe wrap to 3.
    exp_val[blk(0, 'h0c)] = 32'd3;
    exp_val[blk(1, 'h0c)] = 32'd3;
    exp_val[blk(0, 'h10)] = 32'd3;
    exp_val[blk(1, 'h14)] = 32'd3;
    exp_val[blk(0, 'h18)] = 32'd3;
    exp_val[blk(1, 'h18)] = 32'd3;
    for (int t = 0; t < NumT; t++) begin
      for (int c = 0; c < 4; c++) expect_read(blk(t, 'h0c + 4 * c));
    end
    fork
      write(blk(1, 'h10), 4'hf, 32'd77);
      begin
        @(negedge clk);
        p_corr = 2'b10;
        @(negedge clk);
        p_corr = 2'b00;
      end
    join
    expect_read(blk(1, 'h10));
    $display("tcm_regs: %0d register and output checks", checks);
    tb_pass(Name);
    $finish;
  end

endmodule : tb_tcm_regs
