// tb_secded: unit test of ib_secded_enc and ib_secded_dec against ib_hsiao_model.
// Checks: the model's matrix has the Hsiao properties; for random and corner data words the
// encoder output equals the model's code word; the decoder reports no error on it; every single
// flip of each of the 39 code bits gives the model's syndrome, single_err_o and the corrected
// data; random double flips (and all pairs for some words) give the model's syndrome and
// double_err_o with no correction; triple flips are never reported as clean.
module tb_secded;
  import ib_common_tb_pkg::*;

  localparam string Name = "secded";
  localparam int unsigned NumWords = 2000;
  localparam int unsigned NumDoubles = 20;

  logic [31:0] data;
  logic [38:0] code;
  logic [38:0] rx;
  logic [31:0] dec_data;
  logic [ 6:0] dec_syndrome;
  logic        dec_single;
  logic        dec_double;

  ib_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  ib_secded_dec u_dec (
      .code_i      (rx),
      .data_o      (dec_data),
      .syndrome_o  (dec_syndrome),
      .single_err_o(dec_single),
      .double_err_o(dec_double)
  );

  ib_hsiao_model model;
  int unsigned   checks;

  task automatic check_decode(logic [38:0] word, logic [31:0] exp_data, logic [6:0] exp_syn,
                              logic exp_single, logic exp_double, string what);
    rx = word;
    #1;
    checks++;
    if (dec_syndrome !== exp_syn || dec_single !== exp_single || dec_double !== exp_double
        || dec_data !== exp_data) begin
      tb_fail(Name, $sformatf(
              "%s: rx %h: got data %h syn %h single %b double %b, expected %h %h %b %b",
              what,
              word,
              dec_data,
              dec_syndrome,
              dec_single,
              dec_double,
              exp_data,
              exp_syn,
              exp_single,
              exp_double
              ));
    end
  endtask

  task automatic test_word(logic [31:0] d, bit all_pairs);
    logic [38:0] cw;
    data = d;
    #1;
    cw = model.encode(d);
    checks++;
    if (code !== cw) tb_fail(Name, $sformatf("encode %h: got %h, expected %h", d, code, cw));
    check_decode(cw, d, 7'd0, 1'b0, 1'b0, "clean");
    // Every single flip: corrected (data bit) or flagged with data intact (check bit).
    for (int unsigned b = 0; b < 39; b++) begin
      check_decode(cw ^ (39'd1 << b), d, model.col[b], 1'b1, 1'b0, $sformatf("flip %0d", b));
    end
    // Double flips: detected, not corrected.
    for (int unsigned k = 0; k < (all_pairs ? 0 : NumDoubles); k++) begin
      int unsigned        b1;
      int unsigned        b2;
      logic        [38:0] w;
      b1 = $urandom_range(38);
      do b2 = $urandom_range(38); while (b2 == b1);
      w = cw ^ (39'd1 << b1) ^ (39'd1 << b2);
      check_decode(w, w[31:0], model.col[b1] ^ model.col[b2], 1'b0, 1'b1, $sformatf(
                   "flips %0d,%0d", b1, b2));
    end
    if (all_pairs) begin
      for (int unsigned b1 = 0; b1 < 39; b1++) begin
        for (int unsigned b2 = b1 + 1; b2 < 39; b2++) begin
          logic [38:0] w;
          w = cw ^ (39'd1 << b1) ^ (39'd1 << b2);
          check_decode(w, w[31:0], model.col[b1] ^ model.col[b2], 1'b0, 1'b1, $sformatf(
                       "flips %0d,%0d", b1, b2));
        end
      end
    end
    // Triple flips: the syndrome is odd; it is either mistaken for a single error (a column) or
    // reported uncorrectable, never clean.
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned        b [3];
      logic        [38:0] w;
      logic        [ 6:0] s;
      int                 j;
      b[0] = $urandom_range(38);
      do b[1] = $urandom_range(38); while (b[1] == b[0]);
      do b[2] = $urandom_range(38); while (b[2] == b[0] || b[2] == b[1]);
      w = cw ^ (39'd1 << b[0]) ^ (39'd1 << b[1]) ^ (39'd1 << b[2]);
      s = model.syndrome(w);
      j = model.find_column(s);
      if (j < 0) begin
        check_decode(w, w[31:0], s, 1'b0, 1'b1, "triple flip, no column");
      end else begin
        check_decode(w, (j < 32) ? (w[31:0] ^ (32'd1 << j)) : w[31:0], s, 1'b1, 1'b0,
                     "triple flip, aliasing a column");
      end
    end
  endtask

  initial begin : watchdog
    #10ms;
    tb_fail(Name, "watchdog");
  end

  initial begin : main
    string reason;
    model  = new();
    checks = 0;
    reason = model.check_properties();
    if (reason != "") tb_fail(Name, {"model matrix: ", reason});
    test_word(32'h0000_0000, 1'b1);
    test_word(32'hffff_ffff, 1'b1);
    test_word(32'h5555_5555, 1'b0);
    test_word(32'haaaa_aaaa, 1'b0);
    for (int unsigned i = 0; i < 32; i++) test_word(32'd1 << i, 1'b0);
    for (int unsigned i = 0; i < 4; i++) test_word($urandom(), 1'b1);
    for (int unsigned i = 0; i < NumWords; i++) test_word($urandom(), 1'b0);
    $display("secded: %0d checks", checks);
    tb_pass(Name);
    $finish;
  end

endmodule : tb_secded
