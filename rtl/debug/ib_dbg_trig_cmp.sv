// ib_dbg_trig_cmp: address comparator of one debug trigger.
// Function: compares the address a = base + offset (mod 2^32) with TADDR as TCTRL.MATCH says:
//   equal, equal outside the mask TADDR ^ (TADDR + 1), a >= TADDR, a < TADDR (unsigned). The
//   equality tests use the sum (from the caller, shared by the comparators of a check point);
//   the magnitude test does not wait for it: a carry-save step folds base + offset - TADDR into
//   one 34-bit addition, run in parallel with the sum's, and the carry out of base + offset
//   corrects for the wrap of a. So every test is one adder delay plus a few gate levels. For
//   the PC (offset tied to 0) synthesis reduces both to plain compares.
// Latency: combinational (the caller registers the result).
// Handshakes: none.
module ib_dbg_trig_cmp
  import ib_dbg_trig_pkg::*;
(
    input  logic           [31:0] base_i,    // PC, or the base register of a load or store
    input  logic           [31:0] offset_i,  // 0, or the offset of the load or store
    input  logic           [32:0] sum_i,     // base + offset with its carry (shared)
    input  logic           [31:0] taddr_i,   // TADDR
    input  ib_trig_match_e        match_i,   // TCTRL.MATCH
    output logic                  match_o
);

  localparam int unsigned AddrW = 32;
  localparam int unsigned DiffW = AddrW + 2;  // signed range of base + offset - TADDR

  // Equality on the sum, outside the don't-care bits of the mask kind.
  logic [AddrW-1:0] sum;
  logic             sum_carry;  // base + offset wrapped past 2^32
  logic [AddrW-1:0] care;
  logic             eq;

  assign {sum_carry, sum} = sum_i;
  assign care             = (match_i == TRIG_MATCH_MASK) ? ~(taddr_i ^ (taddr_i + AddrW'(1))) : '1;
  assign eq               = ((sum ^ taddr_i) & care) == '0;

  // d = base + offset - TADDR over 34 bits: base + offset + ~TADDR + 1 after a carry-save step.
  logic [DiffW-1:0] op_a;
  logic [DiffW-1:0] op_b;
  logic [DiffW-1:0] op_t;  // ~TADDR, sign-extended
  logic [DiffW-1:0] csa_sum;
  logic [DiffW-1:0] csa_carry;
  logic [DiffW-1:0] diff;
  logic             ge;

  assign op_a = {2'b00, base_i};
  assign op_b = {2'b00, offset_i};
  assign op_t = ~{2'b00, taddr_i};
  assign csa_sum = op_a ^ op_b ^ op_t;
  assign csa_carry = {
    (op_a[DiffW-2:0] & op_b[DiffW-2:0]) | (op_a[DiffW-2:0] & op_t[DiffW-2:0])
                      | (op_b[DiffW-2:0] & op_t[DiffW-2:0]),
    1'b0
  };
  assign diff = csa_sum + csa_carry + DiffW'(1);

  // a = base + offset - 2^32 * sum_carry. Without the wrap a >= TADDR when d >= 0; with it,
  // when d >= 2^32 (d never reaches 2^33).
  assign ge = !diff[DiffW-1] && (!sum_carry || diff[AddrW]);

  always_comb begin
    unique case (match_i)
      TRIG_MATCH_GE: match_o = ge;
      TRIG_MATCH_LT: match_o = !ge;
      default:       match_o = eq;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The carry-save magnitude test agrees with a compare of the sum.
  always_comb begin
    if (!$isunknown({base_i, offset_i, taddr_i})) begin
      a_ge_ref :
      assert ((ge == (sum >= taddr_i)) && (sum_i == {1'b0, base_i} + {1'b0, offset_i}))
      else
        $error("ib_dbg_trig_cmp: magnitude compare of %h + %h with %h", base_i, offset_i, taddr_i);
    end
  end
`endif

endmodule : ib_dbg_trig_cmp
