// ib_periph_driver: register-file slave on the peripheral port of ib_top. A request (one cycle of
// req) reads or writes (with byte enables) register addr[9:2]; the response (one cycle of rvalid
// with read data and error) follows after the configured latency (a request is served at once:
// a response withheld past ib_top's timeout still comes, late). Writes in error leave the
// register unchanged. Registers start with random values.
class ib_periph_driver;

  virtual ib_periph_if          vif;
  ib_periph_cfg                 cfg;
  string                        name;
  bit                    [31:0] regs                                                  [];

  local bit                     busy;
  local bit                     rvalid_q;  // rvalid driven high for the current cycle
  local longint unsigned        rsp_at;
  local bit              [31:0] rsp_data;
  local bit                     rsp_err;
  local longint unsigned        cycle;

  function new(string name, virtual ib_periph_if vif, ib_periph_cfg cfg);
    this.name = name;
    this.vif  = vif;
    this.cfg  = cfg;
  endfunction

  local function int unsigned urange(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function void init_regs();
    regs = new[cfg.num_regs];
    foreach (regs[i]) regs[i] = $urandom;
  endfunction

  function int unsigned reg_index(bit [31:0] addr);
    return (addr >> 2) % cfg.num_regs;
  endfunction

  task drive_idle();
    vif.rvalid <= 1'b0;
    vif.rdata  <= '0;
    vif.err    <= 1'b0;
  endtask

  task run();
    if (regs.size() == 0) init_regs();
    drive_idle();
    forever begin
      // No access outstanding, no response being driven and no request: sleep until a request
      // or the reset changes.
      if (!busy && !rvalid_q && vif.req !== 1'b1 && vif.rst_n === 1'b1) begin
        @(vif.req or vif.rst_n);
      end
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        busy     = 1'b0;
        rvalid_q = 1'b0;
        drive_idle();
        continue;
      end
      vif.rvalid <= 1'b0;
      rvalid_q = 1'b0;
      if (vif.req === 1'b1) begin
        int unsigned idx = reg_index(vif.addr);
        bit in_err_win = (vif.addr >= cfg.err_base) && (vif.addr - cfg.err_base < cfg.err_size);
        if (busy) $error("%s: request while the previous one is outstanding", name);
        busy     = 1'b1;
        rsp_err  = in_err_win || (($urandom % 100) < cfg.err_pct);
        rsp_data = vif.we ? 32'h0 : regs[idx];
        if (rsp_err && !vif.we) rsp_data = $urandom;
        if (vif.we && !rsp_err) begin
          for (int b = 0; b < 4; b++) begin
            if (vif.be[b]) regs[idx][8*b+:8] = vif.wdata[8*b+:8];
          end
        end
        if (cfg.lat_q.size() != 0) rsp_at = cycle + cfg.lat_q.pop_front();
        else if (($urandom % 100) < cfg.late_pct)
          rsp_at = cycle + urange(cfg.late_min, cfg.late_max);
        else rsp_at = cycle + urange(cfg.lat_min, cfg.lat_max);
      end
      if (busy && cycle + 1 >= rsp_at) begin
        // Respond in the next cycle (outputs change after this edge).
        busy     = 1'b0;
        rvalid_q = 1'b1;
        vif.rvalid <= 1'b1;
        vif.rdata  <= rsp_data;
        vif.err    <= rsp_err;
      end
    end
  endtask

endclass : ib_periph_driver
