// ib_fault_model: cycle model of the fault collector written from its specification (fault
// chapter: actions, error log, register map, retire watchdog), run beside the design as a
// checker. Inputs each core cycle, from ib_fault_if: the event port of the log (external sources
// and the windowed watchdog; the retire watchdog's events are predicted here and compared), the
// register page access, the core state and nmi_ack. Checked each cycle: the answer (read data
// and error) of every page access, the NMI, fault, safe-state and reset-request outputs, the
// timeout limits, the injection outputs and the retire watchdog's events. Not modelled: the
// CFG_BUSY and KICK_BUSY bits (crossing timing; masked in the compare) and the windowed
// watchdog's counter (its events are inputs here; the watchdog test checks them).
// The log arbiter is modelled as specified: one slot per event port (detector), round-robin over
// full slots, pointer after the granted port.
class ib_fault_model;

  localparam int unsigned Srcs = FltPorts;  // event ports (one per detector)

  virtual ib_fault_if vif;
  ib_pkg::ib_cfg_t cfg;
  bit failed;
  string fail_msg;
  int unsigned n_reads;  // page reads compared
  int unsigned n_events;  // events seen at the port
  int unsigned n_logged;  // records entered into the queue
  int unsigned n_rwdt;  // retire-watchdog events predicted
  ib_fault_rec_t popped[$];  // records removed by LOG_POP, in order

  // Input stage
  bit in_valid[Srcs];
  ib_pkg::ib_err_event_t in_ev[Srcs];
  // Slots, arbiter pointer, queue
  bit slot_v[Srcs];
  ib_fault_rec_t slot[Srcs];
  int unsigned rr_ptr;
  ib_fault_rec_t q[$];
  // Counters and flags
  bit [31:0] time_cnt;
  int unsigned cnt[FltClasses];
  int unsigned drop;
  bit ovf;
  // Registers
  bit lock;
  bit [3:0] act[FltClasses];
  bit [3:0] act_to;
  bit [31:0] axi_to;
  bit [31:0] per_to;
  bit [2:0] rwdt_ctrl;
  bit [31:0] rwdt_limit;
  bit wdt_en;
  bit wdt_lock;
  bit [31:0] wdt_open;
  bit [31:0] wdt_limit;
  bit lock_viol;
  bit [6:0] nmi_cause;
  bit [6:0] fault_cause;
  bit [6:0] nmi_taken;
  bit safe;
  bit reset_req;
  bit [1:0] wdt_num;
  bit wdt_early;
  bit [4:0] inj_arm;
  bit [38:0] inj_mask;
  bit inj_axi_i;
  bit inj_axi_d;
  // Retire watchdog: counted cycles, expired since the last retirement, last pc, event
  longint unsigned rw_count;
  bit rw_expired;
  bit [31:0] rw_pc;
  bit rw_ev_valid;
  bit [1:0] rw_ev_num;
  bit [31:0] rwdt_limit_eff;  // limit taken at the last reload

  function new(virtual ib_fault_if vif, ib_pkg::ib_cfg_t cfg);
    this.vif = vif;
    this.cfg = cfg;
    reset();
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = {"fault model: ", msg};
      $display("[fault model] error: %s", msg);
    end
  endfunction

  function void reset();
    foreach (in_valid[s]) begin
      in_valid[s] = 0;
      slot_v[s]   = 0;
    end
    rr_ptr   = 0;
    q        = {};
    time_cnt = 0;
    foreach (cnt[c]) cnt[c] = 0;
    drop = 0;
    ovf  = 0;
    lock = 0;
    foreach (act[c]) act[c] = 0;
    act[ib_pkg::ECLS_FATAL] = FltActFatalReset;
    act_to                  = FltActTimeoutReset;
    axi_to                  = limit_val(cfg.AxiTimeoutReset);
    per_to                  = limit_val(cfg.PeriphTimeoutReset);
    rwdt_ctrl               = 3'b001;
    rwdt_limit              = limit_val(cfg.RetireWdtReset);
    wdt_en                  = 0;
    wdt_lock                = 0;
    wdt_open                = 0;
    wdt_limit               = FltWdtLimitReset;
    lock_viol               = 0;
    nmi_cause               = 0;
    fault_cause             = 0;
    nmi_taken               = 0;
    safe                    = 0;
    reset_req               = 0;
    wdt_num                 = 0;
    wdt_early               = 0;
    inj_arm                 = 0;
    inj_mask                = 0;
    inj_axi_i               = 0;
    inj_axi_d               = 0;
    rw_count                = 0;
    rw_expired              = 0;
    rw_pc                   = 0;
    rw_ev_valid             = 0;
    rw_ev_num               = 0;
    rwdt_limit_eff          = rwdt_limit;
  endfunction

  static function bit [31:0] limit_val(bit [31:0] v);
    return (v == 0) ? 32'd1 : v;
  endfunction

  static function int unsigned sat(int unsigned v);
    return (v > 16'hFFFF) ? 16'hFFFF : v;
  endfunction

  // Offsets: 0 ordinary, 1 locked by CTRL.LOCK, 2 locked by WDT_CTRL.LOCK, 3 read-only,
  // 4 write-only, -1 unmapped.
  static function int kind_of(bit [11:0] off);
    case (off)
      FLT_CTRL, FLT_STATUS, FLT_NMI_CAUSE, FLT_FAULT_CAUSE, FLT_CNT_CORRECTED,
          FLT_CNT_UNCORRECTED, FLT_CNT_FATAL, FLT_CNT_LATENT, FLT_CNT_DROP, FLT_WDT_KICK:
      return 0;
      FLT_ACT_CORRECTED, FLT_ACT_UNCORRECTED, FLT_ACT_FATAL, FLT_ACT_LATENT, FLT_ACT_TIMEOUT,
          FLT_AXI_TIMEOUT, FLT_PERIPH_TIMEOUT, FLT_RWDT_CTRL, FLT_RWDT_LIMIT, FLT_INJ_CTRL,
          FLT_INJ_MASK_LO, FLT_INJ_MASK_HI:
      return 1;
      FLT_WDT_CTRL, FLT_WDT_OPEN, FLT_WDT_LIMIT: return 2;
      FLT_NMI_TAKEN, FLT_LOG_INFO, FLT_LOG_ADDR, FLT_LOG_TIME, FLT_TIME, FLT_WDT_STATUS: return 3;
      FLT_LOG_POP: return 4;
      default: return -1;
    endcase
  endfunction

  // Register value as read (busy bits zero; the compare masks them).
  function bit [31:0] read_val(bit [11:0] off);
    bit [31:0] v = 0;
    case (off)
      FLT_CTRL:            v[0] = lock;
      FLT_STATUS: begin
        v[0]    = q.size() != 0;
        v[1]    = ovf;
        v[2]    = lock_viol;
        v[3]    = safe;
        v[4]    = fault_cause != 0;
        v[5]    = reset_req;
        v[11:8] = q.size();
      end
      FLT_NMI_CAUSE:       v[6:0] = nmi_cause;
      FLT_FAULT_CAUSE:     v[6:0] = fault_cause;
      FLT_ACT_CORRECTED:   v[3:0] = act[0];
      FLT_ACT_UNCORRECTED: v[3:0] = act[1];
      FLT_ACT_FATAL:       v[3:0] = act[2];
      FLT_ACT_LATENT:      v[3:0] = act[3];
      FLT_ACT_TIMEOUT:     v[3:0] = act_to;
      FLT_NMI_TAKEN:       v[6:0] = nmi_taken;
      FLT_CNT_CORRECTED:   v = cnt[0];
      FLT_CNT_UNCORRECTED: v = cnt[1];
      FLT_CNT_FATAL:       v = cnt[2];
      FLT_CNT_LATENT:      v = cnt[3];
      FLT_CNT_DROP:        v = drop;
      FLT_LOG_INFO:
      if (q.size() != 0) begin
        v[3:0]   = q[0].ev.src;
        v[6:4]   = q[0].ev.kind;
        v[9:8]   = q[0].ev.cls;
        v[14:12] = q[0].ev.requester;
        v[22:16] = q[0].ev.syndrome;
        v[31]    = 1'b1;
      end
      FLT_LOG_ADDR:        if (q.size() != 0) v = q[0].ev.addr;
      FLT_LOG_TIME:        if (q.size() != 0) v = q[0].stamp;
      FLT_TIME:            v = time_cnt;
      FLT_AXI_TIMEOUT:     v = axi_to;
      FLT_PERIPH_TIMEOUT:  v = per_to;
      FLT_RWDT_CTRL:       v[2:0] = rwdt_ctrl;
      FLT_RWDT_LIMIT:      v = rwdt_limit;
      FLT_WDT_CTRL: begin
        v[0] = wdt_en;
        v[1] = wdt_lock;
      end
      FLT_WDT_OPEN:        v = wdt_open;
      FLT_WDT_LIMIT:       v = wdt_limit;
      FLT_WDT_STATUS: begin
        v[1:0] = wdt_num;
        v[2]   = wdt_early;
      end
      FLT_INJ_CTRL:        v[4:0] = inj_arm;
      FLT_INJ_MASK_LO:     v = inj_mask[31:0];
      FLT_INJ_MASK_HI:     v[6:0] = inj_mask[38:32];
      default:             v = 0;
    endcase
    return v;
  endfunction

  static function bit [31:0] busy_mask(bit [11:0] off);
    if (off == FLT_WDT_CTRL) return ~(32'h1 << FLT_WDT_CFG_BUSY_BIT);
    if (off == FLT_WDT_STATUS) return ~(32'h1 << FLT_WDTS_KICK_BUSY_BIT);
    return 32'hFFFF_FFFF;
  endfunction

  // One cycle: compare, then advance the state as the design does at the clock edge.
  function void step();
    bit acc = vif.reg_valid;
    ib_pkg::ib_reg_req_t rq = vif.reg_req;
    int k = kind_of(rq.offset);
    bit err = (k < 0) || (rq.we && k == 3) || (!rq.we && k == 4);
    bit locked = (k == 1 && lock) || (k == 2 && wdt_lock);
    bit wok = acc && rq.we && !err && !locked;
    bit [31:0] wmask;
    bit [31:0] m;
    bit [6:0] nmi_set = 0;
    bit [6:0] fault_set = 0;
    bit [6:0] nmi_clr = 0;
    bit [6:0] fault_clr = 0;
    bit safe_set = 0;
    bit reset_set = 0;
    bit take[Srcs];
    bit drain[Srcs];
    int g = -1;
    bit q_ready;
    int unsigned drop_sum = 0;
    int unsigned cls_sum[FltClasses];
    bit rw_expire;
    bit running;
    bit retired;
    bit [31:0] expect_limit;

    for (int i = 0; i < 4; i++) wmask[8*i+:8] = {8{rq.be[i]}};
    m = (read_val(rq.offset) & ~wmask) | (rq.wdata & wmask);

    // ---- Compare ------------------------------------------------------------------------------
    if (acc) begin
      if (vif.reg_rsp.err !== err) begin
        fail($sformatf(
             "offset %h %s: error %b, expected %b",
             rq.offset,
             rq.we ? "write" : "read",
             vif.reg_rsp.err,
             err
             ));
      end else if (!rq.we && !err) begin
        bit [31:0] mk = busy_mask(rq.offset);
        n_reads++;
        if ((vif.reg_rsp.rdata & mk) !== (read_val(rq.offset) & mk)) begin
          fail($sformatf(
               "offset %h read %h, expected %h",
               rq.offset,
               vif.reg_rsp.rdata & mk,
               read_val(
                   rq.offset
               ) & mk
               ));
        end
      end
    end
    if (vif.nmi !== (nmi_cause != 0)) fail($sformatf("nmi_o %b, NMI_CAUSE %h", vif.nmi, nmi_cause));
    if (vif.fault !== (fault_cause != 0)) begin
      fail($sformatf("fault_o %b, FAULT_CAUSE %h", vif.fault, fault_cause));
    end
    if (vif.safe_state !== safe)
      fail($sformatf("safe_state_o %b, expected %b", vif.safe_state, safe));
    if (vif.reset_req !== reset_req) begin
      fail($sformatf("reset_req_o %b, expected %b", vif.reset_req, reset_req));
    end
    if (vif.axi_timeout_limit !== axi_to || vif.periph_timeout_limit !== per_to) begin
      fail($sformatf(
           "timeout limits %0d/%0d, expected %0d/%0d",
           vif.axi_timeout_limit,
           vif.periph_timeout_limit,
           axi_to,
           per_to
           ));
    end
    if (vif.inject.itcm_arm !== inj_arm[0] || vif.inject.dtcm_arm !== inj_arm[1] ||
        vif.inject.dc_arm !== inj_arm[2] || vif.inject.ic_tag_arm !== inj_arm[3] ||
        vif.inject.dc_tag_arm !== inj_arm[4] || vif.inject.flip_mask !== inj_mask ||
        vif.inject.axi_i_timeout !== inj_axi_i || vif.inject.axi_d_timeout !== inj_axi_d) begin
      fail($sformatf("injection outputs %p", vif.inject));
    end
    // The retire watchdog's event, predicted at the end of the previous cycle.
    if (vif.ev_valid[FltPortRwdt] !== rw_ev_valid) begin
      fail($sformatf("retire watchdog event %b, expected %b", vif.ev_valid[FltPortRwdt], rw_ev_valid
           ));
    end else if (rw_ev_valid) begin
      ib_pkg::ib_err_event_t e = vif.ev[FltPortRwdt];
      if (e.src != ib_pkg::ESRC_RETIRE_WDT || e.kind != ib_pkg::EKIND_WATCHDOG ||
          e.cls != ib_pkg::ECLS_FATAL || e.addr != rw_pc || e.syndrome != 7'(rw_ev_num)) begin
        fail($sformatf("retire watchdog event %p, expected pc %h number %0d", e, rw_pc, rw_ev_num));
      end
    end

    // ---- Retire watchdog (counted cycles without retirement while running) --------------------
    running   = vif.fetch_enable && !vif.halted && !vif.wfi;
    retired   = |vif.retire_insn;
    rw_expire = 0;
    if (!rwdt_ctrl[0] || retired) begin
      rw_count = 0;
    end else if (running) begin
      rw_count++;
      if (rw_count >= rwdt_limit_eff) begin
        rw_expire = 1;
        rw_count  = 0;
      end
    end
    rw_ev_valid = rw_expire;
    if (rw_expire) begin
      rw_ev_num = rw_expired ? 2 : 1;
      n_rwdt++;
    end
    if (retired || !rwdt_ctrl[0]) rw_expired = 0;
    else if (rw_expire) rw_expired = 1;
    if (retired) rw_pc = vif.retire_pc;
    // A new limit is taken at the next retirement, expiry or while disabled.
    if (!rwdt_ctrl[0] || retired || rw_expire) rwdt_limit_eff = rwdt_limit;

    // ---- Log: slots, arbiter, queue, counters ---------------------------------------------------
    foreach (cls_sum[c]) cls_sum[c] = 0;
    q_ready = q.size() < FltLogDepth;
    for (int i = 0; i < Srcs; i++) begin
      int s = (rr_ptr + i) % Srcs;
      if (g < 0 && slot_v[s]) g = s;
    end
    for (int s = 0; s < Srcs; s++) begin
      drain[s] = q_ready && (s == g);
      take[s]  = in_valid[s] && (!slot_v[s] || drain[s]);
      if (in_valid[s]) begin
        cls_sum[in_ev[s].cls]++;
        n_events++;
      end
      if (in_valid[s] && !take[s]) drop_sum++;
    end
    if (acc && rq.we && !err && rq.offset == FLT_LOG_POP && q.size() != 0) begin
      popped.push_back(q.pop_front());
    end
    if (g >= 0 && q_ready) begin
      q.push_back(slot[g]);
      n_logged++;
      rr_ptr = (g + 1) % Srcs;
    end
    for (int s = 0; s < Srcs; s++) begin
      if (take[s]) begin
        slot_v[s]     = 1;
        slot[s].ev    = in_ev[s];
        slot[s].stamp = time_cnt;
      end else if (drain[s]) begin
        slot_v[s] = 0;
      end
    end
    for (int c = 0; c < FltClasses; c++) begin
      if (wok && rq.offset == FLT_CNT_CORRECTED + 4 * c) cnt[c] = 0;
      else cnt[c] = sat(cnt[c] + cls_sum[c]);
    end
    if (wok && rq.offset == FLT_CNT_DROP) drop = 0;
    else drop = sat(drop + drop_sum);
    if (drop_sum != 0) ovf = 1;
    else if (wok && rq.offset == FLT_STATUS && wmask[1] && rq.wdata[1]) ovf = 0;

    // ---- Actions of the input stage -----------------------------------------------------------
    for (int s = 0; s < Srcs; s++) begin
      if (!in_valid[s]) continue;
      if (s == FltPortRwdt) begin
        nmi_set[FLT_CAUSE_RWDT_BIT] = 1;
        if (in_ev[s].syndrome[1:0] == 2) begin
          safe_set |= rwdt_ctrl[1];
          reset_set |= rwdt_ctrl[2];
        end
      end else if (s == FltPortWdt) begin
        nmi_set[FLT_CAUSE_WDT_BIT] = 1;
        if (in_ev[s].syndrome[1:0] == 2) begin
          safe_set  = 1;
          reset_set = 1;
        end
      end else begin
        bit [3:0] a = act[in_ev[s].cls];
        nmi_set[in_ev[s].cls] |= a[0];
        fault_set[in_ev[s].cls] |= a[1];
        safe_set |= a[2];
        reset_set |= a[3];
        if (in_ev[s].kind == ib_pkg::EKIND_TIMEOUT) begin
          nmi_set[FLT_CAUSE_TIMEOUT_BIT] |= act_to[0];
          fault_set[FLT_CAUSE_TIMEOUT_BIT] |= act_to[1];
          safe_set |= act_to[2];
          reset_set |= act_to[3];
        end
      end
    end
    if (wok && rq.offset == FLT_NMI_CAUSE) nmi_clr = 7'(rq.wdata & wmask);
    if (wok && rq.offset == FLT_FAULT_CAUSE) fault_clr = 7'(rq.wdata & wmask);
    if (vif.nmi_ack) nmi_taken = nmi_cause;
    nmi_cause   = (nmi_cause & ~nmi_clr) | nmi_set;
    fault_cause = (fault_cause & ~fault_clr) | fault_set;
    safe |= safe_set;
    reset_req |= reset_set;
    if (vif.ev_valid[FltPortWdt]) begin
      wdt_num   = vif.ev[FltPortWdt].syndrome[1:0];
      wdt_early = vif.ev[FltPortWdt].syndrome[2];
    end

    // ---- Register writes ----------------------------------------------------------------------
    if (acc && rq.we && !err && locked) lock_viol = 1;
    else if (wok && rq.offset == FLT_STATUS && wmask[2] && rq.wdata[2]) lock_viol = 0;
    inj_axi_i = 0;
    inj_axi_d = 0;
    if (!(wok && rq.offset == FLT_INJ_CTRL)) begin
      inj_arm &= ~{vif.inject_ack.dc_tag_done, vif.inject_ack.ic_tag_done, vif.inject_ack.dc_done,
                   vif.inject_ack.dtcm_done, vif.inject_ack.itcm_done};
    end
    if (wok) begin
      case (rq.offset)
        FLT_CTRL:            if (m[0]) lock = 1;
        FLT_ACT_CORRECTED:   act[0] = m[3:0];
        FLT_ACT_UNCORRECTED: act[1] = m[3:0];
        FLT_ACT_FATAL:       act[2] = m[3:0];
        FLT_ACT_LATENT:      act[3] = m[3:0];
        FLT_ACT_TIMEOUT:     act_to = m[3:0];
        FLT_AXI_TIMEOUT:     axi_to = limit_val(m);
        FLT_PERIPH_TIMEOUT:  per_to = limit_val(m);
        FLT_RWDT_CTRL:       rwdt_ctrl = m[2:0];
        FLT_RWDT_LIMIT:      rwdt_limit = limit_val(m);
        FLT_WDT_CTRL: begin
          wdt_en = m[0];
          if (m[1]) wdt_lock = 1;
        end
        FLT_WDT_OPEN:        wdt_open = m;
        FLT_WDT_LIMIT:       wdt_limit = limit_val(m);
        FLT_INJ_CTRL: begin
          inj_arm   = m[4:0];
          inj_axi_i = m[8];
          inj_axi_d = m[9];
        end
        FLT_INJ_MASK_LO:     inj_mask[31:0] = m;
        FLT_INJ_MASK_HI:     inj_mask[38:32] = m[6:0];
        default:             ;
      endcase
    end

    // ---- Input stage and time -----------------------------------------------------------------
    for (int s = 0; s < Srcs; s++) begin
      in_valid[s] = vif.ev_valid[s];
      if (vif.ev_valid[s]) in_ev[s] = vif.ev[s];
    end
    time_cnt++;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.core_rst_n !== 1'b1) begin
        reset();
        continue;
      end
      if (!failed) step();
    end
  endtask

endclass : ib_fault_model
