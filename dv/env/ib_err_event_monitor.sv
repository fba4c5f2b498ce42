// ib_err_event_monitor: records the error events of the I-cache (parity) and of the AXI
// instruction master (bus error, timeout) from their event ports (ib_probe_if), with the cycle
// of each, and prints each. Each source has one port per detector, each giving one event per
// cycle with its valid; the monitor sleeps while no valid is high.
class ib_err_event_monitor;

  virtual ib_probe_if vif;
  ib_pkg::ib_err_event_t ic_events[$];
  longint unsigned ic_cycles[$];
  ib_pkg::ib_err_event_t im_events[$];
  longint unsigned im_cycles[$];

  function new(virtual ib_probe_if vif);
    this.vif = vif;
  endfunction

  static function string sprint(ib_pkg::ib_err_event_t e);
    return $sformatf(
        "%s %s %s %s addr %h syndrome %b",
        e.src.name(),
        e.kind.name(),
        e.cls.name(),
        e.requester.name(),
        e.addr,
        e.syndrome
    );
  endfunction

  local task watch_ic();
    forever begin
      wait (vif.ic_err_valid != '0 && vif.rst_n === 1'b1);
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1) begin
        for (int unsigned p = 0; p < ib_pkg::IbErrIcDets; p++) begin
          if (vif.ic_err_valid[p] === 1'b1) begin
            ic_events.push_back(vif.ic_err[p]);
            ic_cycles.push_back(vif.cycle);
            $display("[%0d] I-cache error event: %s", vif.cycle, sprint(vif.ic_err[p]));
          end
        end
      end
    end
  endtask

  local task watch_im();
    forever begin
      wait (vif.im_err_valid != '0 && vif.rst_n === 1'b1);
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1) begin
        for (int unsigned p = 0; p < ib_pkg::IbErrAxiIDets; p++) begin
          if (vif.im_err_valid[p] === 1'b1) begin
            im_events.push_back(vif.im_err[p]);
            im_cycles.push_back(vif.cycle);
            $display("[%0d] instruction-master error event: %s", vif.cycle, sprint(vif.im_err[p]));
          end
        end
      end
    end
  endtask

  task run();
    fork
      watch_ic();
      watch_im();
    join_none
  endtask

endclass : ib_err_event_monitor
