// tb_lzc_cfg: test of ib_lzc and ib_parity of one width: all input values for Width <= 16, else
// random values plus every one-hot value and every value with a single run of ones; counts are
// compared with a scan written here, parity with a bit count.
module tb_lzc_cfg #(
    parameter int unsigned Width = 8,
    parameter string       Name  = "lzc"
) (
    output logic done_o  // the test has finished without a failure
);
  import ib_common_tb_pkg::*;

  localparam int unsigned CntW = $clog2(Width) + 1;

  logic [Width-1:0] in;
  logic [ CntW-1:0] lz_cnt;
  logic             lz_empty;
  logic [ CntW-1:0] tz_cnt;
  logic             tz_empty;
  logic             parity;

  ib_lzc #(
      .Width   (Width),
      .Trailing(1'b0)
  ) u_lzc (
      .in_i   (in),
      .cnt_o  (lz_cnt),
      .empty_o(lz_empty)
  );

  ib_lzc #(
      .Width   (Width),
      .Trailing(1'b1)
  ) u_tzc (
      .in_i   (in),
      .cnt_o  (tz_cnt),
      .empty_o(tz_empty)
  );

  ib_parity #(
      .Width(Width)
  ) u_parity (
      .data_i  (in),
      .parity_o(parity)
  );

  task automatic check(logic [Width-1:0] v);
    int unsigned lz;
    int unsigned tz;
    in = v;
    #1;
    lz = 0;
    while (lz < Width && !v[Width-1-lz]) lz++;
    tz = 0;
    while (tz < Width && !v[tz]) tz++;
    if (lz_cnt !== CntW'(lz) || lz_empty !== (v == '0)) begin
      tb_fail(Name, $sformatf(
              "leading: in %b cnt %0d empty %b, expected %0d", v, lz_cnt, lz_empty, lz));
    end
    if (tz_cnt !== CntW'(tz) || tz_empty !== (v == '0)) begin
      tb_fail(Name, $sformatf(
              "trailing: in %b cnt %0d empty %b, expected %0d", v, tz_cnt, tz_empty, tz));
    end
    if (parity !== 1'($countones(v) % 2)) begin
      tb_fail(Name, $sformatf("parity of %b is %b", v, parity));
    end
  endtask

  initial begin : main
    done_o = 1'b0;
    if (Width <= 16) begin
      for (longint v = 0; v < (longint'(1) << Width); v++) check(Width'(v));
    end else begin
      check('0);
      check('1);
      for (int unsigned i = 0; i < Width; i++) begin
        check(Width'(1) << i);
        for (int unsigned j = i; j < Width; j++) begin
          logic [Width-1:0] run;
          run = '0;
          for (int unsigned k = i; k <= j; k++) run[k] = 1'b1;
          check(run);
        end
      end
      repeat (20000) begin
        logic [Width-1:0] v;
        for (int unsigned i = 0; i < Width; i += 32) v = (v << 32) | Width'($urandom());
        // Thin out the ones so that long zero runs occur.
        v = v & Width'({$urandom(), $urandom()}) & Width'({$urandom(), $urandom()});
        check(v);
      end
    end
    done_o = 1'b1;
  end

endmodule : tb_lzc_cfg
