// ib_fault_checker: runs the fault-collector model (ib_fault_ref) beside ib_top in every test and
// checks the collector against it. Each core clock edge it passes the model the event pulses at
// the collector's event port (every source, after the two watchdogs are merged in: the log's
// input, as the specification allows a test to observe), the page access of the cycle, the NMI
// acknowledge and the injection done pulses. Checked: every read of the page (data under the
// model's mask, and the error answer: every record a program reads from LOG_INFO, LOG_ADDR and
// LOG_TIME, the counters, STATUS with OVERFLOW and LOG_COUNT, the causes), the error answer of
// every write, and each cycle nmi_o, fault_o, safe_state_o and reset_req_o against the causes and
// sticky bits (the model's value of the cycle or of the cycle before). Timeout to NMI: from the
// request cycle of a peripheral access whose timeout event the collector received (the
// transaction's last progress) to the cycle in which the retirement port shows the NMI; the worst
// excess over the programmed limit is kept and must not pass 16 (measured when mnstatus.NMIE
// was set). check_periph_events() compares the peripheral timeout events with the timeouts the
// bus monitor saw: a response in the cycle the counter expires is a normal one, with no event.
class ib_fault_checker;

  virtual ib_fault_if fvif;
  virtual ib_probe_if probe;
  virtual ib_periph_if periph;
  ib_pkg::ib_cfg_t cfg;
  ib_fault_ref model;
  bit failed;
  string fail_msg;
  longint unsigned n_reads;
  longint unsigned n_writes;
  longint unsigned n_log_reads;
  longint unsigned n_periph_tmo_events;
  // Timeout to NMI
  int unsigned n_tmo_nmi;
  int worst_tmo_excess = -1000;  // cycles past the limit, worst case
  int unsigned tmo_bound = 16;
  bit verbose;  // print every page access (+FAULT_VERBOSE)

  local longint unsigned last_req;  // cycle of the last peripheral request
  local bit tmo_wait;
  local longint unsigned tmo_p;
  local int unsigned tmo_l;
  local bit prev_nmi;
  local bit prev_fault;
  local bit prev_safe;
  local bit prev_reset;

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(virtual ib_fault_if fvif, virtual ib_probe_if probe, virtual ib_periph_if periph,
               ib_pkg::ib_cfg_t cfg);
    this.fvif   = fvif;
    this.probe  = probe;
    this.periph = periph;
    this.cfg    = cfg;
    model       = new(cfg);
    verbose     = $test$plusargs("FAULT_VERBOSE");
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
      $display("[%0d] fault checker: %s", probe.cycle, msg);
    end
  endfunction

  local function void check_out(string name, logic dut, bit now, bit earlier);
    if (dut !== now && dut !== earlier) begin
      fail($sformatf("%s is %b, the model has %b (and %b the cycle before)", name, dut, now, earlier
           ));
    end
  endfunction

  function void check_periph_events(ib_periph_pkg::ib_periph_monitor mon);
    if (n_periph_tmo_events != mon.n_timeouts) begin
      fail($sformatf(
           "%0d peripheral timeout events at the collector, the bus monitor saw %0d timeouts",
           n_periph_tmo_events,
           mon.n_timeouts
           ));
    end
  endfunction

  task run();
    ib_fault_ref::rec_t in_cycle[$];
    forever begin
      ib_pkg::ib_err_event_t       ev        [ib_fault_ref::Srcs];
      bit                          wr = 1'b0;
      int unsigned                 off = 0;
      bit                    [4:0] done;
      @(posedge probe.clk);
      if (fvif.core_rst_n !== 1'b1) begin
        model.reset();
        tmo_wait   = 1'b0;
        prev_nmi   = 1'b0;
        prev_fault = 1'b0;
        prev_safe  = 1'b0;
        prev_reset = 1'b0;
        continue;
      end
      // Outputs of the cycle that ends at this edge, against the model's state of that cycle
      check_out("nmi_o", fvif.nmi, |model.nmi_cause, prev_nmi);
      check_out("fault_o", fvif.fault, |model.fault_cause, prev_fault);
      check_out("safe_state_o", fvif.safe_state, model.safe, prev_safe);
      check_out("reset_req_o", fvif.reset_req, model.reset_req, prev_reset);
      prev_nmi   = |model.nmi_cause;
      prev_fault = |model.fault_cause;
      prev_safe  = model.safe;
      prev_reset = model.reset_req;
      // Page access
      if (fvif.reg_valid === 1'b1) begin
        off = fvif.reg_req.offset;
        if (!fvif.reg_req.we) begin
          bit        err;
          bit [31:0] mask;
          bit [31:0] exp = model.read(off, err, mask);
          n_reads++;
          if (verbose) begin
            $display("[%0d] fault page read %03h: %h err %b (model %h err %b)", probe.cycle, off,
                     fvif.reg_rsp.rdata, fvif.reg_rsp.err, exp, err);
          end
          if (off inside {ib_fault_ref::OffLogInfo, ib_fault_ref::OffLogAddr,
                          ib_fault_ref::OffLogTime}) begin
            n_log_reads++;
          end
          if (fvif.reg_rsp.err !== err) begin
            fail($sformatf(
                 "fault page read at %03h: error %b, the model expects %b",
                 off,
                 fvif.reg_rsp.err,
                 err
                 ));
          end else if (!err && ((fvif.reg_rsp.rdata ^ exp) & mask) != 0) begin
            fail($sformatf(
                 "fault page read at %03h: %h, the model expects %h (mask %h)",
                 off,
                 fvif.reg_rsp.rdata,
                 exp,
                 mask
                 ));
          end
        end else begin
          bit err = model.write_err(off);
          n_writes++;
          if (fvif.reg_rsp.err !== err) begin
            fail($sformatf(
                 "fault page write at %03h: error %b, the model expects %b",
                 off,
                 fvif.reg_rsp.err,
                 err
                 ));
          end
          wr = !err && fvif.reg_req.be != 0;
        end
      end
      foreach (ev[i]) ev[i] = fvif.ev[i];
      if (verbose && fvif.ev_valid != 0) begin
        $display("[%0d] fault events: valid %b", probe.cycle, fvif.ev_valid);
      end
      done = {
        fvif.inject_ack.dc_tag_done,
        fvif.inject_ack.ic_tag_done,
        fvif.inject_ack.dc_done,
        fvif.inject_ack.dtcm_done,
        fvif.inject_ack.itcm_done
      };
      // Timeout to NMI: a peripheral timeout event (pulsed in the cycle before this edge)
      if (fvif.ev_valid[ib_fault_pkg::FltPortPeriph] === 1'b1) begin
        n_periph_tmo_events++;
        if (!tmo_wait && model.act[4][0] && ib_ref_csr_peek_at(ref_inst, 32'h744) & 32'h8) begin
          tmo_wait = 1'b1;
          tmo_p    = last_req;
          tmo_l    = model.periph_tmo;
        end
      end
      if (periph.req === 1'b1) last_req = probe.cycle - 1;
      if (tmo_wait && probe.retire[0].kind == ib_pkg::RET_INTR && probe.retire[0].nmi) begin
        int lat = int'(probe.cycle - 1 - tmo_p);
        int excess = lat - int'(tmo_l);
        n_tmo_nmi++;
        if (excess > worst_tmo_excess) worst_tmo_excess = excess;
        if (excess > int'(tmo_bound)) begin
          fail($sformatf(
               "peripheral timeout to NMI: %0d cycles from the request (cycle %0d), limit %0d + %0d",
               lat,
               tmo_p,
               tmo_l,
               tmo_bound
               ));
        end
        tmo_wait = 1'b0;
      end
      model.step(fvif.ev_valid, ev, wr, off, fvif.reg_req.be, fvif.reg_req.wdata,
                 fvif.nmi_ack === 1'b1, done, in_cycle);
    end
  endtask

  function string report();
    return $sformatf(
        "fault collector: %0d events, %0d logged, %0d dropped, %0d popped; %0d page reads (%0d log) and %0d writes checked; timeout to NMI: %0d measured%s",
        model.n_events,
        model.n_logged,
        model.n_dropped,
        model.n_popped,
        n_reads,
        n_log_reads,
        n_writes,
        n_tmo_nmi,
        n_tmo_nmi == 0 ? "" : $sformatf(
            ", worst %0d cycles past the limit (bound %0d)", worst_tmo_excess, tmo_bound
        )
    );
  endfunction

endclass : ib_fault_checker
