// ib_fpu_pkg: encodings, request/response structs and shared functions of the FP unit (RV32F).
// Operation and rounding-mode encodings, the request and response structs of ib_fpu (its type
// parameter defaults), the operand classification and the rounding decision used by the
// datapaths. Constants and pure functions only: no logic, no latency.
package ib_fpu_pkg;

  // ---------------------------------------------------------------------------------------------
  // Widths and fixed sizes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FpuTagW = 6;  // the core's identifier of the instruction
  localparam int unsigned FpuSeqW = 4;  // sequence numbers of accepted operations
  localparam int unsigned FpuMaxOut = 8;  // operations outstanding (completion queue depth)
  localparam int unsigned FpuLatFma = 5;  // request cycle to response cycle
  localparam int unsigned FpuLatDiv = 16;
  localparam int unsigned FpuLatMisc = 2;
  localparam int unsigned FpuDivBusy = 13;  // cycles after a divide start the divider refuses

  localparam logic [31:0] FpuCanonNan = 32'h7fc0_0000;
  localparam logic [31:0] FpuMaxFinite = 32'h7f7f_ffff;  // without sign
  localparam logic [31:0] FpuInf = 32'h7f80_0000;  // without sign

  // ---------------------------------------------------------------------------------------------
  // Operations (values are the interface's, see the FP unit chapter)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    FPU_FMADD     = 5'd0,
    FPU_FMSUB     = 5'd1,
    FPU_FNMSUB    = 5'd2,
    FPU_FNMADD    = 5'd3,
    FPU_FADD      = 5'd4,
    FPU_FSUB      = 5'd5,
    FPU_FMUL      = 5'd6,
    FPU_FDIV      = 5'd7,
    FPU_FSQRT     = 5'd8,
    FPU_FSGNJ     = 5'd9,
    FPU_FSGNJN    = 5'd10,
    FPU_FSGNJX    = 5'd11,
    FPU_FMIN      = 5'd12,
    FPU_FMAX      = 5'd13,
    FPU_FEQ       = 5'd14,
    FPU_FLT       = 5'd15,
    FPU_FLE       = 5'd16,
    FPU_FCLASS    = 5'd17,
    FPU_FMV_X_W   = 5'd18,
    FPU_FMV_W_X   = 5'd19,
    FPU_FCVT_W_S  = 5'd20,
    FPU_FCVT_WU_S = 5'd21,
    FPU_FCVT_S_W  = 5'd22,
    FPU_FCVT_S_WU = 5'd23
  } ib_fpu_op_e;

  // Rounding modes (the rm field of the instruction, DYN already resolved from frm)
  typedef enum logic [2:0] {
    FPU_RNE = 3'd0,  // to nearest, ties to even
    FPU_RTZ = 3'd1,  // toward zero
    FPU_RDN = 3'd2,  // toward minus infinity
    FPU_RUP = 3'd3,  // toward plus infinity
    FPU_RMM = 3'd4   // to nearest, ties away from zero
  } ib_fpu_rm_e;

  // Accrued exception flags, in the bit order of fflags
  typedef struct packed {
    logic nv;  // invalid operation
    logic dz;  // division by zero
    logic of;  // overflow
    logic uf;  // underflow
    logic nx;  // inexact
  } ib_fpu_flags_t;

  // Datapath of an operation
  typedef enum logic [1:0] {
    FPU_DP_FMA  = 2'd0,
    FPU_DP_DIV  = 2'd1,
    FPU_DP_MISC = 2'd2,
    FPU_DP_NONE = 2'd3   // not an operation
  } ib_fpu_dp_e;

  // ---------------------------------------------------------------------------------------------
  // Interface structs
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    ib_fpu_op_e         op;
    ib_fpu_rm_e         rm;   // resolved rounding mode
    logic [31:0]        a;    // rs1 (FP), or the integer rs1 of FMV.W.X / FCVT.S.W[U]
    logic [31:0]        b;    // rs2 (FP)
    logic [31:0]        c;    // rs3 (FP)
    logic [4:0]         rd;   // destination register
    logic [FpuTagW-1:0] tag;  // the core's identifier, returned in the response
  } ib_fpu_req_t;

  typedef struct packed {
    logic [31:0]        result;
    ib_fpu_flags_t      fflags;   // {NV, DZ, OF, UF, NX}
    logic               dst_int;  // 1: integer register file, 0: FP register file
    logic [4:0]         rd;
    logic [FpuTagW-1:0] tag;
  } ib_fpu_rsp_t;

  // Result of a datapath at its completion register (internal: rsp, commit state and sequence
  // number of the operation)
  typedef struct packed {
    logic               cmt;
    logic [FpuSeqW-1:0] seq;
    ib_fpu_rsp_t        rsp;
  } ib_fpu_done_t;

  // Per-operation information that travels beside the datapath. cmt: the operation has been
  // committed. Sequence numbers are unique among the uncommitted operations (consecutive from
  // the commit pointer); a committed operation may share its number with a younger one.
  typedef struct packed {
    logic               cmt;
    logic [FpuSeqW-1:0] seq;
    logic [4:0]         rd;
    logic [FpuTagW-1:0] tag;
  } ib_fpu_id_t;

  // Commit and flush of this cycle, seen by every register that holds an operation: commit
  // commits the uncommitted operation numbered ptr; flush then kills every uncommitted one.
  typedef struct packed {
    logic               flush;
    logic               commit;
    logic [FpuSeqW-1:0] ptr;
  } ib_fpu_kill_t;

  // Commit state of an operation after this cycle's commit
  function automatic logic fpu_cmt_next(ib_fpu_kill_t k, logic cmt, logic [FpuSeqW-1:0] seq);
    return cmt || (k.commit && (seq == k.ptr));
  endfunction

  // The operation dies in this cycle
  function automatic logic fpu_killed(ib_fpu_kill_t k, logic cmt, logic [FpuSeqW-1:0] seq);
    return k.flush && !fpu_cmt_next(k, cmt, seq);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // FMA pipe stage payloads. Window of 78 bits: the addend's hidden bit at bit 77 when it is
  // not shifted, the product's 2^0 bit at bit 50; below the product 4 bits keep the guard and
  // round bits of a result whose product has a subnormal factor (leading one 23 bits lower).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FmaWinW = 78;
  localparam int unsigned FmaLowW = 4;  // window bits below the product
  localparam int unsigned FmaShiftW = 7;  // addend alignment distance, saturated to FmaWinW
  localparam int unsigned FmaExpW = 10;  // signed exponents (biased, subnormal exponent 1)

  // Common fields carried from S1 to S5
  typedef struct packed {
    ib_fpu_id_t                id;
    ib_fpu_rm_e                rm;
    logic                      spec;        // special result (NaN, infinity, invalid)
    logic [31:0]               spec_res;
    ib_fpu_flags_t             spec_flags;
    logic                      sign_p;      // product sign (after the operation's negation)
    logic                      sign_c;      // addend sign (after negation)
    logic                      zero_sign;   // sign of an exact zero result
    logic                      far_tiny;    // no addend, product below half the least subnormal
    logic signed [FmaExpW-1:0] e_top;       // exponent of the window's top bit
  } ib_fpu_fma_ctl_t;

  typedef struct packed {
    ib_fpu_fma_ctl_t      ctl;
    logic [31:0]          pp_ll;  // sig_a[15:0]  * sig_b[15:0]
    logic [23:0]          pp_lh;  // sig_a[15:0]  * sig_b[23:16]
    logic [23:0]          pp_hl;  // sig_a[23:16] * sig_b[15:0]
    logic [15:0]          pp_hh;  // sig_a[23:16] * sig_b[23:16]
    logic [23:0]          sig_c;  // addend significand
    logic [FmaShiftW-1:0] shift;  // addend right shift into the window
  } ib_fpu_fma_s1_t;

  typedef struct packed {
    ib_fpu_fma_ctl_t    ctl;
    logic [47:0]        prod;    // product significand, 2^0 at bit 46 (window bit 50)
    logic [FmaWinW-1:0] add_w;   // aligned addend
    logic               add_st;  // addend bits shifted out of the window
  } ib_fpu_fma_s2_t;

  typedef struct packed {
    ib_fpu_fma_ctl_t    ctl;
    logic               sign;     // sign of the sum
    logic [FmaWinW:0]   sum_mag;  // magnitude of the sum: window and sticky bit 0
    logic [FmaWinW-1:0] limit;    // one-hot: leading-zero count limit (subnormal position)
  } ib_fpu_fma_s3_t;

  typedef struct packed {
    ib_fpu_fma_ctl_t           ctl;
    logic                      sign;
    logic                      zero;    // exact zero sum
    logic [23:0]               sig;     // normalized significand (bit 23 clear: subnormal)
    logic                      guard;
    logic                      round;   // bit below the guard (tininess after rounding)
    logic                      sticky;
    logic signed [FmaExpW-1:0] e_res;   // exponent of sig[23]
  } ib_fpu_fma_s4_t;

  // ---------------------------------------------------------------------------------------------
  // Operation properties
  // ---------------------------------------------------------------------------------------------
  function automatic ib_fpu_dp_e fpu_datapath(ib_fpu_op_e op);
    unique case (op)
      FPU_FMADD, FPU_FMSUB, FPU_FNMSUB, FPU_FNMADD, FPU_FADD, FPU_FSUB, FPU_FMUL: return FPU_DP_FMA;
      FPU_FDIV, FPU_FSQRT: return FPU_DP_DIV;
      FPU_FSGNJ, FPU_FSGNJN, FPU_FSGNJX, FPU_FMIN, FPU_FMAX, FPU_FEQ, FPU_FLT, FPU_FLE,
          FPU_FCLASS, FPU_FMV_X_W, FPU_FMV_W_X, FPU_FCVT_W_S, FPU_FCVT_WU_S, FPU_FCVT_S_W,
          FPU_FCVT_S_WU:
      return FPU_DP_MISC;
      default: return FPU_DP_NONE;
    endcase
  endfunction

  // Operations that round (rm must be one of the five modes; the others ignore it)
  function automatic logic fpu_rounds(ib_fpu_op_e op);
    return (fpu_datapath(op) inside {FPU_DP_FMA, FPU_DP_DIV}) ||
        (op inside {FPU_FCVT_W_S, FPU_FCVT_WU_S, FPU_FCVT_S_W, FPU_FCVT_S_WU});
  endfunction

  // Integer destination (compares, FCLASS, FMV.X.W, FCVT.W[U].S)
  function automatic logic fpu_dst_int(ib_fpu_op_e op);
    return op inside {FPU_FEQ, FPU_FLT, FPU_FLE, FPU_FCLASS, FPU_FMV_X_W, FPU_FCVT_W_S,
                      FPU_FCVT_WU_S};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Classification of a single-precision value
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic           zero;
    logic           subnormal;
    logic           normal;
    logic infinite;
    logic           nan;
    logic           snan;
    logic           qnan;
  } ib_fpu_class_t;

  function automatic ib_fpu_class_t fpu_classify(logic [31:0] x);
    ib_fpu_class_t cl;
    logic          exp_zero;
    logic          exp_ones;
    logic          frac_zero;
    exp_zero     = (x[30:23] == 8'd0);
    exp_ones     = (x[30:23] == 8'hff);
    frac_zero    = (x[22:0] == 23'd0);
    cl.zero      = exp_zero && frac_zero;
    cl.subnormal = exp_zero && !frac_zero;
    cl.normal    = !exp_zero && !exp_ones;
    cl.infinite  = exp_ones && frac_zero;
    cl.nan       = exp_ones && !frac_zero;
    cl.snan      = exp_ones && !frac_zero && !x[22];
    cl.qnan      = exp_ones && x[22];
    return cl;
  endfunction

  // Rounding increment from the rounding mode, the result sign, the last kept bit (lsb), the
  // guard bit (first bit below) and the sticky bit (any bit below the guard).
  function automatic logic fpu_round_up(ib_fpu_rm_e rm, logic sign, logic lsb, logic guard,
                                        logic sticky);
    unique case (rm)
      FPU_RNE: return guard && (sticky || lsb);
      FPU_RTZ: return 1'b0;
      FPU_RDN: return (guard || sticky) && sign;
      FPU_RUP: return (guard || sticky) && !sign;
      FPU_RMM: return guard;
      default: return 1'b0;
    endcase
  endfunction

  // Overflow result: infinity or the largest finite number, by rounding mode and sign.
  function automatic logic [31:0] fpu_overflow_result(ib_fpu_rm_e rm, logic sign);
    logic to_inf;
    unique case (rm)
      FPU_RNE, FPU_RMM: to_inf = 1'b1;
      FPU_RUP:          to_inf = !sign;
      FPU_RDN:          to_inf = sign;
      default:          to_inf = 1'b0;
    endcase
    return {sign, to_inf ? FpuInf[30:0] : FpuMaxFinite[30:0]};
  endfunction

endpackage : ib_fpu_pkg
