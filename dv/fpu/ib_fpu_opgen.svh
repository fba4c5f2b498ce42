// ib_fpu_opgen: operations and operands for the FP unit bench. Operands are biased to the
// classes and boundaries of IEEE 754 single precision (zeros, subnormals, the least and largest
// normals, infinities, quiet and signalling NaNs) and, per operation, constructed so that the
// exact result lies on a rounding tie (halfway between two neighbours, at 24 bits or at the
// subnormal position), overflows, underflows, cancels or is exact. The expected values come from
// the reference model, not from here.
class ib_fpu_opgen;
  typedef enum int {
    K_RANDOM = 0,  // operands drawn by class
    K_TIE    = 1,  // exact result on a halfway point
    K_OVER   = 2,  // result near or past the largest finite number
    K_UNDER  = 3,  // result near or below the least normal number
    K_CANCEL = 4,  // sum of nearly opposite values
    K_EXACT  = 5   // short significands: exact result expected
  } kind_e;

  int kind;  // construction of the last operation

  // Value sig * 2^lsb_exp (sig below 2^24, nonzero) encoded exactly; infinity when too large,
  // low bits lost below the least subnormal.
  static function bit [31:0] mk(bit s, int unsigned sig, int lsb_exp);
    int          n = 0;
    int          e_lead;
    int unsigned t = sig;
    if (sig == 0) return {s, 31'd0};
    while (t != 0) begin
      n++;
      t >>= 1;
    end
    e_lead = lsb_exp + n - 1;
    if (e_lead > 127) return {s, 8'hff, 23'd0};
    if (e_lead >= -126) return {s, 8'(e_lead + 127), 23'((sig << (24 - n)) & 32'h7f_ffff)};
    if (lsb_exp + 149 >= 0) return {s, 31'(sig << (lsb_exp + 149))};
    return {s, 31'(sig >> (-149 - lsb_exp))};
  endfunction

  static function int unsigned urand(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  // An operand drawn by class
  function bit [31:0] operand();
    bit                 s = 1'($urandom);
    int unsigned        w = urand(0, 99);
    bit          [22:0] f = 23'($urandom);
    if (w < 8) return {s, 31'd0};  // zero
    if (w < 12) return {s, 8'd0, (f == 0) ? 23'd1 : f};  // subnormal
    if (w < 14) return {s, 8'd0, 23'd1};  // least subnormal
    if (w < 16) return {s, 8'd0, 23'h7f_ffff};  // largest subnormal
    if (w < 19) return {s, 8'd1, 23'(urand(0, 3))};  // least normal and above
    if (w < 22) return {s, 8'hfe, 23'h7f_ffff - 23'(urand(0, 3))};  // largest normal and below
    if (w < 28) return {s, 8'(urand(250, 254)), f};  // large
    if (w < 34) return {s, 8'(urand(1, 6)), f};  // small
    if (w < 42) return {s, 8'(urand(124, 130)), f};  // near 1
    if (w < 52) return {s, 8'(urand(100, 154)), f & ~23'((1 << urand(4, 23)) - 1)};  // short
    if (w < 56) return {s, 8'hff, 23'd0};  // infinity
    if (w < 58) return {s, 8'hff, 1'b1, 22'd0};  // canonical NaN (either sign)
    if (w < 61) return {s, 8'hff, 1'b1, f[21:0]};  // quiet NaN
    if (w < 65) return {s, 8'hff, 1'b0, (f[21:0] == 0) ? 22'd1 : f[21:0]};  // signalling NaN
    return {s, 8'(urand(1, 254)), f};  // normal
  endfunction

  // 24-bit significand with the hidden bit
  static function int unsigned sig24();
    return 32'h0080_0000 | ($urandom & 32'h007f_ffff);
  endfunction

  // A small odd factor and a cofactor whose product is odd with 25 significant bits: a tie at
  // 24 bits when the product is normal.
  static function void tie_factors(output int unsigned x, output int unsigned y);
    int unsigned lo;
    int unsigned hi;
    x  = 2 * urand(1, 15) + 1;
    lo = ((1 << 24) + x - 1) / x;
    hi = ((1 << 25) - 1) / x;
    y  = urand(lo, hi) | 1;
    if (x * y >= (1 << 25)) y -= 2;
  endfunction

  function void operands(ib_fpu_op_e op, output bit [31:0] a, output bit [31:0] b,
                         output bit [31:0] c);
    int unsigned x;
    int unsigned y;
    int unsigned w = urand(0, 99);
    int          e;
    a    = operand();
    b    = operand();
    c    = operand();
    kind = K_RANDOM;
    unique case (op)
      FPU_FADD, FPU_FSUB: begin
        if (w < 25) begin  // b: odd multiple of half an ulp of a
          kind = K_TIE;
          e    = int'(urand(0, 200)) - 140;
          a    = mk(1'($urandom), sig24(), e);
          b    = mk(1'($urandom), 2 * urand(0, 7) + 1, e - 1 - int'(urand(0, 1)) * 24);
          if (urand(0, 3) == 0) b = mk(b[31], 1, e - 1);
        end else if (w < 35) begin
          kind   = K_CANCEL;
          b      = a ^ 32'h8000_0000 ^ ((op == FPU_FSUB) ? 32'h8000_0000 : 0);
          b[2:0] = 3'($urandom);
        end else if (w < 45) begin
          kind = K_OVER;
          a    = {1'($urandom), 8'(urand(252, 254)), 23'($urandom)};
          b    = {a[31], 8'(urand(250, 254)), 23'($urandom)};
        end else if (w < 55) begin
          kind = K_UNDER;
          a    = {1'($urandom), 8'(urand(0, 2)), 23'($urandom)};
          b    = {1'($urandom), 8'(urand(0, 2)), 23'($urandom)};
        end
      end
      FPU_FMUL, FPU_FMADD, FPU_FMSUB, FPU_FNMSUB, FPU_FNMADD: begin
        if (w < 20) begin  // product on a tie, normal or at the subnormal position
          kind = K_TIE;
          tie_factors(x, y);
          if (urand(0, 2) == 0) begin
            e = -150 - int'(urand(0, 20));
            x = 2 * urand(0, 15) + 1;
            y = 2 * urand(0, 4095) + 1;
          end else begin
            e = int'(urand(0, 240)) - 150;
          end
          a = mk(1'($urandom), x, e / 2);
          b = mk(1'($urandom), y, e - e / 2);
          if (op != FPU_FMUL && urand(0, 1) == 0) c = {1'($urandom), 31'd0};
        end else if (w < 30 && op != FPU_FMUL) begin  // addend plus an exact small product
          kind = K_TIE;
          e    = int'(urand(0, 200)) - 120;
          c    = mk(1'($urandom), sig24(), e);
          x    = 2 * urand(0, 7) + 1;
          a    = mk(1'($urandom), x, (e - 1) / 2);
          b    = mk(1'($urandom), 1, (e - 1) - (e - 1) / 2);
        end else if (w < 38 && op != FPU_FMUL) begin  // product and addend cancelling
          kind = K_CANCEL;
          a    = mk(1'($urandom), sig24(), int'(urand(0, 100)) - 60);
          b    = mk(1'($urandom), urand(1, 255), int'(urand(0, 20)) - 10);
          c    = ib_ref_fp_exec(int'(FPU_FMUL), 1, a, b, 0, x, y) ^ 32'h8000_0000;
          if (op inside {FPU_FMSUB, FPU_FNMSUB}) c ^= 32'h8000_0000;
          c[1:0] = 2'($urandom);
        end else if (w < 48) begin
          kind = K_OVER;
          a = {1'($urandom), 8'(urand(190, 254)), 23'($urandom)};
          b = {1'($urandom), 8'(255 + 127 - int'(a[30:23]) + int'(urand(0, 3)) - 1), 23'($urandom)};
          if (b[30:23] == 8'hff) b[30:23] = 8'hfe;
        end else if (w < 62) begin
          kind = K_UNDER;
          a = {1'($urandom), 8'(urand(1, 100)), 23'($urandom)};
          e = 127 - int'(a[30:23]) + int'(urand(0, 26)) - 24;
          b = (e < 1) ? {1'($urandom), 8'd0, 23'($urandom)} : {1'($urandom), 8'(e), 23'($urandom)};
          if (urand(0, 3) == 0) c = {1'($urandom), 8'(urand(0, 2)), 23'($urandom)};
        end else if (w < 70) begin
          kind = K_EXACT;
          a    = mk(1'($urandom), urand(1, 4095), int'(urand(0, 60)) - 30);
          b    = mk(1'($urandom), urand(1, 4095), int'(urand(0, 60)) - 30);
          c    = mk(1'($urandom), urand(1, 4095), int'(urand(0, 60)) - 30);
        end
      end
      FPU_FDIV: begin
        if (w < 15) begin  // quotient N * 2^-150, N odd: a tie at the subnormal position
          kind = K_TIE;
          e    = int'(urand(0, 100)) - 50;
          b    = mk(1'($urandom), 1, e);
          a    = mk(1'($urandom), 2 * urand(0, 32'h3f_ffff) + 1, e - 150);
        end else if (w < 25) begin
          kind = K_EXACT;
          x = urand(1, 4095);
          y = urand(1, 4095);
          b = mk(1'($urandom), y, int'(urand(0, 40)) - 20);
          a = ib_ref_fp_exec(int'(FPU_FMUL), 0, b, mk(1'($urandom), x, int'(urand(0, 40)) - 20), 0,
                             x, y);
        end else if (w < 35) begin
          kind = K_OVER;
          a    = {1'($urandom), 8'(urand(200, 254)), 23'($urandom)};
          b    = {1'($urandom), 8'(int'(a[30:23]) - 127 - int'(urand(0, 3))), 23'($urandom)};
        end else if (w < 50) begin
          kind = K_UNDER;
          a    = {1'($urandom), 8'(urand(0, 60)), 23'($urandom)};
          b    = {1'($urandom), 8'(int'(a[30:23]) + 127 - 22 + int'(urand(0, 26))), 23'($urandom)};
        end
      end
      FPU_FSQRT: begin
        if (w < 20) begin
          kind = K_EXACT;
          x    = urand(1, 4095);
          a    = mk(1'b0, x * x, 2 * (int'(urand(0, 200)) - 120));
        end else if (w < 40) begin
          a[31] = 1'b0;
        end
      end
      FPU_FCVT_W_S, FPU_FCVT_WU_S: begin
        if (w < 25) begin  // k + 1/2
          kind = K_TIE;
          a    = mk(1'($urandom), 2 * urand(0, 32'h7f_ffff) + 1, -1);
          if (urand(0, 1) == 0) a = mk(1'($urandom), 2 * urand(0, 7) + 1, -1);
        end else if (w < 45) begin  // around the limits 2^31 and 2^32
          kind = K_OVER;
          a    = {1'($urandom), 8'(urand(157, 159)), 23'($urandom)};
          if (urand(0, 2) == 0) a[22:0] = (urand(0, 1) == 0) ? 23'h7f_ffff : 23'd0;
        end else if (w < 60) begin  // (-1, 1)
          kind = K_UNDER;
          a    = {1'($urandom), 8'(urand(100, 126)), 23'($urandom)};
        end else if (w < 75) begin
          kind = K_EXACT;
          a    = mk(1'($urandom), urand(1, 32'hff_ffff), int'(urand(0, 8)));
        end
      end
      FPU_FCVT_S_W, FPU_FCVT_S_WU: begin
        a = $urandom >> urand(0, 31);
        if (urand(0, 1) == 0) a = -a;
        if (w < 25) begin  // odd with 25 significant bits, shifted: a tie
          kind = K_TIE;
          a    = ((32'h0100_0000 | $urandom) & 32'h01ff_ffff | 1) << urand(0, 7);
          if (op == FPU_FCVT_S_W && urand(0, 1) == 0) a = -a;
        end else if (w < 35) begin
          kind = K_OVER;
          a    = (urand(0, 1) == 0) ? 32'h8000_0000 + urand(0, 3) - 2 : 32'hffff_ffff - urand(0, 3);
        end else if (w < 45) begin
          kind = K_EXACT;
          a    = urand(0, 32'hff_ffff) << urand(0, 8);
        end
      end
      FPU_FMIN, FPU_FMAX, FPU_FEQ, FPU_FLT, FPU_FLE: begin
        if (w < 15) b = a;
        else if (w < 25) b = a ^ 32'h8000_0000;
        else if (w < 35) b = a + 32'(int'(urand(0, 2)) - 1);
      end
      FPU_FMV_W_X: a = $urandom;
      default:     ;
    endcase
  endfunction

  // Operation mix: every operation, the FMA group most often
  function ib_fpu_op_e pick_op();
    int unsigned w = urand(0, 99);
    if (w < 42) return ib_fpu_op_e'(urand(0, 6));  // FMA group
    if (w < 52) return ib_fpu_op_e'(urand(7, 8));  // FDIV, FSQRT
    return ib_fpu_op_e'(urand(9, 23));  // misc
  endfunction

  // A request: rm one of the five modes for an operation that rounds, any 3-bit value else
  function ib_fpu_req_t request(ib_fpu_op_e op, bit [5:0] tag);
    ib_fpu_req_t r;
    r.op = op;
    r.rm = fpu_rounds(op) ? ib_fpu_rm_e'(urand(0, 4)) : ib_fpu_rm_e'(urand(0, 7));
    operands(op, r.a, r.b, r.c);
    r.rd  = 5'($urandom);
    r.tag = tag;
    return r;
  endfunction
endclass : ib_fpu_opgen
