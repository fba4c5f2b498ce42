// tb_ram_sp_cfg: random test of one ib_ram_sp configuration against an associative-array model.
// Stimulus: random reads and writes (addresses from a small hot set, the ends of the array and
// of every macro row, and anywhere), idle cycles.
// Checks: read data one cycle after each read of a written word; read data held through idle
// cycles after a read; the mapping (flops or the documented macro shape); and, for macro
// configurations, bit errors injected through the documented hierarchical path of the first and
// last macro row and column appear on the read data.
module tb_ram_sp_cfg #(
    parameter int unsigned Depth    = 64,
    parameter int unsigned Width    = 32,
    parameter int          ExpShape = -1,       // expected ib_tech_pkg::ib_sp_macro_e, -1: flops
    parameter int unsigned Cycles   = 20000,
    parameter string       Name     = "ram_sp"
) (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);
  localparam bit UseMacro = (ExpShape >= 0);
  typedef logic [Width-1:0] word_t;

  logic              clk;
  logic              req;
  logic              we;
  logic  [AddrW-1:0] addr;
  word_t             wdata;
  word_t             rdata;

  ib_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i  (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  word_t       model                                                      [int unsigned];
  logic        random_done;  // random phase over: error injection follows
  int unsigned hot                                                        [16];
  int unsigned reads_checked;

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
        5
    ))
      0, 1:    return hot[$urandom_range(15)];
      2:       return (Depth - 1) - $urandom_range(1);
      3:       return $urandom_range(1);
      default: return $urandom_range(Depth - 1);
    endcase
  endfunction

  // One access; returns after the clock edge that takes it.
  task automatic access (bit write, int unsigned a, word_t d);
    req   = 1'b1;
    we    = write;
    addr  = AddrW'(a);
    wdata = d;
    @(posedge clk);
    #1;
    req   = 1'b0;
    we    = 1'b0;
    wdata = rand_word();
    addr  = AddrW'($urandom());
  endtask

  task automatic check_read(int unsigned a, string what);
    if (model.exists(a)) begin
      if (rdata !== model[a]) begin
        tb_fail(Name, $sformatf("%s: read %0d got %h, expected %h", what, a, rdata, model[a]));
      end
      reads_checked++;
    end
  endtask

  if (UseMacro) begin : g_inject
    localparam int unsigned Sel = ib_tech_pkg::ib_sp_select(Depth, Width);
    localparam int unsigned MacroDepth = ib_tech_pkg::SpMacros[Sel].depth;
    localparam int unsigned MacroWidth = ib_tech_pkg::SpMacros[Sel].width;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned LastColBits = Width - (Cols - 1) * MacroWidth;

    initial begin
      if (Sel != ExpShape) tb_fail(Name, $sformatf("shape %0d, expected %0d", Sel, ExpShape));
    end

    // Flip one data bit of word a (in the first row) through the first column, and of word
    // b (in the last row) through the last column.
    task automatic inject(int unsigned a, int unsigned bit_a, int unsigned b, int unsigned bit_b);
      u_dut.g_macro.g_row[0].g_col[0].g_m.u_macro.mem[a][bit_a] ^= 1'b1;
      u_dut.g_macro.g_row[Rows-1].g_col[Cols-1].g_m.u_macro.mem[b%MacroDepth][bit_b] ^= 1'b1;
    endtask

    task automatic test_inject();
      int unsigned a;
      int unsigned b;
      int unsigned bit_a;
      int unsigned bit_b;
      word_t       da;
      word_t       db;
      a     = $urandom_range(MacroDepth - 1);
      b     = (Rows - 1) * MacroDepth + $urandom_range(Depth - (Rows - 1) * MacroDepth - 1);
      bit_a = $urandom_range(MacroWidth < Width ? MacroWidth - 1 : Width - 1);
      bit_b = $urandom_range(LastColBits - 1);
      da    = rand_word();
      db    = rand_word();
      access (1'b1, a, da);
      access (1'b1, b, db);
      inject(a, bit_a, b, bit_b);
      model[a] = da ^ (word_t'(1) << bit_a);
      model[b] = db ^ (word_t'(1) << ((Cols - 1) * MacroWidth + bit_b));
      if (a == b) tb_fail(Name, "injection addresses collide");
      access (1'b0, a, '0);
      check_read(a, "injected error, first row and column");
      access (1'b0, b, '0);
      check_read(b, "injected error, last row and column");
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
      access (1'b1, a, da);
      u_dut.g_flop.mem[a][bit_a] ^= 1'b1;
      model[a] = da ^ (word_t'(1) << bit_a);
      access (1'b0, a, '0);
      check_read(a, "injected error in flops");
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
    req           = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    reads_checked = 0;
    foreach (hot[i]) hot[i] = $urandom_range(Depth - 1);
    repeat (2) @(posedge clk);
    #1;
    for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
      int unsigned a;
      int unsigned op;
      a  = rand_addr();
      op = $urandom_range(9);
      if (op < 4) begin
        word_t d;
        d = rand_word();
        access (1'b1, a, d);
        model[a] = d;
      end else if (op < 8) begin
        access (1'b0, a, rand_word());
        check_read(a, "read");
        // Idle cycles: the read data holds.
        if (op == 7) begin
          repeat ($urandom_range(
              3
          )) begin
            @(posedge clk);
            #1;
            check_read(a, "hold");
          end
        end
      end else begin
        @(posedge clk);
        #1;
      end
    end
    if (reads_checked < Cycles / 8) tb_fail(Name, $sformatf("only %0d reads", reads_checked));
    $display("%s: %0d reads checked", Name, reads_checked);
    random_done = 1'b1;
  end

endmodule : tb_ram_sp_cfg
