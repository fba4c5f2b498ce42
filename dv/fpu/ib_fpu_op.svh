// ib_fpu_op: one operation of the bench: the request, the reference model's result and the
// cycles of its life (acceptance, commit, kill, first presentation of the response).
class ib_fpu_op;
  ib_fpu_req_t req;
  int kind;  // operand construction (ib_fpu_opgen::kind_e)
  bit [31:0] exp_result;  // reference model (dv/model, ib_ref_fp)
  bit [4:0] exp_flags;
  bit exp_dst_int;
  bit exp_tie;  // the model rounded a tie (coverage)
  longint t_acc;  // cycle of acceptance
  longint t_done;  // t_acc + latency: completion cycle
  longint t_cmt = -1;  // cycle of commit_i for it
  longint t_kill = -1;  // cycle of the flush that killed it
  longint t_pres = -1;  // first cycle its response was presented
  longint t_clear = -1;  // killed after completion: cycle by which its queue entry is gone
  bit committed;
  bit killed;
  bit answered;

  function new(ib_fpu_req_t r, int k);
    int unsigned fl;
    int unsigned di;
    req         = r;
    kind        = k;
    exp_result  = ib_ref_fp_exec(int'(r.op), int'(r.rm), r.a, r.b, r.c, fl, di);
    exp_flags   = fl[4:0];
    exp_dst_int = di[0];
    exp_tie     = ib_ref_fp_last_tie() != 0;
  endfunction

  static function int latency(ib_fpu_op_e op);
    unique case (fpu_datapath(
        op
    ))
      FPU_DP_FMA: return FpuLatFma;
      FPU_DP_DIV: return FpuLatDiv;
      default:    return FpuLatMisc;
    endcase
  endfunction

  function string str();
    return $sformatf(
        "%s rm %0d a %08x b %08x c %08x tag %0d",
        req.op.name(),
        req.rm,
        req.a,
        req.b,
        req.c,
        req.tag
    );
  endfunction
endclass : ib_fpu_op
