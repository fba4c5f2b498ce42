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
    ib_test_axi_load       t_axi_load;
    ib_test_branch_perf    t_branch;
    ib_test_ftl_ipc        t_ftl;
    ib_test_pipe_perf      t_pipe;
    ib_test_periph_timeout t_ptmo;
    ib_test_lr_sc_dma      t_lrsc;
    ib_test_dc_rand        t_dc_rand;
    ib_test_dc_maint       t_dc_maint;
    ib_test_dc_evict       t_dc_evict;
    ib_test_dc_resv        t_dc_resv;
    ib_test_dc_perf        t_dc_perf;
    ib_test_dc_ftl_ipc     t_dc_ftl;
    ib_test_dc_err         t_dc_err;
    ib_test_dc_reset       t_dc_reset;
    ib_test_dc_envcfg      t_dc_envcfg;
    ib_test_dc_ecc         t_dc_ecc;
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
      "axi_load": begin
        t_axi_load = new(vifs);
        return t_axi_load;
      end
      "branch_perf": begin
        t_branch = new(vifs);
        return t_branch;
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
      "lr_sc_dma": begin
        t_lrsc = new(vifs);
        return t_lrsc;
      end
      "dc_rand": begin
        t_dc_rand = new(vifs);
        return t_dc_rand;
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
      default: return null;
    endcase
  endfunction

endclass : ib_test_select
