// tb_ram_1r1w_cfg: random test of one ib_ram_1r1w configuration against an associative-array
// model. Stimulus: independent random reads and writes in the same cycles, with frequent
// read-during-write of the same word. Checks: read data one cycle after each read of a written
// word (the old word on a read-during-write); read data held through cycles without a read; the
// mapping (flops or the documented register-file shape); and bit errors injected through the
// documented hierarchical path appear on the read data.
module tb_ram_1r1w_cfg #(
    parameter int unsigned Depth    = 64,
    parameter int unsigned Width    = 32,
    parameter int          ExpShape = -1,         // expected ib_tech_pkg::ib_rf_macro_e, -1: flops
    parameter int unsigned Cycles   = 20000,
    parameter string       Name     = "ram_1r1w"
) (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);
  localparam bit UseMacro = (ExpShape >= 0);
  typedef logic [Width-1:0] word_t;

  logic              clk;
  logic              we;
  logic  [AddrW-1:0] waddr;
  word_t             wdata;
  logic              re;
  logic  [AddrW-1:0] raddr;
  word_t             rdata;

  ib_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  word_t       model         [int unsigned];
  int unsigned hot           [8];
  int unsigned reads_checked;
  int unsigned rdw_checked;
  logic        random_done;
  // Expected read data (valid when exp_known).
  word_t       exp_rdata;
  bit          exp_known;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic word_t rand_word();
    word_t w;
    for (int unsigned i = 0; i < Width; i += 32) w = (w << 32) | word_t'($urandom());
    return w;
  endfunction

  function automatic int unsigned rand_addr();
    case ($urandom_range(
        4
    ))
      0, 1:    return hot[$urandom_range(7)];
      2:       return (Depth - 1) - $urandom_range(1);
      default: return $urandom_range(Depth - 1);
    endcase
  endfunction

  // One cycle with the given read and write; checks the read data of the previous read.
  task automatic cycle(bit do_write, int unsigned wa, word_t wd, bit do_read, int unsigned ra);
    we    = do_write;
    waddr = AddrW'(wa);
    wdata = wd;
    re    = do_read;
    raddr = AddrW'(ra);
    @(posedge clk);
    if (do_read) begin
      exp_known = model.exists(ra);
      if (exp_known) exp_rdata = model[ra];
      if (exp_known && do_write && wa == ra) rdw_checked++;
    end
    if (do_write) model[wa] = wd;
    #1;
    we = 1'b0;
    re = 1'b0;
    if (exp_known) begin
      if (rdata !== exp_rdata) begin
        tb_fail(Name, $sformatf("read got %h, expected %h", rdata, exp_rdata));
      end
      reads_checked++;
    end
  endtask

  if (UseMacro) begin : g_inject
    localparam int unsigned Sel = ib_tech_pkg::ib_rf_select(Depth, Width);
    localparam int unsigned MacroDepth = ib_tech_pkg::RfMacros[Sel].depth;
    localparam int unsigned MacroWidth = ib_tech_pkg::RfMacros[Sel].width;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned LastColBits = Width - (Cols - 1) * MacroWidth;

    initial begin
      if (Sel != ExpShape) tb_fail(Name, $sformatf("shape %0d, expected %0d", Sel, ExpShape));
    end

    task automatic test_inject();
      int unsigned b;
      int unsigned bit_b;
      word_t       db;
      b     = (Rows - 1) * MacroDepth + $urandom_range(Depth - (Rows - 1) * MacroDepth - 1);
      bit_b = $urandom_range(LastColBits - 1);
      db    = rand_word();
      cycle(1'b1, b, db, 1'b0, 0);
      u_dut.g_macro.g_row[Rows-1].g_col[Cols-1].g_m.u_macro.mem[b%MacroDepth][bit_b] ^= 1'b1;
      model[b] = db ^ (word_t'(1) << ((Cols - 1) * MacroWidth + bit_b));
      cycle(1'b0, 0, '0, 1'b1, b);
      cycle(1'b0, 0, '0, 1'b0, 0);
    endtask

    initial begin : injection
      @(posedge clk);  // after main has cleared random_done
      wait (random_done);
      repeat (8) test_inject();
      done_o = 1'b1;
    end
  end else begin : g_flop_check
    task automatic test_inject();
      int unsigned a;
      int unsigned bit_a;
      word_t       da;
      a     = $urandom_range(Depth - 1);
      bit_a = $urandom_range(Width - 1);
      da    = rand_word();
      cycle(1'b1, a, da, 1'b0, 0);
      u_dut.g_flop.mem[a][bit_a] ^= 1'b1;
      model[a] = da ^ (word_t'(1) << bit_a);
      cycle(1'b0, 0, '0, 1'b1, a);
      cycle(1'b0, 0, '0, 1'b0, 0);
    endtask

    initial begin : injection
      @(posedge clk);  // after main has cleared random_done
      wait (random_done);
      repeat (8) test_inject();
      done_o = 1'b1;
    end
  end

  initial begin : main
    done_o        = 1'b0;
    random_done   = 1'b0;
    we            = 1'b0;
    re            = 1'b0;
    waddr         = '0;
    raddr         = '0;
    wdata         = '0;
    exp_known     = 1'b0;
    reads_checked = 0;
    rdw_checked   = 0;
    foreach (hot[i]) hot[i] = $urandom_range(Depth - 1);
    repeat (2) @(posedge clk);
    #1;
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      int unsigned wa;
      int unsigned ra;
      bit          do_write;
      bit          do_read;
      do_write = ($urandom_range(1) == 0);
      do_read  = ($urandom_range(3) != 0);
      wa       = rand_addr();
      ra       = ($urandom_range(3) == 0) ? wa : rand_addr();
      cycle(do_write, wa, rand_word(), do_read, ra);
    end
    if (reads_checked < Cycles / 4) tb_fail(Name, $sformatf("only %0d reads", reads_checked));
    if (rdw_checked < Cycles / 64) begin
      tb_fail(Name, $sformatf("only %0d read-during-write", rdw_checked));
    end
    $display("%s: %0d reads checked, %0d read-during-write", Name, reads_checked, rdw_checked);
    random_done = 1'b1;
  end

endmodule : tb_ram_1r1w_cfg
