// ib_fpu_divsqrt: iterative divide and square root (FDIV, FSQRT), radix 4.
// Function: request cycle: classification, special results, subnormal significands normalized
//   (leading-zero count and shift), result exponent, recurrence registers loaded. 13 cycles of
//   restoring radix-4 digit recurrence, two result bits per cycle from three trial subtractions
//   in parallel (no loop over digits in a cycle); division r' = 4r - j * D, square root
//   r' = 16r + next radicand bits - T_j. Then one cycle normalizes the 26-bit quotient or root,
//   decides tininess after rounding and shifts subnormal results into place, one cycle rounds,
//   packs and raises the flags into the completion register.
// Handshakes: in_valid_i starts an operation; only when ready_o (the recurrence is free: not
//   in the 13 iteration cycles). done_valid_o is high for one cycle per operation.
// Latency: 16 cycles from the request cycle to done_valid_o (registered outputs); the next
//   operation can start 14 cycles after the previous one. A killed operation frees the unit.
module ib_fpu_divsqrt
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
    input  logic                in_valid_i,    // FDIV or FSQRT taken (only when ready_o)
    input  ib_fpu_op_e          op_i,          // operation
    input  ib_fpu_rm_e          rm_i,          // resolved rounding mode
    input  logic         [31:0] a_i,           // operand 1 (rs1)
    input  logic         [31:0] b_i,           // operand 2 (rs2)
    input  ib_fpu_id_t          id_i,          // sequence number (uncommitted), rd and tag
    output logic                ready_o,       // the recurrence is free (registered)
    // Completion
    output logic                done_valid_o,  // the completion register holds an operation
    output ib_fpu_done_t        done_o,        // its result, commit state and sequence number
    // Status
    output logic         [ 2:0] busy_o,        // iterating, post1 register and completion valid
    output logic         [ 2:0] busy_next_o,   // busy_o in the next cycle, without a new start
    // Next completion: the post1 register holds an operation committed after this cycle's
    // commit (it is in the completion register in the next cycle), and its destination
    output logic                next_valid_o,
    output logic         [ 4:0] next_rd_o
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_divsqrt: the configuration has no FPU (HasFpu off)");
  end

  localparam int unsigned Iters = FpuDivBusy;  // radix-4 steps: 26 result bits
  localparam int unsigned QW = 2 * Iters;
  localparam int unsigned RW = 34;  // trial width (signed): 16r + 15 < 2^32 for the root
  localparam int unsigned RadW = 52;  // radicand: 13 groups of four bits
  localparam int unsigned CntW = 4;

  // Operation information held beside the recurrence
  typedef struct packed {
    ib_fpu_id_t                id;
    ib_fpu_rm_e                rm;
    logic                      sqrt;
    logic                      sign;
    logic signed [FmaExpW-1:0] e_res;       // biased exponent of a quotient or root of 1.x
    logic                      spec;
    logic [31:0]               spec_res;
    ib_fpu_flags_t             spec_flags;
  } ds_ctl_t;

  // ---------------------------------------------------------------------------------------------
  // Request cycle: classification and special results
  // ---------------------------------------------------------------------------------------------
  logic                 is_sqrt;
  // The classification is one struct per operand; this stage reads some of its fields only.
  /* verilator lint_off UNUSEDSIGNAL */
  ib_fpu_class_t        cl_a;
  ib_fpu_class_t        cl_b;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 sign_q;
  logic                 spec;
  logic          [31:0] spec_res;
  ib_fpu_flags_t        spec_flags;

  assign is_sqrt = (op_i == FPU_FSQRT);
  assign cl_a    = fpu_classify(a_i);
  assign cl_b    = fpu_classify(b_i);
  assign sign_q  = is_sqrt ? a_i[31] : (a_i[31] ^ b_i[31]);

  always_comb begin
    spec       = 1'b1;
    spec_res   = FpuCanonNan;
    spec_flags = '0;
    if (is_sqrt) begin
      if (cl_a.nan) begin
        spec_flags.nv = cl_a.snan;
      end else if (cl_a.zero) begin
        spec_res = a_i;  // +0 or -0
      end else if (a_i[31]) begin
        spec_flags.nv = 1'b1;  // negative nonzero, -infinity included
      end else if (cl_a.infinite) begin
        spec_res = FpuInf;
      end else begin
        spec = 1'b0;
      end
    end else begin
      if (cl_a.nan || cl_b.nan) begin
        spec_flags.nv = cl_a.snan || cl_b.snan;
      end else if ((cl_a.infinite && cl_b.infinite) || (cl_a.zero && cl_b.zero)) begin
        spec_flags.nv = 1'b1;
      end else if (cl_a.infinite) begin
        spec_res = {sign_q, FpuInf[30:0]};
      end else if (cl_b.zero) begin
        spec_res      = {sign_q, FpuInf[30:0]};
        spec_flags.dz = 1'b1;
      end else if (cl_a.zero || cl_b.infinite) begin
        spec_res = {sign_q, 31'd0};
      end else begin
        spec = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Request cycle: normalized significands (1.x at bit 23) and exponents
  // ---------------------------------------------------------------------------------------------
  logic [23:0] sig_a;
  logic [23:0] sig_b;
  logic [5:0] lz_a;  // leading zeros of the 24-bit significand (subnormals), 24 for zero
  logic [5:0] lz_b;
  logic [23:0] norm_a;
  logic [23:0] norm_b;
  logic signed [FmaExpW-1:0] en_a;  // exponent of norm_a: e (normal) or 1 - lz (subnormal)
  logic signed [FmaExpW-1:0] en_b;

  assign sig_a = {cl_a.normal, a_i[22:0]};
  assign sig_b = {cl_b.normal, b_i[22:0]};

  ib_lzc #(
      .Width   (24),
      .Trailing(1'b0)
  ) u_lzc_a (
      .in_i   (sig_a),
      .cnt_o  (lz_a),
      // Zero operands take the special path: the empty flag is not needed.
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ib_lzc #(
      .Width   (24),
      .Trailing(1'b0)
  ) u_lzc_b (
      .in_i   (sig_b),
      .cnt_o  (lz_b),
      /* verilator lint_off PINCONNECTEMPTY */
      .empty_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign norm_a = sig_a << lz_a[4:0];
  assign norm_b = sig_b << lz_b[4:0];
  assign en_a   = cl_a.normal ? FmaExpW'({2'b0, a_i[30:23]}) : (FmaExpW'(1) - FmaExpW'(lz_a));
  assign en_b   = cl_b.normal ? FmaExpW'({2'b0, b_i[30:23]}) : (FmaExpW'(1) - FmaExpW'(lz_b));

  // Square root: an odd unbiased exponent (even biased one) doubles the radicand.
  logic                      sq_odd;
  logic signed [FmaExpW-1:0] sq_e;
  logic signed [FmaExpW-1:0] sq_half;
  assign sq_odd  = !en_a[0];
  assign sq_e    = en_a - FmaExpW'(127) - FmaExpW'(sq_odd);
  assign sq_half = sq_e >>> 1;

  ds_ctl_t ctl_in;
  always_comb begin
    ctl_in            = '0;
    ctl_in.id         = id_i;
    ctl_in.rm         = rm_i;
    ctl_in.sqrt       = is_sqrt;
    ctl_in.sign       = sign_q;
    ctl_in.e_res      = is_sqrt ? (sq_half + FmaExpW'(127)) : (en_a - en_b + FmaExpW'(127));
    ctl_in.spec       = spec;
    ctl_in.spec_res   = spec_res;
    ctl_in.spec_flags = spec_flags;
  end

  // ---------------------------------------------------------------------------------------------
  // Recurrence registers
  //   division:    r0 = Ma (the significand as a 24-bit integer), D = 2 * Mb, r < D; after 13
  //                steps q = floor(Ma / Mb * 2^25), bits 2^0 .. 2^-25 of the quotient.
  //   square root: radicand N = X * 2^50 (X = 1.x or 2 * 1.x), r0 = q0 = 0; each step brings
  //                in four radicand bits; after 13 steps q = floor(sqrt(N)), r = N - q^2.
  // ---------------------------------------------------------------------------------------------
  logic               iter_q;  // iterating (control)
  logic    [CntW-1:0] cnt_q;
  logic               post_q;  // post1 works on the registers in this cycle (control)
  ds_ctl_t            ctl_q;
  logic    [  RW-1:0] rem_q;
  logic    [  QW-1:0] quo_q;
  logic    [  QW+1:0] q3p_q;  // square root: 3q + 1
  logic    [RadW-1:0] rad_q;
  logic    [    24:0] dvs_q;  // division: D = 2 * Mb

  logic               start;
  logic               kill_iter;
  logic               last_iter;
  assign start     = in_valid_i;
  assign kill_iter = (iter_q || post_q) && fpu_killed(kill_i, ctl_q.id.cmt, ctl_q.id.seq);
  assign last_iter = iter_q && (cnt_q == CntW'(Iters - 1));

  // One radix-4 step: trial values X4 - T_j for j = 1, 2, 3
  logic [RW-1:0] x4;
  logic [RW-1:0] t1;
  logic [RW-1:0] t2;
  logic [RW-1:0] t3a;  // T_3 = t3a + t3b
  logic [RW-1:0] t3b;
  logic [RW-1:0] d1;
  logic [RW-1:0] d2;
  logic [RW-1:0] d3;
  logic [RW-1:0] csa_s;
  logic [RW-1:0] csa_c;
  logic [   1:0] digit;
  logic [RW-1:0] rem_next;

  always_comb begin
    if (ctl_q.sqrt) begin
      x4  = {rem_q[RW-5:0], rad_q[RadW-1-:4]};
      t1  = RW'({quo_q, 3'b001});
      t2  = RW'({quo_q, 4'b0100});
      t3a = RW'({q3p_q, 3'b001});
      t3b = '0;
    end else begin
      x4  = {rem_q[RW-3:0], 2'b00};
      t1  = RW'(dvs_q);
      t2  = RW'({dvs_q, 1'b0});
      t3a = RW'({dvs_q, 1'b0});
      t3b = RW'(dvs_q);
    end
  end

  // X4 - t3a - t3b through one carry-save level: X4 + ~t3a + ~t3b + 2.
  assign csa_s = x4 ^ ~t3a ^ ~t3b;
  assign csa_c = {
    (x4[RW-2:0] & ~t3a[RW-2:0]) | (x4[RW-2:0] & ~t3b[RW-2:0]) | (~t3a[RW-2:0] & ~t3b[RW-2:0]), 1'b1
  };
  assign d1 = x4 - t1;
  assign d2 = x4 - t2;
  assign d3 = csa_s + csa_c + RW'(1);

  always_comb begin
    if (!d3[RW-1]) begin
      digit    = 2'd3;
      rem_next = d3;
    end else if (!d2[RW-1]) begin
      digit    = 2'd2;
      rem_next = d2;
    end else if (!d1[RW-1]) begin
      digit    = 2'd1;
      rem_next = d1;
    end else begin
      digit    = 2'd0;
      rem_next = x4;
    end
  end

  // 3q' + 1 = 4 (3q + 1) + 3j - 3, candidates formed beside the trial subtractions.
  logic [QW+1:0] q3p_x4;
  logic [QW+1:0] q3p_next;
  assign q3p_x4 = {q3p_q[QW-1:0], 2'b00};
  always_comb begin
    unique case (digit)
      2'd0:    q3p_next = q3p_x4 - (QW + 2)'(3);
      2'd1:    q3p_next = q3p_x4;
      2'd2:    q3p_next = q3p_x4 | (QW + 2)'(3);
      default: q3p_next = q3p_x4 + (QW + 2)'(6);
    endcase
  end

  // Control: iterate 13 cycles after a start; post1 in the cycle after the last iteration.
  logic            iter_d;
  logic [CntW-1:0] cnt_d;
  logic            post_d;
  always_comb begin
    iter_d = iter_q;
    cnt_d  = cnt_q;
    if (start) begin
      iter_d = 1'b1;
      cnt_d  = '0;
    end else if (kill_iter || last_iter) begin
      iter_d = 1'b0;
    end else if (iter_q) begin
      cnt_d = cnt_q + CntW'(1);
    end
    post_d = last_iter && !kill_iter;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iter_q <= 1'b0;
      cnt_q  <= '0;
      post_q <= 1'b0;
    end else begin
      iter_q <= iter_d;
      cnt_q  <= cnt_d;
      post_q <= post_d;
    end
  end

  // Datapath: loaded on a start, stepped while iterating.
  always_ff @(posedge clk_i) begin
    if (start) begin
      ctl_q <= ctl_in;
      quo_q <= '0;
      if (is_sqrt) begin
        rem_q <= '0;
        q3p_q <= (QW + 2)'(1);
        rad_q <= sq_odd ? {norm_a, 28'd0} : {1'b0, norm_a, 27'd0};
        dvs_q <= '0;
      end else begin
        rem_q <= RW'(norm_a);
        q3p_q <= '0;
        rad_q <= '0;
        dvs_q <= {norm_b, 1'b0};
      end
    end else begin
      // The commit state follows the commit of the operation held (control of a datapath
      // register: written every cycle, read only under iter_q or post_q).
      ctl_q.id.cmt <= fpu_cmt_next(kill_i, ctl_q.id.cmt, ctl_q.id.seq);
    end
    if (!start && iter_q) begin
      rem_q <= rem_next;
      quo_q <= {quo_q[QW-3:0], digit};
      q3p_q <= q3p_next;
      rad_q <= {rad_q[RadW-5:0], 4'd0};
    end
  end

  assign ready_o = !iter_q;

  // ---------------------------------------------------------------------------------------------
  // Post 1: normalization, tininess, subnormal shift (reads the recurrence registers)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    ds_ctl_t     ctl;
    logic [23:0] sig;     // bit 23 clear: subnormal (exponent field 0)
    logic        guard;
    logic        sticky;
    logic        tiny;
  } ds_post_t;

  logic                      rem_nz;
  logic        [       23:0] n_sig;
  logic                      n_guard;
  logic                      n_sticky;
  logic signed [FmaExpW-1:0] n_e;
  logic                      n_to_normal;
  logic                      n_tiny;
  logic signed [FmaExpW-1:0] dn_sh_raw;  // 1 - e: right shift to the subnormal position
  logic        [        4:0] dn_sh;
  logic        [       49:0] dn_vec;
  ds_post_t                  post;

  assign rem_nz = (rem_q != '0);
  always_comb begin
    if (quo_q[QW-1]) begin
      n_sig    = quo_q[QW-1-:24];
      n_guard  = quo_q[1];
      n_sticky = quo_q[0] || rem_nz;
      n_e      = ctl_q.e_res;
    end else begin
      n_sig    = quo_q[QW-2-:24];
      n_guard  = quo_q[0];
      n_sticky = rem_nz;
      n_e      = ctl_q.e_res - FmaExpW'(1);
    end
  end

  // Tiny after rounding: below 2^-126 unless exponent 0 and the 24-bit rounding carries.
  assign n_to_normal = (n_sig == '1) && fpu_round_up(
      ctl_q.rm, ctl_q.sign, n_sig[0], n_guard, n_sticky
  );
  assign n_tiny = (n_e < FmaExpW'(1)) && !((n_e == FmaExpW'(0)) && n_to_normal);

  // Subnormal: {sig, guard} shifted right by 1 - e (at most 25 is needed: beyond, only sticky).
  assign dn_sh_raw = FmaExpW'(1) - n_e;
  assign dn_sh = (n_e > FmaExpW'(0)) ? 5'd0 : (dn_sh_raw > FmaExpW'(26)) ? 5'd26 : dn_sh_raw[4:0];
  assign dn_vec = {n_sig, n_guard, 25'd0} >> dn_sh;

  always_comb begin
    post            = '0;
    post.ctl        = ctl_q;
    post.ctl.id.cmt = fpu_cmt_next(kill_i, ctl_q.id.cmt, ctl_q.id.seq);
    post.sig        = dn_vec[49:26];
    post.guard      = dn_vec[25];
    post.sticky     = n_sticky || (|dn_vec[24:0]);
    post.tiny       = n_tiny;
    if (n_e > FmaExpW'(0)) begin
      post.ctl.e_res = n_e;
    end else begin
      post.ctl.e_res = FmaExpW'(1);
    end
  end

  logic     p1_valid_q;
  ds_post_t p1_q;
  logic     p1_load;
  assign p1_load = post_q && !kill_iter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p1_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_load) begin
      p1_q <= post;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Post 2: rounding, overflow, flags, special result
  // ---------------------------------------------------------------------------------------------
  logic                 r_inc;
  logic                 r_inexact;
  logic          [ 7:0] r_exp;
  logic          [30:0] r_rounded;
  logic                 r_overflow;
  logic          [31:0] r_result;
  ib_fpu_flags_t        r_flags;

  assign r_inc = fpu_round_up(p1_q.ctl.rm, p1_q.ctl.sign, p1_q.sig[0], p1_q.guard, p1_q.sticky);
  assign r_inexact = p1_q.guard || p1_q.sticky;
  assign r_exp = p1_q.sig[23] ? p1_q.ctl.e_res[7:0] : 8'd0;
  assign r_rounded = {r_exp, p1_q.sig[22:0]} + 31'(r_inc);
  assign r_overflow = (p1_q.sig[23] && (p1_q.ctl.e_res > FmaExpW'(254)))
                      || (r_rounded[30:23] == 8'hff);

  always_comb begin
    r_flags = '0;
    if (p1_q.ctl.spec) begin
      r_result = p1_q.ctl.spec_res;
      r_flags  = p1_q.ctl.spec_flags;
    end else if (r_overflow) begin
      r_result   = fpu_overflow_result(p1_q.ctl.rm, p1_q.ctl.sign);
      r_flags.of = 1'b1;
      r_flags.nx = 1'b1;
    end else begin
      r_result   = {p1_q.ctl.sign, r_rounded};
      r_flags.nx = r_inexact;
      r_flags.uf = r_inexact && p1_q.tiny;
    end
  end

  ib_fpu_done_t done;
  always_comb begin
    done             = '0;
    done.cmt         = fpu_cmt_next(kill_i, p1_q.ctl.id.cmt, p1_q.ctl.id.seq);
    done.seq         = p1_q.ctl.id.seq;
    done.rsp.result  = r_result;
    done.rsp.fflags  = r_flags;
    done.rsp.dst_int = 1'b0;
    done.rsp.rd      = p1_q.ctl.id.rd;
    done.rsp.tag     = p1_q.ctl.id.tag;
  end

  logic done_load;
  assign done_load    = p1_valid_q && !fpu_killed(kill_i, p1_q.ctl.id.cmt, p1_q.ctl.id.seq);

  assign next_valid_o = p1_valid_q && fpu_cmt_next(kill_i, p1_q.ctl.id.cmt, p1_q.ctl.id.seq);
  assign next_rd_o    = p1_q.ctl.id.rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= done_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_load) begin
      done_o <= done;
    end
  end

  assign busy_o      = {done_valid_o, p1_valid_q, iter_q || post_q};
  assign busy_next_o = {done_load, p1_load, (iter_q && !kill_iter && !last_iter) || post_d};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !iter_q)
  else $error("ib_fpu_divsqrt: start while iterating");
  a_op_div :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> (op_i inside {FPU_FDIV, FPU_FSQRT}))
  else $error("ib_fpu_divsqrt: operation %0d is not FDIV or FSQRT", op_i);
  a_rm_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> (rm_i <= FPU_RMM))
  else $error("ib_fpu_divsqrt: reserved rounding mode %0d", rm_i);
  // Without a flush the result is in the completion register 16 cycles after the start.
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !kill_i.flush ##1 !kill_i.flush [*15] |=> done_valid_o)
  else $error("ib_fpu_divsqrt: result not in the completion register after 16 cycles");
  // The remainder stays below the divisor (division) and non-negative.
  a_rem_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iter_q && !ctl_q.sqrt && !ctl_q.spec |-> (rem_q < RW'(dvs_q)))
  else $error("ib_fpu_divsqrt: partial remainder not below the divisor");
  a_rem_nonneg :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iter_q && !ctl_q.spec |-> !rem_q[RW-1])
  else $error("ib_fpu_divsqrt: negative partial remainder");
  a_quo_lead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      post_q && !ctl_q.spec |-> (quo_q[QW-1] || (!ctl_q.sqrt && quo_q[QW-2])))
  else $error("ib_fpu_divsqrt: quotient or root below range");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !$isunknown(done_o))
  else $error("ib_fpu_divsqrt: unknown result");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_divsqrt
