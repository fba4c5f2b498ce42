// ib_mul: two-stage pipelined 32 x 32 multiplier (MUL, MULH, MULHSU, MULHU).
// Function: stage 1 (EX) extends the operands to 33 bits (sign for the signed operands, zero
//   otherwise), forms the 17 radix-4 Booth partial products of a x b and reduces them, with the
//   negation bits and the sign-extension constant, in a tree of 3:2 carry-save adders to a sum
//   and a carry word of 64 bits; no carry propagates in EX, so a forwarded operand that arrives
//   late (the WB result) has the whole stage for the reduction. Both words are written into the
//   ME register when EX advances. Stage 2 (ME) adds them in one 64-bit adder and returns the
//   low (MUL) or high (MULH*) word.
// Handshakes: ex_valid_i && ex_adv_i captures stage 1; the ME register holds while ME stalls.
// Latency: two cycles; one multiply per cycle. me_result_o is combinational from the ME register.
module ib_mul
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // EX stage (stage 1)
    input  logic             ex_valid_i,  // a multiply is in EX
    input  ib_md_op_e        ex_op_i,     // MD_MUL .. MD_MULHU
    input  logic      [31:0] ex_a_i,      // rs1 (forwarded)
    input  logic      [31:0] ex_b_i,      // rs2 (forwarded)
    input  logic             ex_adv_i,    // EX advances into ME
    // ME stage (stage 2)
    output logic      [31:0] me_result_o  // product word of the multiply in ME
);

  // The multiplier has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned OpW = 33;  // operands extended by their sign (or zero)
  localparam int unsigned PpW = OpW + 2;  // a Booth partial product: -2a .. 2a, signed
  localparam int unsigned PpN = (OpW + 1) / 2;  // radix-4 digits of the 33-bit multiplier
  localparam int unsigned ProdW = 64;  // the product modulo 2^64
  localparam int unsigned RowN = PpN + 1;  // the partial products and the correction row

  // Rows left after l levels of 3:2 reduction, starting from RowN.
  function automatic int unsigned csa_rows(int unsigned lvl);
    int unsigned n;
    n = RowN;
    for (int unsigned l = 0; l < lvl; l++) begin
      n = 2 * (n / 3) + (n % 3);
    end
    return n;
  endfunction

  // Levels of the reduction tree down to two rows.
  function automatic int unsigned csa_levels();
    int unsigned l;
    int unsigned n;
    l = 0;
    n = RowN;
    while (n > 2) begin
      n = 2 * (n / 3) + (n % 3);
      l++;
    end
    return l;
  endfunction

  // Each partial product p (PpW bits, two's complement) is entered as {~p[msb], p[msb-1:0]},
  // that is p + 2^(PpW-1); the sum of those offsets, 2^(PpW-1) at the weight of each digit, is
  // subtracted once through this constant (modulo 2^64).
  function automatic logic [ProdW-1:0] sign_const();
    logic [ProdW-1:0] k;
    k = '0;
    for (int unsigned i = 0; i < PpN; i++) begin
      if (PpW - 1 + 2 * i < ProdW) begin
        k = k - (ProdW'(1) << (PpW - 1 + 2 * i));
      end
    end
    return k;
  endfunction

  localparam int unsigned CsaL = csa_levels();
  localparam logic [ProdW-1:0] SignK = sign_const();

  // ---------------------------------------------------------------------------------------------
  // Stage 1: Booth partial products
  // ---------------------------------------------------------------------------------------------
  logic                                a_signed;
  logic                                b_signed;
  logic [PpW-1:0]                      a_ext;  // a, sign-extended to a partial product's width
  logic [  OpW:0]                      b_ext;  // b with one more sign bit: PpN digits of 2 bits
  logic [PpN-1:0]                      neg;  // digit i negative (its top bit)
  logic [PpN-1:0][ PpW-1:0]            pp;  // digit i times a, inverted when negative
  logic [ CsaL:0][RowN-1:0][ProdW-1:0] row;  // the rows of each reduction level

  assign a_signed = (ex_op_i == MD_MULH) || (ex_op_i == MD_MULHSU);
  assign b_signed = (ex_op_i == MD_MULH);
  assign a_ext    = {{(PpW - 32) {a_signed && ex_a_i[31]}}, ex_a_i};
  assign b_ext    = {{(OpW + 1 - 32) {b_signed && ex_b_i[31]}}, ex_b_i};

  for (genvar i = 0; i < PpN; i++) begin : g_pp
    logic           lo;  // the bit below the digit's two bits (0 for digit 0)
    logic           one;  // the digit is +-1
    logic           two;  // the digit is +-2
    logic [PpW-1:0] mag;

    if (i == 0) begin : g_first
      assign lo = 1'b0;
    end else begin : g_next
      assign lo = b_ext[2*i-1];
    end

    assign neg[i]    = b_ext[2*i+1];
    assign one       = b_ext[2*i] ^ lo;
    assign two       = (b_ext[2*i+1] ^ b_ext[2*i]) && !one;
    assign mag       = one ? a_ext : two ? {a_ext[PpW-2:0], 1'b0} : '0;
    // A negative digit: ~mag here, the +1 in the correction row (a digit of -0 gives ~0 + 1).
    assign pp[i]     = mag ^ {PpW{neg[i]}};

    assign row[0][i] = ProdW'({!pp[i][PpW-1], pp[i][PpW-2:0]}) << (2 * i);
  end

  // Correction row: the +1 of each negative digit (bits 0 .. 2 PpN - 2) and the sign constant
  // (bits PpW - 1 and up): the two do not overlap.
  logic [ProdW-1:0] corr;

  always_comb begin
    corr = SignK;
    for (int unsigned i = 0; i < PpN; i++) begin
      corr[2*i] = neg[i];
    end
  end

  assign row[0][PpN] = corr;

  // ---------------------------------------------------------------------------------------------
  // Stage 1: 3:2 carry-save reduction to two rows
  // ---------------------------------------------------------------------------------------------
  for (genvar l = 0; l < CsaL; l++) begin : g_lvl
    localparam int unsigned N = csa_rows(l);
    localparam int unsigned G = N / 3;  // full adders of this level
    localparam int unsigned M = csa_rows(l + 1);

    for (genvar g = 0; g < G; g++) begin : g_csa
      logic [ProdW-1:0] x;
      logic [ProdW-1:0] y;
      logic [ProdW-1:0] z;
      logic [ProdW-2:0] maj;  // moves up one bit; the one out of bit 63 is beyond the product
      assign x = row[l][3*g];
      assign y = row[l][3*g+1];
      assign z = row[l][3*g+2];
      assign row[l+1][2*g] = x ^ y ^ z;
      assign maj = (x[ProdW-2:0] & y[ProdW-2:0]) | (x[ProdW-2:0] & z[ProdW-2:0])
                 | (y[ProdW-2:0] & z[ProdW-2:0]);
      assign row[l+1][2*g+1] = {maj, 1'b0};
    end
    for (genvar r = 3 * G; r < N; r++) begin : g_pass
      assign row[l+1][2*G+r-3*G] = row[l][r];
    end
    for (genvar r = M; r < RowN; r++) begin : g_none
      assign row[l+1][r] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ME register
  // ---------------------------------------------------------------------------------------------
  logic             capture;
  logic             me_valid_q;  // a multiply was captured (control, for the checks)
  logic [ProdW-1:0] me_sum_q;
  logic [ProdW-1:0] me_carry_q;
  logic             me_high_q;  // return bits [63:32]

  assign capture = ex_valid_i && ex_adv_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      me_valid_q <= 1'b0;
    end else if (ex_adv_i) begin
      me_valid_q <= ex_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      me_sum_q   <= row[CsaL][0];
      me_carry_q <= row[CsaL][1];
      me_high_q  <= (ex_op_i != MD_MUL);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: one carry-propagate addition, modulo 2^64
  // ---------------------------------------------------------------------------------------------
  logic [ProdW-1:0] product;

  assign product     = me_sum_q + me_carry_q;
  assign me_result_o = me_high_q ? product[63:32] : product[31:0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_op_is_mul :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ex_valid_i |-> (ex_op_i inside {MD_MUL, MD_MULH, MD_MULHSU, MD_MULHU}))
  else $error("ib_mul: divide operation given to the multiplier");
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) me_valid_q |-> !$isunknown(me_result_o))
  else $error("ib_mul: unknown result in ME");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_mul
