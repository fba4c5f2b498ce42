// ib_dtcm_wait_monitor: wait of every core request on its DTCM data port (valid/gnt inside
// ib_top): cycles from the first cycle of valid to the grant. max_wait is the largest wait seen
// since clear(); the architecture bounds it at four cycles.
class ib_dtcm_wait_monitor;

  virtual ib_probe_if vif;
  longint unsigned    n_req;
  int unsigned        max_wait;
  longint unsigned    total_wait;
  int unsigned        hist       [9];  // waits 0..7, and 8 or more

  local int unsigned  cur;

  function new(virtual ib_probe_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    n_req      = 0;
    max_wait   = 0;
    total_wait = 0;
    cur        = 0;
    foreach (hist[i]) hist[i] = 0;
  endfunction

  task run();
    forever begin
      if (cur == 0 && vif.dtcm_valid !== 1'b1) @(vif.dtcm_valid);
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        cur = 0;
        continue;
      end
      if (vif.dtcm_valid === 1'b1) begin
        if (vif.dtcm_gnt === 1'b1) begin
          n_req++;
          total_wait += cur;
          if (cur > max_wait) max_wait = cur;
          hist[(cur>8)?8 : cur]++;
          cur = 0;
        end else begin
          cur++;
        end
      end else begin
        cur = 0;
      end
    end
  endtask

endclass : ib_dtcm_wait_monitor
