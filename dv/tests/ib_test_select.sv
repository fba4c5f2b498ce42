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
    ib_test_irq_lat        t_irq_lat;
    ib_test_rand_sys       t_rand_sys;
    ib_test_ecc            t_ecc;
    ib_test_scrub          t_scrub;
    ib_test_dbg_regs       t_dbg_regs;
    ib_test_dbg_halt       t_dbg_halt;
    ib_test_dbg_step       t_dbg_step;
    ib_test_dbg_ebreak     t_dbg_ebreak;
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
      default: return null;
    endcase
  endfunction

endclass : ib_test_select
