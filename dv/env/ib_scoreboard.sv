// ib_scoreboard: checks every retired instruction of both slots against the reference model.
// Each core cycle: the DMA write monitor applies the TCM writes of the AXI slave port to the
// model; when fetch is first enabled after a reset, the model is reset to the boot address; the
// interrupt inputs the core sees go to the model (ib_ref_set_irq); then slot 0 and slot 1
// records with a kind other than RET_NONE are passed to ib_ref_check. Device loads take their
// data from the bus monitors (peripheral port; AXI data master for the AXI device region), never
// from the core, and the testbench checks that the bus access matches the record (address,
// lanes, write data) and that a bus error, or a response timeout, gives a precise access fault
// (also for fetches over the AXI instruction master);
// while the peripheral port is quarantined after a timeout, a device access fault needs no bus
// cycle. The first mismatch fails the test with the model's message and stops checking. It also
// checks the pairing rules on every pair retired together, watches stores to the tohost word
// (program end), keeps the words stored to the result area, writes an optional retirement trace
// and feeds coverage.
// FP ops with an FP destination retire with fp_late: the model's expected completion record
// (register, value, flags) is queued under the record's fp_tag, and each ib_fp_done_t record of
// the core (checked in the cycle's order after that cycle's retirement records) must match one
// queued record of its tag (the oldest that matches when a tag is shared after a flush). A
// completion record without an owner, a mismatch, an owed record older than FpDoneMaxAge cycles
// and, at the end of the test (drain_fp), an owed record left over fail the test.
class ib_scoreboard;

  virtual ib_probe_if vif;
  ib_pkg::ib_cfg_t cfg;
  ib_periph_pkg::ib_periph_monitor periph_mon;
  ib_local_monitor local_mon;  // core-local block accesses (device data, error answers)
  // Word addresses at which a test planted an uncorrectable error: an access fault there is
  // the expected answer of the memory.
  bit [31:0] ecc_fault_words[$];
  ib_axi_pkg::ib_axi_monitor axi_d_mon;
  ib_coverage cov;
  ib_fp_cov fp_cov;  // FP cover points (null without the FP unit)
  ib_dma_write_monitor dma_wr;  // applies DMA writes to the model, sampled before the checks
  ib_dc_checker dc;  // D-cache and data-master checks around each record
  ib_ifetch_monitor ifetch_mon;  // bus errors and timeouts of the AXI instruction master
  bit check_en = 1'b1;  // compare with the model
  // Word addresses (bits 1:0 zero) where the test planted an uncorrectable ECC error: an access
  // fault there is accepted as an injected fault.
  bit ecc_bad[bit [31:0]];
  // Result
  bit failed;
  string fail_msg;
  // Statistics
  longint unsigned n_checked;
  longint unsigned n_insn;
  longint unsigned n_exc;
  longint unsigned n_intr;
  longint unsigned n_dual;  // cycles with both slots retiring an instruction
  longint unsigned n_slot1;
  longint unsigned n_quarantine_faults;  // device faults without a bus cycle (port quarantined)
  longint unsigned n_nobus_faults;  // device faults without a bus cycle, checked by the model
  longint unsigned n_nmi;  // NMIs taken
  longint unsigned cycle;
  longint unsigned last_retire_cycle;
  // Program end and results
  bit tohost_valid;
  bit [31:0] tohost_addr;
  bit tohost_seen;
  bit [31:0] tohost_val;
  bit [31:0] result_base;
  int unsigned result_words;
  bit [31:0] results[int unsigned];
  // Trace
  int trace_fd;
  // FP completion records owed (fp_late retirements), oldest first
  typedef struct {
    bit [3:0]        tag;
    bit [31:0]       pc;
    bit [31:0]       insn;
    bit [4:0]        frd;
    bit [31:0]       value;
    bit [4:0]        flags;
    int unsigned     op;
    longint unsigned cycle;
    longint unsigned seq;    // retirement number of the owner
  } fp_owed_t;
  fp_owed_t fp_owed[$];
  longint unsigned n_fp_late;  // fp_late retirements
  longint unsigned n_fp_done;  // completion records matched
  longint unsigned n_fp_ops;  // FP-unit ops retired (both kinds of destination)
  local longint unsigned ret_seq;  // retirement records matched since time zero

  local bit in_reset = 1'b1;

  // Cycles after the end of a peripheral-port quarantine in which a device access fault without
  // a bus cycle is still accepted (the access was answered while the port was quarantined).
  localparam int unsigned QuarantineSlack = 16;
  // Cycles within which an owed FP completion record must arrive (the divider's 16-cycle latency
  // and the completion queue's eight entries, with a wide margin for a gated core clock).
  localparam longint unsigned FpDoneMaxAge = 2000;

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(virtual ib_probe_if vif, ib_pkg::ib_cfg_t cfg);
    this.vif = vif;
    this.cfg = cfg;
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
      $display("[%0d] scoreboard: %s", cycle, msg);
    end
  endfunction

  function void open_trace(string path);
    trace_fd = $fopen(path, "w");
    if (trace_fd == 0) fail($sformatf("cannot write trace %s", path));
  endfunction

  function void close_trace();
    if (trace_fd != 0) $fclose(trace_fd);
    trace_fd = 0;
  endfunction

  function void clear_program_state();
    tohost_seen = 1'b0;
    results.delete();
  endfunction

  // Device transaction for a record, from the monitor of its region; null when none applies.
  local function ib_periph_pkg::ib_periph_txn take_periph(bit [31:0] addr, string what);
    if (periph_mon == null || periph_mon.done_q.size() == 0) begin
      fail($sformatf("%s at %h: no peripheral-port access seen", what, addr));
      return null;
    end
    return periph_mon.done_q.pop_front();
  endfunction

  local function void check_one(int s, ib_pkg::ib_retire_t r);
    bit dev_valid = 1'b0;
    bit [31:0] dev_rdata = '0;
    bit bus_fault = 1'b0;  // the bus monitor saw this access answered with error
    int res;
    ib_pkg::ib_region_e region;
    // An access fault at a peripheral-port address
    bit periph_fault = r.kind == ib_pkg::RET_EXC && (r.cause == 32'd5 || r.cause == 32'd7) &&
        ib_pkg::ib_region(
        cfg, r.tval
    ) == ib_pkg::REGION_PERIPH;
    // An instruction access fault at an address fetched over the AXI instruction master
    bit axi_fetch_fault = r.kind == ib_pkg::RET_EXC && r.cause == 32'd1 && ib_pkg::ib_region(
        cfg, r.tval
    ) inside {ib_pkg::REGION_AXIMEM, ib_pkg::REGION_AXIDEV};
    if ($isunknown(
            r.kind
        ) || $isunknown(
            r.pc
        ) || $isunknown(
            r.next_pc
        ) || (r.kind == ib_pkg::RET_INSN && $isunknown(
            {r.insn, r.rd_we, r.mem_valid, vif.ret_frd_we[s], vif.ret_fp_late[s], vif.ret_fflags[s]}
        ))) begin
      fail($sformatf("slot %0d: X in the retirement record %p", s, r));
      return;
    end
    // Device accesses on the peripheral port and the AXI device region
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid) begin
      region = ib_pkg::ib_region(cfg, r.mem_addr);
      if (region == ib_pkg::REGION_PERIPH) begin
        ib_periph_pkg::ib_periph_txn t = take_periph(r.mem_addr, "device access");
        if (t == null) return;
        if ((t.addr & ~32'h3) != (r.mem_addr & ~32'h3) || t.be != r.mem_be || t.we != r.mem_we
            || (r.mem_we && ((t.wdata ^ r.mem_wdata) & {{8{r.mem_be[3]}}, {8{r.mem_be[2]}},
                                                       {8{r.mem_be[1]}}, {8{r.mem_be[0]}}}) != 0))
            begin
          fail($sformatf(
               "pc %h: retired %s addr %h be %b wdata %h, peripheral port saw %s",
               r.pc,
               r.mem_we ? "store" : "load",
               r.mem_addr,
               r.mem_be,
               r.mem_wdata,
               t.sprint()
               ));
          return;
        end
        if (t.err) begin
          fail($sformatf(
               "pc %h: peripheral access answered with error but retired: %s", r.pc, t.sprint()));
          return;
        end
        if (!r.mem_we) begin
          dev_valid = 1'b1;
          dev_rdata = t.rdata;
        end
      end else if (region == ib_pkg::REGION_LOCAL && local_mon != null) begin
        if (local_mon.done_q.size() == 0) begin
          fail($sformatf("pc %h: core-local access at %h not seen", r.pc, r.mem_addr));
          return;
        end
        begin
          ib_local_monitor::acc_t a = local_mon.done_q.pop_front();
          if (a.addr != r.mem_addr || a.we != r.mem_we || a.err) begin
            fail($sformatf(
                 "pc %h: retired %s at %h, core-local block saw %s at %h err %b",
                 r.pc,
                 r.mem_we ? "store" : "load",
                 r.mem_addr,
                 a.we ? "write" : "read",
                 a.addr,
                 a.err
                 ));
            return;
          end
          if (!r.mem_we) begin
            dev_valid = 1'b1;
            dev_rdata = a.rdata;
          end
        end
      end else if (region == ib_pkg::REGION_AXIDEV && !r.mem_we && axi_d_mon != null) begin
        ib_axi_pkg::ib_axi_txn t;
        int                    k = -1;
        foreach (axi_d_mon.done_q[i]) begin
          if (k < 0 && !axi_d_mon.done_q[i].is_write && ib_pkg::ib_region(
                  cfg, axi_d_mon.done_q[i].addr
              ) == ib_pkg::REGION_AXIDEV)
            k = i;
        end
        if (k < 0) begin
          fail($sformatf("pc %h: device load at %h without an AXI read", r.pc, r.mem_addr));
          return;
        end
        t = axi_d_mon.done_q[k];
        axi_d_mon.done_q.delete(k);
        dev_valid = 1'b1;
        dev_rdata = 32'(t.data[0] >> (8 * ((r.mem_addr & ~32'h3) % axi_d_mon.vif.bus_bytes)));
      end
    end else if (r.kind == ib_pkg::RET_EXC && (r.cause == 32'd5 || r.cause == 32'd7) &&
                 ib_pkg::ib_region(
            cfg, r.tval
        ) == ib_pkg::REGION_LOCAL && local_mon != null && local_mon.done_q.size() != 0) begin
      // A core-local access answered with an error (unmapped or refused register access).
      ib_local_monitor::acc_t a = local_mon.done_q.pop_front();
      if (!a.err || a.addr != r.tval) begin
        fail($sformatf(
             "pc %h: access fault at %h, core-local block answered %h err %b",
             r.pc,
             r.tval,
             a.addr,
             a.err
             ));
        return;
      end
      bus_fault = 1'b1;
    end else if (r.kind == ib_pkg::RET_EXC && (r.cause == 32'd5 || r.cause == 32'd7) &&
                 ((r.tval & ~32'h3) inside {ecc_fault_words})) begin
      bus_fault = 1'b1;
    end else if (periph_fault && periph_mon != null && periph_mon.done_q.size() == 0 &&
                 periph_mon.quarantined_near(
            cycle, QuarantineSlack
        )) begin
      // The port is quarantined after a timeout: the access is answered with an error and no
      // bus cycle.
      bus_fault = 1'b1;
      n_quarantine_faults++;
    end else if (periph_fault && periph_mon != null && periph_mon.done_q.size() == 0) begin
      // No bus cycle: a fault the core raises before the bus (PMP). The model accepts it only
      // where it predicts that fault itself (no fault injection).
      n_nobus_faults++;
    end else if (periph_fault) begin
      ib_periph_pkg::ib_periph_txn t = take_periph(r.tval, "device access fault");
      if (t == null) return;
      if (!t.err) begin
        fail($sformatf(
             "pc %h: access fault at %h but the peripheral answered %s", r.pc, r.tval, t.sprint()));
        return;
      end
      if ((t.addr & ~32'h3) != (r.tval & ~32'h3)) begin
        fail($sformatf(
             "pc %h: access fault at %h, the peripheral port saw %s", r.pc, r.tval, t.sprint()));
        return;
      end
      bus_fault = 1'b1;
    end else if (axi_fetch_fault && ifetch_mon != null && ifetch_mon.fault_ok(r.tval)) begin
      // The newest beat of that fetch block answered an error, or its read timed out.
      bus_fault = 1'b1;
    end
    if (trace_fd != 0) begin
      $fwrite(trace_fd, "%0d %0d %0d %08x %08x %0d %0d %08x %0d %0d %08x %x %08x %08x %08x %08x",
              cycle, s, r.kind, r.pc, r.insn, r.rd_we, r.rd, r.rd_wdata, r.mem_valid, r.mem_we,
              r.mem_addr, r.mem_be, r.mem_wdata, r.mem_rdata, r.cause, r.next_pc);
      $fdisplay(trace_fd, " %0d %0d %08x %0d %0d %02x", vif.ret_frd_we[s], vif.ret_frd[s],
                vif.ret_frd_wdata[s], vif.ret_fp_late[s], vif.ret_fp_tag[s], vif.ret_fflags[s]);
    end
    if (cov != null) cov.sample(s, r, cycle);
    case (r.kind)
      ib_pkg::RET_INSN: n_insn++;
      ib_pkg::RET_EXC:  n_exc++;
      default: begin
        n_intr++;
        if (r.nmi) n_nmi++;
      end
    endcase
    if (s == 1) n_slot1++;
    if (check_en && !failed && dc != null && dc.pre_check(r)) bus_fault = 1'b1;
    // An access fault at a word where the test planted an uncorrectable ECC error is an injected
    // fault as well.
    if (r.kind == ib_pkg::RET_EXC && (r.cause == 32'd1 || r.cause == 32'd5 || r.cause == 32'd7)
        && ecc_bad.exists(
            r.tval & ~32'h3
        )) begin
      bus_fault = 1'b1;
    end
    if (check_en && !failed) begin
      // The model takes an access fault only where the bus answered with an error.
      if (bus_fault) ib_ref_dpi_pkg::ib_ref_set_fault_injection(1);
      ib_ref_dpi_pkg::ib_ref_set_fp_record(32'(vif.ret_frd_we[s]), 32'(vif.ret_frd[s]),
                                           vif.ret_frd_wdata[s], 32'(vif.ret_fp_late[s]),
                                           32'(vif.ret_fp_tag[s]), 32'(vif.ret_fflags[s]));
      res = ib_ref_dpi_pkg::ib_ref_check(
          32'(r.kind),
          r.pc,
          r.insn,
          32'(r.priv),
          r.cause,
          r.tval,
          32'(r.nmi),
          32'(r.rd_we),
          32'(r.rd),
          r.rd_wdata,
          32'(r.mem_valid),
          32'(r.mem_we),
          r.mem_addr,
          32'(r.mem_be),
          r.mem_wdata,
          r.mem_rdata,
          r.next_pc,
          32'(dev_valid),
          dev_rdata
      );
      if (bus_fault) ib_ref_dpi_pkg::ib_ref_set_fault_injection(0);
      if (dc != null && res == 0) dc.post_check();
      n_checked++;
      if (res == 0) fp_retired(s, r);
      if (res != 0) begin
        fail($sformatf(
             "model mismatch, slot %0d pc %h insn %h: %s",
             s,
             r.pc,
             r.insn,
             ib_ref_dpi_pkg::ib_ref_last_error()
             ));
      end
    end
    // Program end and result words
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we) begin
      bit [31:0] wa = r.mem_addr & ~32'h3;
      if (tohost_valid && wa == tohost_addr && !tohost_seen) begin
        tohost_seen = 1'b1;
        tohost_val  = r.mem_wdata;
      end
      if (result_words != 0 && wa >= result_base && wa - result_base < 4 * result_words &&
          r.mem_be == 4'hf) begin
        results[(wa-result_base)/4] = r.mem_wdata;
      end
    end
  endfunction

  // After a matched record: the FP-unit op's coverage and, for fp_late, the completion record the
  // model expects.
  local function void fp_retired(int s, ib_pkg::ib_retire_t r);
    int unsigned op, rm, a, b, c, frd, value, flags;
    ret_seq++;
    op = 0;
    if (ib_ref_dpi_pkg::ib_ref_last_fp_op(op, rm, a, b, c) != 0) begin
      n_fp_ops++;
      if (fp_cov != null) begin
        fp_cov.sample_op(op, rm, a);
        if (!vif.ret_fp_late[s]) fp_cov.sample_flags(op, vif.ret_fflags[s]);
      end
    end
    if (r.kind == ib_pkg::RET_INSN && vif.ret_fp_late[s]) begin
      fp_owed_t w;
      n_fp_late++;
      if (ib_ref_dpi_pkg::ib_ref_fp_done(frd, value, flags) == 0) begin
        fail($sformatf("pc %h: fp_late record for which the model owes no completion", r.pc));
        return;
      end
      w.tag   = vif.ret_fp_tag[s];
      w.pc    = r.pc;
      w.insn  = r.insn;
      w.frd   = 5'(frd);
      w.value = value;
      w.flags = 5'(flags);
      w.op    = op;
      w.cycle = cycle;
      w.seq   = ret_seq;
      fp_owed.push_back(w);
    end
  endfunction

  // One completion record of the core (ib_fp_done_t), checked against the owed records.
  local function void check_fp_done();
    int first = -1;
    int k = -1;
    if ($isunknown({vif.fp_done_tag, vif.fp_done_frd, vif.fp_done_wdata, vif.fp_done_fflags})) begin
      fail("X in an FP completion record");
      return;
    end
    foreach (fp_owed[i]) begin
      if (fp_owed[i].tag == vif.fp_done_tag) begin
        if (first < 0) first = i;
        if (k < 0 && fp_owed[i].frd == vif.fp_done_frd && fp_owed[i].value == vif.fp_done_wdata &&
            fp_owed[i].flags == vif.fp_done_fflags)
          k = i;
      end
    end
    if (first < 0) begin
      fail($sformatf(
           "FP completion record tag %0d f%0d = %h flags %b without a retired owner",
           vif.fp_done_tag,
           vif.fp_done_frd,
           vif.fp_done_wdata,
           vif.fp_done_fflags
           ));
      return;
    end
    if (k < 0) begin
      fail({
           $sformatf(
               "FP completion of pc %h insn %h (tag %0d): f%0d = %h flags %b, ",
               fp_owed[first].pc,
               fp_owed[first].insn,
               vif.fp_done_tag,
               vif.fp_done_frd,
               vif.fp_done_wdata,
               vif.fp_done_fflags
           ),
           $sformatf(
               "expected f%0d = %h flags %b",
               fp_owed[first].frd,
               fp_owed[first].value,
               fp_owed[first].flags
           )
           });
      return;
    end
    n_fp_done++;
    if (fp_cov != null) begin
      fp_cov.sample_flags(fp_owed[k].op, fp_owed[k].flags);
      fp_cov.sample_done(fp_owed[k].cycle == cycle, ret_seq > fp_owed[k].seq);
    end
    fp_owed.delete(k);
  endfunction

  // Waits up to max_cycles for every owed FP completion record; fails for those left (call at the
  // end of a test, after the program's last retirement).
  task drain_fp(int unsigned max_cycles);
    int unsigned n = 0;
    while (fp_owed.size() != 0 && n < max_cycles && !failed) begin
      @(posedge vif.clk);
      n++;
    end
    if (fp_owed.size() != 0 && check_en && !failed) begin
      fail($sformatf(
           "%0d FP completion record(s) owed at the end, first: pc %h insn %h tag %0d",
           fp_owed.size(),
           fp_owed[0].pc,
           fp_owed[0].insn,
           fp_owed[0].tag
           ));
    end
  endtask

  // Every peripheral-port access seen on the bus belongs to a retired instruction (or to an
  // access fault): none is left over. An access performed twice (for example replayed after an
  // interrupt or NMI that should have waited for it) leaves one. Call when the program is done.
  function void check_no_unclaimed_device_access();
    if (periph_mon != null && periph_mon.done_q.size() != 0) begin
      fail($sformatf(
           "%0d peripheral-port access(es) without a retired instruction, first: %s",
           periph_mon.done_q.size(),
           periph_mon.done_q[0].sprint()
           ));
    end
  endfunction

  // Pairing rules of the architecture (section 4) on a pair retired in one cycle (the slots of a
  // stage move together, so they issued together): at most one memory operation, one multiply
  // or divide, one control transfer; no divide behind a control transfer; serializing
  // instructions alone; slot 1 does not read a register slot 0 writes.
  local function void check_pair(ib_pkg::ib_retire_t r0, ib_pkg::ib_retire_t r1);
    ib_insn_info d0 = ib_insn_info::decode(r0.insn);
    ib_insn_info d1 = ib_insn_info::decode(r1.insn);
    string       rule = "";
    bit          m0 = d0.cls inside {ib_insn_info::CL_LOAD, ib_insn_info::CL_STORE};
    bit          m1 = d1.cls inside {ib_insn_info::CL_LOAD, ib_insn_info::CL_STORE};
    bit          x0 = d0.cls inside {ib_insn_info::CL_MUL, ib_insn_info::CL_DIV};
    bit          x1 = d1.cls inside {ib_insn_info::CL_MUL, ib_insn_info::CL_DIV};
    bit          c0 = d0.cls inside {ib_insn_info::CL_BR, ib_insn_info::CL_JMP};
    bit          c1 = d1.cls inside {ib_insn_info::CL_BR, ib_insn_info::CL_JMP};
    if (m0 && m1) rule = "two memory operations";
    else if (x0 && x1) rule = "two multiply/divide operations";
    else if (c0 && c1) rule = "two control transfers";
    else if (c0 && d1.cls == ib_insn_info::CL_DIV) rule = "a divide behind a control transfer";
    else if (d0.cls == ib_insn_info::CL_FP && d1.cls == ib_insn_info::CL_FP)
      rule = "two FP-unit operations";
    else if (d0.serial || d1.serial) rule = "a serializing instruction in a pair";
    else if (d0.frd_used && ((d1.frs1_used && d1.frs1 == d0.frd) ||
                             (d1.frs2_used && d1.frs2 == d0.frd) ||
                             (d1.frs3_used && d1.frs3 == d0.frd)))
      rule = $sformatf("slot 1 reads f%0d written by slot 0", d0.frd);
    else if (r0.rd_we && r0.rd != 0 &&
             ((d1.rs1_used && d1.rs1 == r0.rd) || (d1.rs2_used && d1.rs2 == r0.rd))) begin
      rule = $sformatf("slot 1 reads x%0d written by slot 0", r0.rd);
    end
    if (rule != "") begin
      fail(
          $sformatf(
          "pairing rule broken by pc %h (%h) + pc %h (%h): %s", r0.pc, r0.insn, r1.pc, r1.insn, rule
          ));
    end
  endfunction

  // FP pipeline cover points of this cycle's retirement records.
  local function void fp_cov_retire();
    bit dual = vif.retire[0].kind == ib_pkg::RET_INSN && vif.retire[1].kind == ib_pkg::RET_INSN;
    ib_insn_info d0 = dual ? ib_insn_info::decode(vif.retire[0].insn) : null;
    ib_insn_info d1 = dual ? ib_insn_info::decode(vif.retire[1].insn) : null;
    int unsigned owed = fp_owed.size();
    if (vif.retire[0].kind != ib_pkg::RET_NONE) fp_cov.sample_retire(0, vif.retire[0], owed, d1);
    if (vif.retire[1].kind != ib_pkg::RET_NONE) fp_cov.sample_retire(1, vif.retire[1], owed, d0);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        in_reset = 1'b1;
        fp_owed.delete();  // a reset kills the ops in flight: nothing is owed any more
        if (dma_wr != null) dma_wr.reset_state();
        continue;
      end
      step();
    end
  endtask

  // One cycle out of reset, on this scoreboard's model instance (no time passes).
  local function void step();
    int unsigned prev = ib_ref_enter(ref_inst);
    step_body();
    ib_ref_leave(prev);
  endfunction

  local function void step_body();
    begin
      if (dma_wr != null) dma_wr.sample();
      // The model restarts at the boot address when fetch is first enabled after a reset.
      if (in_reset && vif.fetch_enable === 1'b1) begin
        in_reset = 1'b0;
        ib_ref_dpi_pkg::ib_ref_reset(vif.boot_addr, vif.hart_id);
        if (cov != null) cov.reset();
        if (fp_cov != null) fp_cov.reset();
      end
      ib_ref_dpi_pkg::ib_ref_set_irq(
          {20'h0, vif.core_irq.meip, 3'b000, vif.core_irq.mtip, 3'b000, vif.core_irq.msip, 3'b000},
          32'(vif.core_irq.ext_id), 32'(vif.core_irq.nmi));
      if (vif.retire[0].kind != ib_pkg::RET_NONE) check_one(0, vif.retire[0]);
      if (vif.retire[1].kind != ib_pkg::RET_NONE) begin
        if (vif.retire[0].kind == ib_pkg::RET_NONE) begin
          fail("slot 1 retired without slot 0");
        end
        check_one(1, vif.retire[1]);
      end
      if (vif.retire[0].kind == ib_pkg::RET_INSN && vif.retire[1].kind == ib_pkg::RET_INSN) begin
        n_dual++;
        check_pair(vif.retire[0], vif.retire[1]);
      end
      if (fp_cov != null && check_en && !failed) fp_cov_retire();
      // Completion records after this cycle's retirement records (one may complete the op that
      // retired in this cycle)
      if (vif.fp_done_valid === 1'b1 && trace_fd != 0) begin
        // Completion record: "cycle D tag frd value flags" (the trace's other lines have a slot)
        $fdisplay(trace_fd, "%0d D %0d %0d %08x %02x", cycle, vif.fp_done_tag, vif.fp_done_frd,
                  vif.fp_done_wdata, vif.fp_done_fflags);
      end
      if (vif.fp_done_valid === 1'b1 && check_en && !failed) check_fp_done();
      else if (vif.fp_done_valid !== 1'b0 && vif.fp_done_valid !== 1'b1) begin
        fail("X on the FP completion record's valid");
      end
      if (fp_owed.size() != 0 && check_en && !failed && cycle - fp_owed[0].cycle > FpDoneMaxAge)
          begin
        fail($sformatf(
             "FP completion of pc %h insn %h (tag %0d) not seen %0d cycles after its retirement",
             fp_owed[0].pc,
             fp_owed[0].insn,
             fp_owed[0].tag,
             FpDoneMaxAge
             ));
      end
      if (vif.retire[0].kind != ib_pkg::RET_NONE) last_retire_cycle = cycle;
    end
  endfunction

endclass : ib_scoreboard
