// ib_mul: two-stage pipelined 32 x 32 multiplier (MUL, MULH, MULHSU, MULHU).
// Function: stage 1 (EX) extends the operands to 33 bits (sign for the signed operands, zero
//   otherwise), splits each into a 17-bit signed upper and a 16-bit unsigned lower part and forms
//   the four 17 x 17 signed sub-products; they are written into the ME register when EX
//   advances. Stage 2 (ME) reduces the weighted sub-products with two carry-save levels and one
//   64-bit adder and returns the low (MUL) or high (MULH*) word.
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

  // ---------------------------------------------------------------------------------------------
  // Stage 1: sub-products
  // ---------------------------------------------------------------------------------------------
  logic               a_signed;
  logic               b_signed;
  logic signed [16:0] a_hi;  // operand bits [32:16] of the 33-bit extension, signed
  logic signed [16:0] a_lo;  // operand bits [15:0], zero-extended to 17 bits
  logic signed [16:0] b_hi;
  logic signed [16:0] b_lo;  // operand bits [15:0], zero-extended to 17 bits
  logic        [31:0] pp_ll;  // a_lo * b_lo, unsigned 16 x 16
  logic signed [33:0] pp_lh;  // a_lo * b_hi
  logic signed [33:0] pp_hl;  // a_hi * b_lo
  logic        [31:0] pp_hh;  // a_hi * b_hi modulo 2^32 (weight 2^32: upper bits drop out)

  assign a_signed = (ex_op_i == MD_MULH) || (ex_op_i == MD_MULHSU);
  assign b_signed = (ex_op_i == MD_MULH);
  assign a_hi     = {a_signed && ex_a_i[31], ex_a_i[31:16]};
  assign a_lo     = {1'b0, ex_a_i[15:0]};
  assign b_hi     = {b_signed && ex_b_i[31], ex_b_i[31:16]};
  assign b_lo     = {1'b0, ex_b_i[15:0]};
  assign pp_ll    = ex_a_i[15:0] * ex_b_i[15:0];
  assign pp_lh    = a_lo * b_hi;
  assign pp_hl    = a_hi * b_lo;
  assign pp_hh    = a_hi * b_hi;

  // ---------------------------------------------------------------------------------------------
  // ME register
  // ---------------------------------------------------------------------------------------------
  logic               capture;
  logic               me_valid_q;  // a multiply was captured (control, for the checks)
  logic        [31:0] me_ll_q;
  logic signed [33:0] me_lh_q;
  logic signed [33:0] me_hl_q;
  logic        [31:0] me_hh_q;
  logic               me_high_q;  // return bits [63:32]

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
      me_ll_q   <= pp_ll;
      me_lh_q   <= pp_lh;
      me_hl_q   <= pp_hl;
      me_hh_q   <= pp_hh;
      me_high_q <= (ex_op_i != MD_MUL);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: weighted sum of the sub-products, modulo 2^64
  // ---------------------------------------------------------------------------------------------
  logic [63:0] term_ll;
  logic [63:0] term_lh;
  logic [63:0] term_hl;
  logic [63:0] term_hh;
  logic [63:0] csa1_sum;
  logic [63:0] csa1_carry;
  logic [63:0] csa2_sum;
  logic [63:0] csa2_carry;
  logic [63:0] product;

  assign term_ll = {32'd0, me_ll_q};
  assign term_lh = {{14{me_lh_q[33]}}, me_lh_q, 16'd0};
  assign term_hl = {{14{me_hl_q[33]}}, me_hl_q, 16'd0};
  assign term_hh = {me_hh_q, 32'd0};

  // Two 3:2 carry-save levels, then one carry-propagate adder
  logic [62:0] csa1_major;  // majority of the three inputs; bit 63 would carry out of range
  logic [62:0] csa2_major;
  assign csa1_sum = term_ll ^ term_lh ^ term_hl;
  assign csa1_major = (term_ll[62:0] & term_lh[62:0]) | (term_ll[62:0] & term_hl[62:0])
                    | (term_lh[62:0] & term_hl[62:0]);
  assign csa1_carry = {csa1_major, 1'b0};
  assign csa2_sum = csa1_sum ^ csa1_carry ^ term_hh;
  assign csa2_major = (csa1_sum[62:0] & csa1_carry[62:0]) | (csa1_sum[62:0] & term_hh[62:0])
                    | (csa1_carry[62:0] & term_hh[62:0]);
  assign csa2_carry = {csa2_major, 1'b0};
  assign product = csa2_sum + csa2_carry;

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
