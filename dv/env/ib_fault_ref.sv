// ib_fault_ref: model of the fault collector's log, counters, causes and actions, written from
// its specification chapter (fault collector and watchdogs), not from the RTL. step() is called
// once per core clock edge with the event pulses the detectors presented in the cycle before the
// edge (one ib_err_event_t per event port, the ports of the chapter's port table) and the page
// access of that cycle. An event pulsed in cycle t is in its input cycle t+1: counted per class
// (saturating), its action taken (cause bits, safe state, reset request; a watchdog event is
// known by its source field) and offered to its port's one-record slot, which takes it when
// empty or drained in the same cycle, else the event is dropped (CNT_DROP, OVERFLOW). Each
// cycle a round-robin arbiter (first full slot at or after the pointer, the pointer then moves
// past it) moves one record into the 8-record queue when the queue is not full. read() predicts
// a register read of the current cycle.
class ib_fault_ref;

  typedef struct {
    bit [3:0]  src;
    bit [2:0]  kind;
    bit [1:0]  cls;
    bit [2:0]  req;
    bit [31:0] addr;
    bit [6:0]  synd;
    bit [31:0] time_stamp;
  } rec_t;

  localparam int unsigned Srcs = 27;  // event ports (one per detector, port table)
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CntMax = 'hffff;
  // Register offsets
  localparam int unsigned OffCtrl = 'h000;
  localparam int unsigned OffStatus = 'h004;
  localparam int unsigned OffNmiCause = 'h008;
  localparam int unsigned OffFaultCause = 'h00c;
  localparam int unsigned OffAct = 'h010;  // 0x010 .. 0x020: corrected .. latent, timeout
  localparam int unsigned OffNmiTaken = 'h024;
  localparam int unsigned OffCnt = 'h030;  // 0x030 .. 0x03c per class, 0x040 drop
  localparam int unsigned OffCntDrop = 'h040;
  localparam int unsigned OffLogInfo = 'h050;
  localparam int unsigned OffLogAddr = 'h054;
  localparam int unsigned OffLogTime = 'h058;
  localparam int unsigned OffLogPop = 'h05c;
  localparam int unsigned OffTime = 'h060;
  localparam int unsigned OffAxiTmo = 'h070;
  localparam int unsigned OffPeriphTmo = 'h074;
  localparam int unsigned OffRwdtCtrl = 'h080;
  localparam int unsigned OffRwdtLimit = 'h084;
  localparam int unsigned OffWdtCtrl = 'h090;
  localparam int unsigned OffWdtOpen = 'h094;
  localparam int unsigned OffWdtLimit = 'h098;
  localparam int unsigned OffWdtKick = 'h09c;
  localparam int unsigned OffWdtStatus = 'h0a0;
  localparam int unsigned OffInjCtrl = 'h0b0;
  localparam int unsigned OffInjMaskLo = 'h0b4;
  localparam int unsigned OffInjMaskHi = 'h0b8;
  // Cause bits
  localparam int unsigned CauseTimeout = 4;
  localparam int unsigned CauseRwdt = 5;
  localparam int unsigned CauseWdt = 6;

  ib_pkg::ib_cfg_t cfg;
  // State
  bit [31:0] time_now;  // TIME in the current cycle
  bit [15:0] cnt[4];
  bit [15:0] cnt_drop;
  bit overflow;
  bit lock_viol;
  bit lock;
  bit [6:0] nmi_cause;
  bit [6:0] fault_cause;
  bit [3:0] act[5];
  bit [6:0] nmi_taken;
  bit safe;
  bit reset_req;
  bit [31:0] axi_tmo;
  bit [31:0] periph_tmo;
  bit [2:0] rwdt_ctrl;
  bit [31:0] rwdt_limit;
  bit wdt_en;
  bit wdt_lock;
  bit [31:0] wdt_open;
  bit [31:0] wdt_limit;
  bit [4:0] inj_arm;
  bit [31:0] inj_mask_lo;
  bit [6:0] inj_mask_hi;
  bit slot_v[Srcs];
  rec_t slot[Srcs];
  rec_t q[$];
  int unsigned rr_ptr;
  // Input registers: the pulses of the cycle before (their input cycle is the current one)
  bit [Srcs-1:0] in_valid;
  ib_pkg::ib_err_event_t in_ev[Srcs];
  // Statistics
  longint unsigned n_events;
  longint unsigned n_logged;
  longint unsigned n_dropped;
  longint unsigned n_popped;

  function new(ib_pkg::ib_cfg_t cfg);
    this.cfg = cfg;
    reset();
  endfunction

  function void reset();
    time_now = 0;
    foreach (cnt[i]) cnt[i] = 0;
    cnt_drop    = 0;
    overflow    = 0;
    lock_viol   = 0;
    lock        = 0;
    nmi_cause   = 0;
    fault_cause = 0;
    act[0]      = 0;
    act[1]      = 0;
    act[2]      = 4'h3;  // fatal: NMI and FAULT
    act[3]      = 0;
    act[4]      = 4'h1;  // timeout: NMI
    nmi_taken   = 0;
    safe        = 0;
    reset_req   = 0;
    axi_tmo     = cfg.AxiTimeoutReset;
    periph_tmo  = cfg.PeriphTimeoutReset;
    rwdt_ctrl   = 3'h1;
    rwdt_limit  = cfg.RetireWdtReset;
    wdt_en      = 0;
    wdt_lock    = 0;
    wdt_open    = 0;
    wdt_limit   = 32'h00ff_ffff;
    inj_arm     = 0;
    inj_mask_lo = 0;
    inj_mask_hi = 0;
    foreach (slot_v[i]) slot_v[i] = 0;
    q.delete();
    rr_ptr   = 0;
    in_valid = '0;
  endfunction

  function bit [31:0] status();
    return {
      20'h0, 4'(q.size()), 2'b00, reset_req, |fault_cause, safe, lock_viol, overflow, q.size() != 0
    };
  endfunction

  function bit [31:0] log_info();
    if (q.size() == 0) return '0;
    return {1'b1, 8'h0, q[0].synd, 1'b0, q[0].req, 2'b00, q[0].cls, 1'b0, q[0].kind, q[0].src};
  endfunction

  // Read of offset off in the current cycle: expected data, error, and a mask of the bits the
  // model predicts (the windowed watchdog's crossing flags are not modeled).
  function bit [31:0] read(int unsigned off, output bit err, output bit [31:0] mask);
    err  = 1'b0;
    mask = '1;
    case (off)
      OffCtrl: return {31'h0, lock};
      OffStatus: return status();
      OffNmiCause: return {25'h0, nmi_cause};
      OffFaultCause: return {25'h0, fault_cause};
      OffAct, OffAct + 4, OffAct + 8, OffAct + 12, OffAct + 16: return {28'h0, act[(off-OffAct)/4]};
      OffNmiTaken: return {25'h0, nmi_taken};
      OffCnt, OffCnt + 4, OffCnt + 8, OffCnt + 12: return {16'h0, cnt[(off-OffCnt)/4]};
      OffCntDrop: return {16'h0, cnt_drop};
      OffLogInfo: return log_info();
      OffLogAddr: return q.size() != 0 ? q[0].addr : '0;
      OffLogTime: return q.size() != 0 ? q[0].time_stamp : '0;
      OffTime: return time_now;
      OffAxiTmo: return axi_tmo;
      OffPeriphTmo: return periph_tmo;
      OffRwdtCtrl: return {29'h0, rwdt_ctrl};
      OffRwdtLimit: return rwdt_limit;
      OffWdtCtrl: begin
        mask = ~32'h4;  // CFG_BUSY
        return {30'h0, wdt_lock, wdt_en};
      end
      OffWdtOpen: return wdt_open;
      OffWdtLimit: return wdt_limit;
      OffWdtKick: return '0;
      OffWdtStatus: begin
        mask = '0;
        return '0;
      end
      OffInjCtrl: return {27'h0, inj_arm};
      OffInjMaskLo: return inj_mask_lo;
      OffInjMaskHi: return {25'h0, inj_mask_hi};
      default: begin
        err = 1'b1;  // not listed, LOG_POP
        return '0;
      end
    endcase
  endfunction

  local function bit [15:0] sat_inc(bit [15:0] v);
    return (v == CntMax) ? v : v + 1;
  endfunction

  local function bit [31:0] merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] be);
    bit [31:0] m = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    return (old & ~m) | (wdata & m);
  endfunction

  // Expected error of a write (read-only registers); a locked register ignores it, no error.
  function bit write_err(int unsigned off);
    return off inside {OffNmiTaken, OffLogInfo, OffLogAddr, OffLogTime, OffTime, OffWdtStatus} ||
        (off > OffInjMaskHi) || !(off inside {OffCtrl, OffStatus, OffNmiCause, OffFaultCause,
        OffAct, OffAct + 4, OffAct + 8, OffAct + 12, OffAct + 16, OffCnt, OffCnt + 4, OffCnt + 8,
        OffCnt + 12, OffCntDrop, OffLogPop, OffAxiTmo, OffPeriphTmo, OffRwdtCtrl, OffRwdtLimit,
        OffWdtCtrl, OffWdtOpen, OffWdtLimit, OffWdtKick, OffInjCtrl, OffInjMaskLo,
        OffInjMaskHi});
  endfunction

  // One edge, ending the current cycle: the events in their input cycle (pulsed the cycle
  // before) are counted, acted on and enter their slots; the page write of the cycle takes
  // effect; the arbiter moves a record; TIME advances; the pulses of the cycle (ev_*) enter the
  // input registers. in_cycle returns the records of the events of the input cycle.
  // ev_valid/ev: the event ports; wr/off/be/wdata: a page write without error;
  // nmi_ack: the core reported an NMI taken in that cycle; inj_done: target done pulses.
  function void step(bit [Srcs-1:0] ev_valid, ib_pkg::ib_err_event_t ev[Srcs], bit wr,
                     int unsigned off, bit [3:0] be, bit [31:0] wdata, bit nmi_ack,
                     bit [4:0] inj_done, ref rec_t in_cycle[$]);
    bit [ 6:0] nmi_set = '0;
    bit [ 6:0] fault_set = '0;
    bit [ 6:0] nmi_clr = '0;
    bit [ 6:0] fault_clr = '0;
    bit        drained        [Srcs];
    bit        popped = 1'b0;
    bit [31:0] w = '0;
    bit        locked_reg;
    foreach (drained[i]) drained[i] = 1'b0;
    if (nmi_ack) nmi_taken = nmi_cause;
    // Arbiter: one full slot into the queue when it is not full
    if (q.size() < QueueDepth) begin
      for (int k = 0; k < Srcs; k++) begin
        int unsigned i = (rr_ptr + k) % Srcs;
        if (slot_v[i]) begin
          q.push_back(slot[i]);
          slot_v[i]  = 1'b0;
          drained[i] = 1'b1;
          rr_ptr     = (i + 1) % Srcs;
          n_logged++;
          break;
        end
      end
    end
    // Events of the input cycle
    in_cycle.delete();
    for (int s = 0; s < Srcs; s++) begin
      if (in_valid[s]) begin
        rec_t       r;
        bit   [3:0] a = '0;
        r.src        = 4'(in_ev[s].src);
        r.kind       = 3'(in_ev[s].kind);
        r.cls        = 2'(in_ev[s].cls);
        r.req        = 3'(in_ev[s].requester);
        r.addr       = in_ev[s].addr;
        r.synd       = 7'(in_ev[s].syndrome);
        r.time_stamp = time_now;
        in_cycle.push_back(r);
        n_events++;
        cnt[r.cls] = sat_inc(cnt[r.cls]);
        if (in_ev[s].src == ib_pkg::ESRC_RETIRE_WDT) begin
          nmi_set[CauseRwdt] = 1'b1;
          if (r.synd[1:0] == 2 && rwdt_ctrl[1]) safe = 1'b1;
          if (r.synd[1:0] == 2 && rwdt_ctrl[2]) reset_req = 1'b1;
        end else if (in_ev[s].src == ib_pkg::ESRC_WDT) begin
          nmi_set[CauseWdt] = 1'b1;
          if (r.synd[1:0] == 2) begin
            safe      = 1'b1;
            reset_req = 1'b1;
          end
        end else begin
          a = act[r.cls];
          if (a[0]) nmi_set[r.cls] = 1'b1;
          if (a[1]) fault_set[r.cls] = 1'b1;
          if (r.kind == 3'(ib_pkg::EKIND_TIMEOUT)) begin
            if (act[4][0]) nmi_set[CauseTimeout] = 1'b1;
            if (act[4][1]) fault_set[CauseTimeout] = 1'b1;
            a |= act[4];
          end
          if (a[2]) safe = 1'b1;
          if (a[3]) reset_req = 1'b1;
        end
        if (!slot_v[s] || drained[s]) begin
          slot_v[s] = 1'b1;
          slot[s]   = r;
        end else begin
          cnt_drop = sat_inc(cnt_drop);
          overflow = 1'b1;
          n_dropped++;
        end
      end
    end
    // Page write
    if (wr) begin
      locked_reg = (lock && (off inside {OffAct, OffAct + 4, OffAct + 8, OffAct + 12, OffAct + 16,
                                         OffAxiTmo, OffPeriphTmo, OffRwdtCtrl, OffRwdtLimit,
                                         OffInjCtrl, OffInjMaskLo, OffInjMaskHi})) ||
          (wdt_lock && (off inside {OffWdtCtrl, OffWdtOpen, OffWdtLimit}));
      if (locked_reg) begin
        lock_viol = 1'b1;
      end else begin
        case (off)
          OffCtrl: if (be[0] && wdata[0]) lock = 1'b1;
          OffStatus: begin
            if (be[0] && wdata[1]) overflow = 1'b0;
            if (be[0] && wdata[2]) lock_viol = 1'b0;
          end
          OffNmiCause: if (be[0]) nmi_clr = wdata[6:0];
          OffFaultCause: if (be[0]) fault_clr = wdata[6:0];
          OffAct, OffAct + 4, OffAct + 8, OffAct + 12, OffAct + 16:
          if (be[0]) act[(off-OffAct)/4] = wdata[3:0];
          OffCnt, OffCnt + 4, OffCnt + 8, OffCnt + 12: cnt[(off-OffCnt)/4] = 0;
          OffCntDrop: cnt_drop = 0;
          OffLogPop: popped = 1'b1;
          OffAxiTmo: begin
            axi_tmo = merge(axi_tmo, wdata, be);
            if (axi_tmo == 0) axi_tmo = 1;
          end
          OffPeriphTmo: begin
            periph_tmo = merge(periph_tmo, wdata, be);
            if (periph_tmo == 0) periph_tmo = 1;
          end
          OffRwdtCtrl: if (be[0]) rwdt_ctrl = wdata[2:0];
          OffRwdtLimit: rwdt_limit = merge(rwdt_limit, wdata, be);
          OffWdtCtrl:
          if (be[0]) begin
            wdt_en = wdata[0];
            if (wdata[1]) wdt_lock = 1'b1;
          end
          OffWdtOpen: wdt_open = merge(wdt_open, wdata, be);
          OffWdtLimit: wdt_limit = merge(wdt_limit, wdata, be);
          OffInjCtrl: if (be[0]) inj_arm = wdata[4:0];
          OffInjMaskLo: inj_mask_lo = merge(inj_mask_lo, wdata, be);
          OffInjMaskHi: if (be[0]) inj_mask_hi = wdata[6:0];
          default: ;
        endcase
      end
    end
    inj_arm &= ~inj_done;
    // Causes: set wins over a clear of the same cycle
    nmi_cause   = (nmi_cause & ~nmi_clr) | nmi_set;
    fault_cause = (fault_cause & ~fault_clr) | fault_set;
    if (popped && q.size() != 0) begin
      void'(q.pop_front());
      n_popped++;
    end
    time_now++;
    in_valid = ev_valid;
    foreach (in_ev[i]) in_ev[i] = ev[i];
  endfunction

endclass : ib_fault_ref
