// ib_fpu_cov: functional coverage of the checked responses of the FP unit (Verilator
// --coverage-user; plain crosses; read from the coverage data file by
// dv/scripts/ib_cov_report.py). Operand classes are the FCLASS bit numbers (0 -inf, 1 -normal,
// 2 -subnormal, 3 -0, 4 +0, 5 +subnormal, 6 +normal, 7 +inf, 8 sNaN, 9 qNaN). Verilator ignores
// binsof, so each cross is drawn over the operations for which all its bins can occur: a point
// that does not apply to an operation gets a value outside its bins (-1).
//  - x_rnd_rm_cls:  operation that rounds (FMA group, FDIV, FSQRT, FCVT.W[U].S) x rounding mode
//                   x class of operand a
//  - x_misc_cls:    FSGNJ*, FMIN, FMAX, compares, FCLASS, FMV.X.W x class of a
//  - x_op_cls_b:    two-operand FP operation x class of b; x_fma_cls_c: fused x class of c
//  - x_fma_rm_flags, x_add_rm_flags, x_div_rm_flags, x_sqrt_rm_flags, x_f2i_rm_flags,
//    x_i2f_rm_flags, x_cmp_flags: operation x rounding mode x the flag combinations it can
//    raise (none, NX, UF+NX, OF+NX, NV, DZ; a sum never underflows inexactly: its tiny results
//    are exact)
//  - cp_opkind:     operation x operand construction (random, tie, overflow, underflow,
//                   cancellation, exact) as the generator builds them for that operation
//  - x_tie_rm:      operation x rounding mode for results the reference model rounded from an
//                   exact tie (FMA group, FDIV at the subnormal position, conversions; a
//                   square root is never a tie)
class ib_fpu_cov;
  int op_rnd;
  int op_misc;
  int op_two;
  int op_fused;
  int op_fma;
  int op_add;
  int op_div;
  int op_sqrt;
  int op_f2i;
  int op_i2f;
  int op_cmp;
  int rm;
  int cls_a;
  int cls_b;
  int cls_c;
  int flags;
  int opkind;
  int op_tie;

  covergroup cg_fpu;
    cp_op_rnd: coverpoint op_rnd {bins o[] = {[0 : 8], 20, 21};}
    cp_op_misc: coverpoint op_misc {bins o[] = {[9 : 18]};}
    cp_op_two: coverpoint op_two {bins o[] = {[0 : 7], [9 : 16]};}
    cp_op_fused: coverpoint op_fused {bins o[] = {[0 : 3]};}
    cp_op_fma: coverpoint op_fma {bins o[] = {0, 1, 2, 3, 6};}
    cp_op_add: coverpoint op_add {bins o[] = {4, 5};}
    cp_op_div: coverpoint op_div {bins o[] = {7};}
    cp_op_sqrt: coverpoint op_sqrt {bins o[] = {8};}
    cp_op_f2i: coverpoint op_f2i {bins o[] = {20, 21};}
    cp_op_i2f: coverpoint op_i2f {bins o[] = {22, 23};}
    cp_op_cmp: coverpoint op_cmp {bins o[] = {[12 : 16]};}
    cp_rm: coverpoint rm {bins r[] = {[0 : 4]};}
    cp_cls_a: coverpoint cls_a {bins c[] = {[0 : 9]};}
    cp_cls_b: coverpoint cls_b {bins c[] = {[0 : 9]};}
    cp_cls_c: coverpoint cls_c {bins c[] = {[0 : 9]};}
    cp_fl_fma: coverpoint flags {
      bins none = {0}; bins nx = {1}; bins uf_nx = {3}; bins of_nx = {5}; bins nv = {16};
    }
    cp_fl_add: coverpoint flags {bins none = {0}; bins nx = {1}; bins of_nx = {5}; bins nv = {16};}
    cp_fl_div: coverpoint flags {
      bins none = {0};
      bins nx = {1};
      bins uf_nx = {3};
      bins of_nx = {5};
      bins dz = {8};
      bins nv = {16};
    }
    cp_fl_sqrt: coverpoint flags {bins none = {0}; bins nx = {1}; bins nv = {16};}
    cp_fl_i2f: coverpoint flags {bins none = {0}; bins nx = {1};}
    cp_fl_cmp: coverpoint flags {bins none = {0}; bins nv = {16};}
    // op * 8 + construction, for the constructions the generator has for the operation
    cp_opkind: coverpoint opkind {
      bins k[] = {0, 1, 2, 3, 4, 5, 8, 9, 10, 11, 12, 13, 16, 17, 18, 19, 20, 21, 24, 25, 26,
                  27, 28, 29, 32, 33, 34, 35, 36, 40, 41, 42, 43, 44, 48, 49, 50, 51, 53, 56, 57,
                  58, 59, 61, 64, 69, 160, 161, 162, 163, 165, 168, 169, 170, 171, 173, 176,
                  177, 178, 181, 184, 185, 186, 189};
    }
    cp_op_tie: coverpoint op_tie {bins o[] = {[0 : 7], [20 : 23]};}
    x_tie_rm: cross cp_op_tie, cp_rm;
    x_rnd_rm_cls: cross cp_op_rnd, cp_rm, cp_cls_a;
    x_misc_cls: cross cp_op_misc, cp_cls_a;
    x_op_cls_b: cross cp_op_two, cp_cls_b;
    x_fma_cls_c: cross cp_op_fused, cp_cls_c;
    x_fma_rm_flags: cross cp_op_fma, cp_rm, cp_fl_fma;
    x_add_rm_flags: cross cp_op_add, cp_rm, cp_fl_add;
    x_div_rm_flags: cross cp_op_div, cp_rm, cp_fl_div;
    x_sqrt_rm_flags: cross cp_op_sqrt, cp_rm, cp_fl_sqrt;
    x_f2i_rm_flags: cross cp_op_f2i, cp_rm, cp_fl_sqrt;
    x_i2f_rm_flags: cross cp_op_i2f, cp_rm, cp_fl_i2f;
    x_cmp_flags: cross cp_op_cmp, cp_fl_cmp;
  endgroup

  function new();
    cg_fpu = new();
  endfunction

  static function int only(int op, int lo, int hi);
    return (op >= lo && op <= hi) ? op : -1;
  endfunction

  function void sample (ib_fpu_op o);
    int op = int'(o.req.op);
    op_rnd   = (op <= 8 || op == 20 || op == 21) ? op : -1;
    op_misc  = only(op, 9, 18);
    op_two   = (op <= 7 || (op >= 9 && op <= 16)) ? op : -1;
    op_fused = only(op, 0, 3);
    op_fma   = (op <= 3 || op == 6) ? op : -1;
    op_add   = only(op, 4, 5);
    op_div   = only(op, 7, 7);
    op_sqrt  = only(op, 8, 8);
    op_f2i   = only(op, 20, 21);
    op_i2f   = only(op, 22, 23);
    op_cmp   = only(op, 12, 16);
    rm       = int'(o.req.rm);
    cls_a    = int'(class_bit(o.req.a));
    cls_b    = int'(class_bit(o.req.b));
    cls_c    = int'(class_bit(o.req.c));
    flags    = int'(o.exp_flags);
    opkind   = op * 8 + o.kind;
    op_tie   = (o.exp_tie && (op <= 7 || (op >= 20 && op <= 23))) ? op : -1;
    cg_fpu.sample();
  endfunction

  static function int unsigned class_bit(bit [31:0] x);
    int unsigned m;
    int unsigned fl;
    int unsigned di;
    m = ib_ref_fp_exec(int'(FPU_FCLASS), 0, x, 0, 0, fl, di);
    for (int i = 0; i < 10; i++) if (m[i]) return i;
    return 0;
  endfunction
endclass : ib_fpu_cov
