// ib_test_select: the test selector: create(name) returns a new instance of the test class named
// by +TEST=<name>, or null for an unknown name.
class ib_test_select;

  static function ib_test_base create(string name, ib_tb_vifs vifs);
    ib_test_idle           t_idle;
    ib_test_prog           t_prog;
    ib_test_rand           t_rand;
    ib_test_reset_traffic  t_reset;
    ib_test_dma_tput       t_dma_tput;
    ib_test_dma_wait       t_dma_wait;
    ib_test_dma_hold       t_dma_hold;
    ib_test_axi_load       t_axi_load;
    ib_test_branch_perf    t_branch;
    // Fetch: return-stack state from reset, trace throughput.
    ib_test_ras_reset      t_ras_reset;
    ib_test_trace_tput     t_trace_tput;
    ib_test_ftl_ipc        t_ftl;
    ib_test_pipe_perf      t_pipe;
    ib_test_periph_timeout t_ptmo;
    ib_test_lr_sc_dma      t_lrsc;
    // atomic_irq, tcm_edge, irq_dc_lat, irq_fencei, irq_dc_xlat
    ib_test_atomic_irq     t_atomic_irq;
    ib_test_tcm_edge       t_tcm_edge;
    ib_test_irq_dc_lat     t_irq_dc_lat;
    ib_test_irq_dc_xlat    t_irq_dc_xlat;
    ib_test_irq_dc_load    t_irq_dc_load;
    ib_test_irq_fencei     t_irq_fencei;
    ib_test_irq_dc_fencei  t_irq_dc_fencei;
    ib_test_irq_amo_evict  t_irq_amo_evict;
    ib_test_irq_amo_nc     t_irq_amo_nc;
    // Forward progress and order probes: a handler that flushes the AMO's line, handlers that
    // dirty many lines or the CBO's line, abstract writes followed by reads and a resume.
    ib_test_irq_amo_flush  t_irq_amo_flush;
    ib_test_irq_walk_wide  t_irq_walk_wide;
    ib_test_irq_cbo_dirty  t_irq_cbo_dirty;
    ib_test_irq_amo_ncst   t_irq_amo_ncst;
    ib_test_dbg_absord     t_dbg_absord;
    ib_test_dbg_absdone    t_dbg_absdone;
    ib_test_amo_rl_order   t_amo_rl_order;
    ib_test_axi_excl       t_axi_excl;
    ib_test_axi_excl_race  t_axi_excl_race;
    ib_test_axi_excl_sc    t_axi_excl_sc;
    ib_test_axi_excl_mem   t_axi_excl_mem;
    ib_test_axi_excl_err   t_axi_excl_err;
    ib_test_pma            t_pma;
    ib_test_dc_rand        t_dc_rand;
    ib_test_dc_lsu         t_dc_lsu;
    ib_test_dc_lsu_irq     t_dc_lsu_irq;
    ib_test_dc_maint       t_dc_maint;
    ib_test_dc_evict       t_dc_evict;
    ib_test_dc_resv        t_dc_resv;
    ib_test_dc_perf        t_dc_perf;
    ib_test_dc_ftl_ipc     t_dc_ftl;
    ib_test_dc_err         t_dc_err;
    ib_test_dc_reset       t_dc_reset;
    ib_test_dc_envcfg      t_dc_envcfg;
    ib_test_dc_ecc         t_dc_ecc;
    ib_test_dc_wbb         t_dc_wbb;
    ib_test_dc_fill        t_dc_fill;
    ib_test_dc_ecc_ops     t_dc_ecc_ops;
    ib_test_dc_err_resp    t_dc_err_resp;
    ib_test_dc_clean_dma   t_dc_clean_dma;
    ib_test_dc_fence_wr    t_dc_fence_wr;
    ib_test_dc_fence_local t_dc_fence_local;
    ib_test_dc_wb_stream   t_dc_wb_stream;
    ib_test_irq_lat        t_irq_lat;
    ib_test_rand_sys       t_rand_sys;
    ib_test_ecc            t_ecc;
    ib_test_scrub          t_scrub;
    ib_test_irq_rand       t_irq_rand;
    ib_test_irq_cost       t_irq_cost;
    ib_test_fault_periph   t_fperiph;
    ib_test_fault_log      t_flog;
    ib_test_fault_rwdt     t_frwdt;
    ib_test_fault_wdt      t_fwdt;
    ib_test_fault_tcm      t_ftcm;
    ib_test_fault_multi    t_fmulti;
    ib_test_scrub_starve   t_sstarve;
    ib_test_fault_axi_d    t_faxid;
    ib_test_fault_axi_i    t_faxii;
    ib_test_fault_inject   t_finj;
    ib_test_fault_inj_dc   t_finjdc;
    ib_test_fault_rwdt_wfi t_frwdtw;
    ib_test_ic_maint       t_ic_maint;
    ib_test_ic_evict       t_ic_evict;
    ib_test_ic_uncached    t_ic_unc;
    ib_test_ic_spec        t_ic_spec;
    ib_test_ic_err         t_ic_err;
    ib_test_ic_timeout     t_ic_tmo;
    ib_test_ic_lat         t_ic_lat;
    ib_test_ic_half        t_ic_half;
    ib_test_ic_reset       t_ic_reset;
    ib_test_ic_parity      t_ic_par;
    ib_test_ic_rand        t_ic_rand;
    ib_test_ic_stale       t_ic_stale;
    ib_test_ic_mlp         t_ic_mlp;
    ib_test_dbg_trig_halt  t_dbg_trig_halt;
    ib_test_dbg_regs       t_dbg_regs;
    ib_test_dbg_halt       t_dbg_halt;
    ib_test_dbg_step       t_dbg_step;
    ib_test_dbg_ebreak     t_dbg_ebreak;
    ib_test_dbg_regacc     t_dbg_regacc;
    ib_test_dbg_memacc     t_dbg_memacc;
    ib_test_dbg_trigger    t_dbg_trigger;
    ib_test_dbg_rand       t_dbg_rand;
    ib_test_dbg_run        t_dbg_run;
    ib_test_dbg_timeout    t_dbg_timeout;
    ib_test_dbg_abs_lat    t_dbg_abs_lat;
    ib_test_ls_inject      t_ls_inject;
    ib_test_ls_split       t_ls_split;
    ib_test_ls_pair        t_ls_pair;  // split-mode pairs (ls_split_*)
    ib_test_trace_prog     t_tr_prog;
    ib_test_trace_rand     t_tr_rand;
    ib_test_trace_dbg      t_tr_dbg;
    ib_test_trace_filter   t_tr_filter;
    ib_test_trace_ovf      t_tr_ovf;
    ib_test_trace_local    t_tr_local;
    ib_test_trace_irq      t_tr_irq;
    ib_test_trace_ctrl     t_tr_ctrl;
    ib_test_trace_ftl_ipc  t_tr_ftl;
    ib_test_fp_rand        t_fp_rand;
    ib_test_fp_irq         t_fp_irq;
    ib_test_fp_tput        t_fp_tput;
    ib_test_dbg_fpreg      t_dbg_fpreg;
    case (name)
      "idle": begin
        t_idle = new(vifs);
        return t_idle;
      end
      "prog": begin
        t_prog = new(vifs);
        return t_prog;
      end
      "rand": begin
        t_rand = new(vifs);
        return t_rand;
      end
      "reset_traffic": begin
        t_reset = new(vifs);
        return t_reset;
      end
      "dma_tput": begin
        t_dma_tput = new(vifs);
        return t_dma_tput;
      end
      "dma_wait": begin
        t_dma_wait = new(vifs);
        return t_dma_wait;
      end
      "dma_hold": begin
        t_dma_hold = new(vifs);
        return t_dma_hold;
      end
      "axi_load": begin
        t_axi_load = new(vifs);
        return t_axi_load;
      end
      "branch_perf": begin
        t_branch = new(vifs);
        return t_branch;
      end
      // Fetch: return-stack state from reset, trace throughput.
      "ras_reset", "ras_reset_s2", "ras_reset_s3", "ras_reset_s4": begin
        t_ras_reset = new(name, vifs);
        return t_ras_reset;
      end
      "trace_tput": begin
        t_trace_tput = new(vifs);
        return t_trace_tput;
      end
      "ftl_ipc": begin
        t_ftl = new(vifs);
        return t_ftl;
      end
      "pipe_perf": begin
        t_pipe = new(vifs);
        return t_pipe;
      end
      "periph_timeout": begin
        t_ptmo = new(vifs);
        return t_ptmo;
      end
      // atomic_irq, tcm_edge, irq_dc_lat, irq_fencei, irq_dc_xlat
      "atomic_irq": begin
        t_atomic_irq = new(vifs);
        return t_atomic_irq;
      end
      "tcm_edge": begin
        t_tcm_edge = new(vifs);
        return t_tcm_edge;
      end
      "irq_dc_lat": begin
        t_irq_dc_lat = new(vifs);
        return t_irq_dc_lat;
      end
      "irq_dc_xlat": begin
        t_irq_dc_xlat = new(vifs);
        return t_irq_dc_xlat;
      end
      "irq_dc_load": begin
        t_irq_dc_load = new(vifs);
        return t_irq_dc_load;
      end
      "irq_fencei": begin
        t_irq_fencei = new(vifs);
        return t_irq_fencei;
      end
      "irq_dc_fencei": begin
        t_irq_dc_fencei = new(vifs);
        return t_irq_dc_fencei;
      end
      "irq_amo_evict": begin
        t_irq_amo_evict = new(vifs);
        return t_irq_amo_evict;
      end
      "irq_amo_nc": begin
        t_irq_amo_nc = new(vifs);
        return t_irq_amo_nc;
      end
      "irq_amo_flush": begin
        t_irq_amo_flush = new(vifs);
        return t_irq_amo_flush;
      end
      "irq_walk_wide": begin
        t_irq_walk_wide = new(vifs);
        return t_irq_walk_wide;
      end
      "irq_cbo_dirty": begin
        t_irq_cbo_dirty = new(vifs);
        return t_irq_cbo_dirty;
      end
      "irq_amo_ncst": begin
        t_irq_amo_ncst = new(vifs);
        return t_irq_amo_ncst;
      end
      "dbg_absord": begin
        t_dbg_absord = new(vifs);
        return t_dbg_absord;
      end
      "dbg_absdone": begin
        t_dbg_absdone = new(vifs);
        return t_dbg_absdone;
      end
      "lr_sc_dma_sweep": begin
        ib_test_lr_sc_dma_sweep t = new(vifs);
        return t;
      end
      "amo_rl_order": begin
        t_amo_rl_order = new(vifs);
        return t_amo_rl_order;
      end
      "lr_sc_dma": begin
        t_lrsc = new(vifs);
        return t_lrsc;
      end
      "axi_excl": begin
        t_axi_excl = new(vifs);
        return t_axi_excl;
      end
      "axi_excl_race": begin
        t_axi_excl_race = new(vifs);
        return t_axi_excl_race;
      end
      "axi_excl_sc": begin
        t_axi_excl_sc = new(vifs);
        return t_axi_excl_sc;
      end
      "axi_excl_mem": begin
        t_axi_excl_mem = new(vifs);
        return t_axi_excl_mem;
      end
      "axi_excl_err": begin
        t_axi_excl_err = new(vifs);
        return t_axi_excl_err;
      end
      "pma": begin
        t_pma = new(vifs);
        return t_pma;
      end
      "dc_rand": begin
        t_dc_rand = new(vifs);
        return t_dc_rand;
      end
      "dc_lsu": begin
        t_dc_lsu = new(vifs);
        return t_dc_lsu;
      end
      "dc_lsu_irq": begin
        t_dc_lsu_irq = new(vifs);
        return t_dc_lsu_irq;
      end
      "dc_clean_dma": begin
        t_dc_clean_dma = new(vifs);
        return t_dc_clean_dma;
      end
      "dc_fence_wr": begin
        t_dc_fence_wr = new(vifs);
        return t_dc_fence_wr;
      end
      "dc_fence_local": begin
        t_dc_fence_local = new(vifs);
        return t_dc_fence_local;
      end
      "dc_wb_stream": begin
        t_dc_wb_stream = new(vifs);
        return t_dc_wb_stream;
      end
      "dc_wb_stream_b20": begin
        t_dc_wb_stream = new(vifs, 20);
        return t_dc_wb_stream;
      end
      "dc_maint": begin
        t_dc_maint = new(vifs);
        return t_dc_maint;
      end
      "dc_evict": begin
        t_dc_evict = new(vifs);
        return t_dc_evict;
      end
      "dc_resv": begin
        t_dc_resv = new(vifs);
        return t_dc_resv;
      end
      "dc_perf": begin
        t_dc_perf = new(vifs);
        return t_dc_perf;
      end
      "dc_ftl_ipc": begin
        t_dc_ftl = new(vifs);
        return t_dc_ftl;
      end
      "dc_err": begin
        t_dc_err = new(vifs);
        return t_dc_err;
      end
      "dc_reset": begin
        t_dc_reset = new(vifs);
        return t_dc_reset;
      end
      "dc_envcfg": begin
        t_dc_envcfg = new(vifs);
        return t_dc_envcfg;
      end
      "dc_ecc": begin
        t_dc_ecc = new(vifs);
        return t_dc_ecc;
      end
      "dc_wbb": begin
        t_dc_wbb = new(vifs);
        return t_dc_wbb;
      end
      "dc_fill": begin
        t_dc_fill = new(vifs);
        return t_dc_fill;
      end
      "dc_ecc_ops": begin
        t_dc_ecc_ops = new(vifs);
        return t_dc_ecc_ops;
      end
      "dc_err_resp": begin
        t_dc_err_resp = new(vifs);
        return t_dc_err_resp;
      end
      "irq_lat": begin
        t_irq_lat = new(vifs);
        return t_irq_lat;
      end
      "rand_sys": begin
        t_rand_sys = new(vifs);
        return t_rand_sys;
      end
      "rand_pmp": begin
        t_rand_sys = new(vifs, 1'b1);
        return t_rand_sys;
      end
      "ecc": begin
        t_ecc = new(vifs);
        return t_ecc;
      end
      "scrub": begin
        t_scrub = new(vifs);
        return t_scrub;
      end
      "irq_rand": begin
        t_irq_rand = new(vifs);
        return t_irq_rand;
      end
      "irq_cost": begin
        t_irq_cost = new(vifs);
        return t_irq_cost;
      end
      "fault_periph": begin
        t_fperiph = new(vifs);
        return t_fperiph;
      end
      "fault_log": begin
        t_flog = new(vifs);
        return t_flog;
      end
      "fault_rwdt": begin
        t_frwdt = new(vifs);
        return t_frwdt;
      end
      "fault_wdt": begin
        t_fwdt = new(vifs);
        return t_fwdt;
      end
      "fault_tcm": begin
        t_ftcm = new(vifs);
        return t_ftcm;
      end
      "fault_multi": begin
        t_fmulti = new(vifs);
        return t_fmulti;
      end
      "scrub_starve": begin
        t_sstarve = new(vifs);
        return t_sstarve;
      end
      "fault_axi_d": begin
        t_faxid = new(vifs);
        return t_faxid;
      end
      "fault_axi_i": begin
        t_faxii = new(vifs);
        return t_faxii;
      end
      "fault_inject": begin
        t_finj = new(vifs);
        return t_finj;
      end
      "fault_inj_dc": begin
        t_finjdc = new(vifs);
        return t_finjdc;
      end
      "fault_rwdt_wfi": begin
        t_frwdtw = new(vifs);
        return t_frwdtw;
      end
      "ic_maint": begin
        t_ic_maint = new(vifs);
        return t_ic_maint;
      end
      "ic_evict": begin
        t_ic_evict = new(vifs);
        return t_ic_evict;
      end
      "ic_uncached": begin
        t_ic_unc = new(vifs);
        return t_ic_unc;
      end
      "ic_spec": begin
        t_ic_spec = new(vifs);
        return t_ic_spec;
      end
      "ic_err": begin
        t_ic_err = new(vifs);
        return t_ic_err;
      end
      "ic_timeout": begin
        t_ic_tmo = new(vifs);
        return t_ic_tmo;
      end
      "ic_lat": begin
        t_ic_lat = new(vifs);
        return t_ic_lat;
      end
      "ic_half": begin
        t_ic_half = new(vifs);
        return t_ic_half;
      end
      "ic_reset": begin
        t_ic_reset = new(vifs);
        return t_ic_reset;
      end
      "ic_parity": begin
        t_ic_par = new(vifs);
        return t_ic_par;
      end
      "ic_rand": begin
        t_ic_rand = new(vifs);
        return t_ic_rand;
      end
      "ic_stale": begin
        t_ic_stale = new(vifs);
        return t_ic_stale;
      end
      "ic_mlp": begin
        t_ic_mlp = new(vifs);
        return t_ic_mlp;
      end
      "dbg_trig_halt": begin
        t_dbg_trig_halt = new(vifs);
        return t_dbg_trig_halt;
      end
      "dbg_regs": begin
        t_dbg_regs = new(vifs);
        return t_dbg_regs;
      end
      "dbg_halt": begin
        t_dbg_halt = new(vifs);
        return t_dbg_halt;
      end
      "dbg_step": begin
        t_dbg_step = new(vifs);
        return t_dbg_step;
      end
      "dbg_ebreak": begin
        t_dbg_ebreak = new(vifs);
        return t_dbg_ebreak;
      end
      "dbg_regacc": begin
        t_dbg_regacc = new(vifs);
        return t_dbg_regacc;
      end
      "dbg_memacc": begin
        t_dbg_memacc = new(vifs);
        return t_dbg_memacc;
      end
      "dbg_trigger": begin
        t_dbg_trigger = new(vifs);
        return t_dbg_trigger;
      end
      "dbg_rand": begin
        t_dbg_rand = new(vifs);
        return t_dbg_rand;
      end
      // Other clock ratios: core 200 MHz against the debug clock's 100 MHz; a debug clock of
      // 500 MHz, faster than the core's 425 MHz.
      "dbg_rand_c200": begin
        t_dbg_rand = new(vifs, "dbg_rand_c200", 5000, 0);
        return t_dbg_rand;
      end
      "dbg_rand_dfast": begin
        t_dbg_rand = new(vifs, "dbg_rand_dfast", 0, 2000);
        return t_dbg_rand;
      end
      "dbg_rand_trig": begin
        t_dbg_rand = new(vifs, "dbg_rand_trig", 0, 0, 1'b1);
        return t_dbg_rand;
      end
      "dbg_run": begin
        t_dbg_run = new(vifs);
        return t_dbg_run;
      end
      "dbg_timeout": begin
        t_dbg_timeout = new(vifs);
        return t_dbg_timeout;
      end
      // The APB timeout and accesses in core resets at the clock ratios of dbg_rand_c200 and
      // dbg_rand_dfast.
      "dbg_timeout_c200": begin
        t_dbg_timeout = new(vifs, "dbg_timeout_c200", 5000, 0);
        return t_dbg_timeout;
      end
      "dbg_timeout_dfast": begin
        t_dbg_timeout = new(vifs, "dbg_timeout_dfast", 0, 2000);
        return t_dbg_timeout;
      end
      "dbg_abs_lat": begin
        t_dbg_abs_lat = new(vifs);
        return t_dbg_abs_lat;
      end
      "ls_inject": begin
        t_ls_inject = new(vifs);
        return t_ls_inject;
      end
      "ls_split": begin
        t_ls_split = new(vifs);
        return t_ls_split;
      end
      "ls_split_prog", "ls_split_prog_x", "ls_split_rand", "ls_split_irq", "ls_split_dma",
          "ls_split_dc", "ls_split_reset0", "ls_split_reset1": begin
        t_ls_pair = new(name, vifs);
        return t_ls_pair;
      end
      "trace_prog": begin
        t_tr_prog = new(vifs);
        return t_tr_prog;
      end
      "trace_rand": begin
        t_tr_rand = new(vifs);
        return t_tr_rand;
      end
      "trace_dbg": begin
        t_tr_dbg = new(vifs);
        return t_tr_dbg;
      end
      "trace_filter": begin
        t_tr_filter = new(vifs);
        return t_tr_filter;
      end
      "trace_ovf": begin
        t_tr_ovf = new(vifs);
        return t_tr_ovf;
      end
      "trace_local": begin
        t_tr_local = new(vifs);
        return t_tr_local;
      end
      "trace_irq": begin
        t_tr_irq = new(vifs);
        return t_tr_irq;
      end
      "trace_ctrl": begin
        t_tr_ctrl = new(vifs);
        return t_tr_ctrl;
      end
      "trace_ftl_ipc": begin
        t_tr_ftl = new(vifs);
        return t_tr_ftl;
      end
      "fp_rand": begin
        t_fp_rand = new(vifs);
        return t_fp_rand;
      end
      "fp_irq": begin
        t_fp_irq = new(vifs);
        return t_fp_irq;
      end
      "fp_tput": begin
        t_fp_tput = new(vifs);
        return t_fp_tput;
      end
      "dbg_fpreg": begin
        t_dbg_fpreg = new(vifs);
        return t_dbg_fpreg;
      end
      default: return null;
    endcase
  endfunction

endclass : ib_test_select
