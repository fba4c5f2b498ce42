// ib_fpu_misc: the short operations of the FP unit, two stages for every operation.
// Function: FSGNJ/FSGNJN/FSGNJX, FMV.X.W, FMV.W.X, FMIN/FMAX (minimumNumber/maximumNumber,
//   -0 < +0), FEQ/FLT/FLE, FCLASS, FCVT.W[U].S and FCVT.S.W[U]. Stage A (request cycle): the bit
//   operations, compares and classification complete; FCVT.W[U].S shifts the significand to the
//   integer position (guard, sticky) and decides NaN, infinity and exponent overflow;
//   FCVT.S.W[U] takes the magnitude and its leading-zero count. Stage B: FCVT.W[U].S rounds,
//   negates and saturates in one adder (NV per the RISC-V table); FCVT.S.W[U] shifts, rounds
//   and packs. The result enters the completion register.
// Handshakes: in_valid_i (a taken, not discarded misc request) enters stage A; done_valid_o is
//   high for one cycle per operation. Latency: 2 cycles to done_valid_o (registered outputs).
module ib_fpu_misc
  import ib_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                clk_i,
    input  logic                rst_ni,
    // Commit and flush
    input  ib_fpu_kill_t        kill_i,        // commit and flush of this cycle
    // Request
    input  logic                in_valid_i,    // a misc request is taken
    input  ib_fpu_op_e          op_i,          // operation
    input  ib_fpu_rm_e          rm_i,          // resolved rounding mode
    input  logic         [31:0] a_i,           // operand 1 (rs1)
    input  logic         [31:0] b_i,           // operand 2 (rs2)
    input  ib_fpu_id_t          id_i,          // sequence number (uncommitted), rd and tag
    // Completion
    output logic                done_valid_o,  // the completion register holds an operation
    output ib_fpu_done_t        done_o,        // its result, commit state and sequence number
    // Status
    output logic         [ 1:0] busy_o,        // valid bit of the stage A and completion registers
    output logic                busy_next_o,   // the completion register's in the next cycle
    // Next completion: stage A holds an operation with an FP destination, committed after this
    // cycle's commit (it is in the completion register in the next cycle), and its destination
    output logic                next_valid_o,
    output logic         [ 4:0] next_rd_o
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_misc: the configuration has no FPU (HasFpu off)");
  end

  typedef struct packed {
    ib_fpu_id_t    id;
    ib_fpu_op_e    op;
    ib_fpu_rm_e    rm;
    logic [31:0]   res;      // result of the operations that finish in stage A
    ib_fpu_flags_t flags;
    logic          sign;     // FCVT: sign of the value
    logic [31:0]   mag;      // FCVT.W[U].S: integer part; FCVT.S.W[U]: integer magnitude
    logic          guard;    // FCVT.W[U].S: first fraction bit
    logic          sticky;   // FCVT.W[U].S: any fraction bit below it
    logic [5:0]    lz;       // FCVT.S.W[U]: leading zeros of mag (32: zero)
    logic          cvt_inv;  // FCVT.W[U].S: NaN, infinity or exponent above 31
    logic          cvt_nan;  // FCVT.W[U].S: NaN (saturates like a large positive value)
  } misc_a_t;

  // ---------------------------------------------------------------------------------------------
  // Stage A: classification and compares
  // ---------------------------------------------------------------------------------------------
  // The classification is one struct per operand; this stage reads some of its fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_fpu_class_t cl_a;
  ib_fpu_class_t cl_b;
  /* verilator lint_on UNUSEDSIGNAL */
  assign cl_a = fpu_classify(a_i);
  assign cl_b = fpu_classify(b_i);

  logic mag_lt;  // |a| < |b| as bit patterns
  logic both_zero;
  logic feq;
  logic flt;
  logic lt_zero;  // a < b with -0 < +0 (minimum and maximum)
  assign mag_lt    = (a_i[30:0] < b_i[30:0]);
  assign both_zero = cl_a.zero && cl_b.zero;
  assign feq       = (a_i == b_i) || both_zero;
  always_comb begin
    if (a_i[31] != b_i[31]) begin
      flt = a_i[31] && !both_zero;
    end else if (a_i[31]) begin
      flt = !mag_lt && (a_i[30:0] != b_i[30:0]);
    end else begin
      flt = mag_lt;
    end
  end
  assign lt_zero = flt || (both_zero && a_i[31] && !b_i[31]);

  logic [9:0] fclass;
  assign fclass = {
    cl_a.qnan,
    cl_a.snan,
    !a_i[31] && cl_a.infinite,
    !a_i[31] && cl_a.normal,
    !a_i[31] && cl_a.subnormal,
    !a_i[31] && cl_a.zero,
    a_i[31] && cl_a.zero,
    a_i[31] && cl_a.subnormal,
    a_i[31] && cl_a.normal,
    a_i[31] && cl_a.infinite
  };

  logic                 any_nan;
  logic                 any_snan;
  logic          [31:0] res_a;
  ib_fpu_flags_t        flags_a;
  assign any_nan  = cl_a.nan || cl_b.nan;
  assign any_snan = cl_a.snan || cl_b.snan;

  always_comb begin
    res_a   = '0;
    flags_a = '0;
    unique case (op_i)
      FPU_FSGNJ:   res_a = {b_i[31], a_i[30:0]};
      FPU_FSGNJN:  res_a = {!b_i[31], a_i[30:0]};
      FPU_FSGNJX:  res_a = {a_i[31] ^ b_i[31], a_i[30:0]};
      FPU_FMV_X_W: res_a = a_i;
      FPU_FMV_W_X: res_a = a_i;
      FPU_FMIN, FPU_FMAX: begin
        flags_a.nv = any_snan;
        if (cl_a.nan && cl_b.nan) begin
          res_a = FpuCanonNan;
        end else if (cl_a.nan) begin
          res_a = b_i;
        end else if (cl_b.nan) begin
          res_a = a_i;
        end else if ((op_i == FPU_FMIN) == lt_zero) begin
          res_a = a_i;
        end else begin
          res_a = b_i;
        end
      end
      FPU_FEQ: begin
        flags_a.nv = any_snan;
        res_a      = {31'd0, feq && !any_nan};
      end
      FPU_FLT: begin
        flags_a.nv = any_nan;
        res_a      = {31'd0, flt && !any_nan};
      end
      FPU_FLE: begin
        flags_a.nv = any_nan;
        res_a      = {31'd0, (flt || feq) && !any_nan};
      end
      FPU_FCLASS:  res_a = {22'd0, fclass};
      default:     res_a = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Stage A: FCVT.W[U].S alignment. The value is sig * 2^(e - 150): the significand placed at
  // bits 63..40 of a 64-bit vector and shifted right by 158 - e, so bits 63..32 are the integer
  // part and bit 31 the guard bit. Shifts up to 40 lose no bit; beyond (magnitude below 2^-9,
  // subnormals included) the integer part and the guard bit are zero and any nonzero value is
  // sticky.
  // ---------------------------------------------------------------------------------------------
  logic [ 8:0] f2i_sh_raw;  // 158 - e, negative for e > 158
  logic [63:0] f2i_vec;
  logic        f2i_big;  // e > 158: magnitude at least 2^32
  logic        f2i_far;  // e < 118: magnitude below 2^-9
  assign f2i_sh_raw = 9'd158 - {1'b0, a_i[30:23]};
  assign f2i_big    = f2i_sh_raw[8];
  assign f2i_far    = !f2i_sh_raw[8] && (f2i_sh_raw > 9'd40);
  assign f2i_vec    = {cl_a.normal, a_i[22:0], 40'd0} >> f2i_sh_raw[5:0];

  // ---------------------------------------------------------------------------------------------
  // Stage A: FCVT.S.W[U] magnitude and leading zeros
  // ---------------------------------------------------------------------------------------------
  logic        i2f_neg;
  logic [31:0] i2f_mag;
  logic [ 5:0] i2f_lz;
  assign i2f_neg = (op_i == FPU_FCVT_S_W) && a_i[31];
  assign i2f_mag = i2f_neg ? (32'd0 - a_i) : a_i;

  ib_lzc #(
      .Width   (32),
      .Trailing(1'b0)
  ) u_lzc (
      .in_i   (i2f_mag),
      .cnt_o  (i2f_lz),
      // A zero magnitude counts 32 and converts to +0: no separate flag needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  misc_a_t sa;
  always_comb begin
    sa       = '0;
    sa.id    = id_i;
    sa.op    = op_i;
    sa.rm    = rm_i;
    sa.res   = res_a;
    sa.flags = flags_a;
    if ((op_i == FPU_FCVT_W_S) || (op_i == FPU_FCVT_WU_S)) begin
      sa.sign    = a_i[31] && !cl_a.nan;
      sa.mag     = f2i_far ? 32'd0 : f2i_vec[63:32];
      sa.guard   = !f2i_far && f2i_vec[31];
      sa.sticky  = f2i_far ? (a_i[30:0] != 31'd0) : (|f2i_vec[30:0]);
      sa.cvt_inv = cl_a.nan || cl_a.infinite || f2i_big;
      sa.cvt_nan = cl_a.nan;
    end else begin
      sa.sign = i2f_neg;
      sa.mag  = i2f_mag;
      sa.lz   = i2f_lz;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage A register
  // ---------------------------------------------------------------------------------------------
  logic    a_valid_q;
  misc_a_t a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      a_q <= sa;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage B: FCVT.W[U].S rounding, negation and range (one adder for the signed result)
  // ---------------------------------------------------------------------------------------------
  logic        f2i_inc;
  logic [32:0] f2i_mag_r;  // magnitude after rounding
  logic [31:0] f2i_res;
  logic        f2i_unsigned;
  logic        f2i_inv;
  logic [31:0] f2i_sat;
  assign f2i_unsigned = (a_q.op == FPU_FCVT_WU_S);
  assign f2i_inc      = fpu_round_up(a_q.rm, a_q.sign, a_q.mag[0], a_q.guard, a_q.sticky);
  assign f2i_mag_r    = {1'b0, a_q.mag} + 33'(f2i_inc);
  assign f2i_res      = (a_q.mag ^ {32{a_q.sign}}) + 32'(a_q.sign ? !f2i_inc : f2i_inc);

  always_comb begin
    if (a_q.cvt_inv) begin
      f2i_inv = 1'b1;
    end else if (f2i_unsigned) begin
      f2i_inv = f2i_mag_r[32] || (a_q.sign && (f2i_mag_r != '0));
    end else if (a_q.sign) begin
      f2i_inv = (f2i_mag_r > 33'h0_8000_0000);
    end else begin
      f2i_inv = (f2i_mag_r > 33'h0_7fff_ffff);
    end
  end

  // Out-of-range results: NaN and positive values saturate to the maximum, negative values to
  // the minimum (0 for the unsigned conversion).
  always_comb begin
    if (f2i_unsigned) begin
      f2i_sat = (a_q.sign && !a_q.cvt_nan) ? 32'h0000_0000 : 32'hffff_ffff;
    end else begin
      f2i_sat = (a_q.sign && !a_q.cvt_nan) ? 32'h8000_0000 : 32'h7fff_ffff;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage B: FCVT.S.W[U] normalization, rounding and packing
  // ---------------------------------------------------------------------------------------------
  // Bit 31 of the normalized magnitude is the hidden bit: not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] i2f_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        i2f_inc;
  logic [30:0] i2f_rounded;
  logic [ 7:0] i2f_exp;
  logic        i2f_inexact;
  assign i2f_norm    = a_q.mag << a_q.lz[4:0];
  assign i2f_exp     = 8'd158 - {2'b0, a_q.lz};
  assign i2f_inexact = |i2f_norm[7:0];
  assign i2f_inc     = fpu_round_up(a_q.rm, a_q.sign, i2f_norm[8], i2f_norm[7], |i2f_norm[6:0]);
  assign i2f_rounded = {i2f_exp, i2f_norm[30:8]} + 31'(i2f_inc);

  // ---------------------------------------------------------------------------------------------
  // Stage B: result
  // ---------------------------------------------------------------------------------------------
  logic          [31:0] res_b;
  ib_fpu_flags_t        flags_b;
  always_comb begin
    res_b   = a_q.res;
    flags_b = a_q.flags;
    unique case (a_q.op)
      FPU_FCVT_W_S, FPU_FCVT_WU_S: begin
        flags_b = '0;
        if (f2i_inv) begin
          res_b      = f2i_sat;
          flags_b.nv = 1'b1;
        end else begin
          res_b      = f2i_res;
          flags_b.nx = a_q.guard || a_q.sticky;
        end
      end
      FPU_FCVT_S_W, FPU_FCVT_S_WU: begin
        flags_b = '0;
        if (a_q.lz[5]) begin
          res_b = 32'd0;
        end else begin
          res_b      = {a_q.sign, i2f_rounded};
          flags_b.nx = i2f_inexact;
        end
      end
      default: begin
        res_b   = a_q.res;
        flags_b = a_q.flags;
      end
    endcase
  end

  ib_fpu_done_t done;
  always_comb begin
    done             = '0;
    done.cmt         = fpu_cmt_next(kill_i, a_q.id.cmt, a_q.id.seq);
    done.seq         = a_q.id.seq;
    done.rsp.result  = res_b;
    done.rsp.fflags  = flags_b;
    done.rsp.dst_int = fpu_dst_int(a_q.op);
    done.rsp.rd      = a_q.id.rd;
    done.rsp.tag     = a_q.id.tag;
  end

  // ---------------------------------------------------------------------------------------------
  // Completion register
  // ---------------------------------------------------------------------------------------------
  logic load;
  assign load = a_valid_q && !fpu_killed(kill_i, a_q.id.cmt, a_q.id.seq);

  assign next_valid_o = a_valid_q && !fpu_dst_int(
      a_q.op
  ) && fpu_cmt_next(
      kill_i, a_q.id.cmt, a_q.id.seq
  );
  assign next_rd_o = a_q.id.rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      done_o <= done;
    end
  end

  assign busy_o      = {done_valid_o, a_valid_q};
  assign busy_next_o = load;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_op_misc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> (fpu_datapath(
      op_i
  ) == FPU_DP_MISC))
  else $error("ib_fpu_misc: operation %0d is not a misc operation", op_i);
  a_rm_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && fpu_rounds(
      op_i
  ) |-> (rm_i <= FPU_RMM))
  else $error("ib_fpu_misc: reserved rounding mode %0d", rm_i);
  // FCVT.S.W[U] never carries past the exponent of 2^32.
  a_i2f_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && (a_q.op inside {FPU_FCVT_S_W, FPU_FCVT_S_WU}) && !a_q.lz[5]
      |-> (i2f_rounded[30:23] <= 8'd159))
  else $error("ib_fpu_misc: integer conversion exponent out of range");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !$isunknown(done_o))
  else $error("ib_fpu_misc: unknown result");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_misc
