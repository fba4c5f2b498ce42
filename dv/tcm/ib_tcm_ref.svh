// ib_tcm_ref: reference model and checker of one ib_tcm_ctrl, written from the TCM contract
// (unit-interface and TCM chapters of the specification). Every cycle, at the falling edge, it
//   - checks the read responses due from the previous cycle's grants (valid exactly one cycle
//     after a granted read, corrected data, corr/uncorr flags) and axi_wr_err_o;
//   - checks the error event due from the grants of two cycles ago (class, requester, address,
//     syndrome, choice of one event and err_lost_o);
//   - computes the grants of both banks from the requests and its own copy of the registered
//     state (RMW busy, lock, AXI and drain starvation counters and flags, hold, turn) and
//     compares them with the DUT's;
//   - applies the granted accesses to its memory model and logs the AXI slave's grants for the
//     AXI master's checks;
//   - measures request waits and checks the configured bounds;
//   - injects single- and double-bit errors into idle words through the harness's back door;
//   - models the write-back register of each bank (ECC recovery: loaded from a read's corrected
//     halves, granted below the AXI slave, cancelled by a write to its word) and the error
//     injection port (carrier write, flipped half, done pulse);
//   - checks the write data (enabled bytes) and byte enables at each bank's input against the
//     write the bank would grant with only the write requests presented (the write select:
//     independent of the read requests and of the grant; the injection's carrier follows it);
//   - models the dropped-read input (data_drop_i: no event and no write-back from the data
//     port's read of the last cycle), the data port's reads outside the window (answered from
//     the word of the offset bits, no event, no write-back) and the data port's stale flag (data_stale_o: a write
//     other than a write-back was granted to the word of the data port's last granted read
//     since that read).
class ib_tcm_ref;

  localparam int unsigned NumPorts = 5;
  localparam int unsigned PCoreA = 0;
  localparam int unsigned PCoreB = 1;
  localparam int unsigned PDrain = 2;
  localparam int unsigned PAxi = 3;
  localparam int unsigned PScrub = 4;
  localparam int WinFix = -2;  // winner code of a bank's write-back

  // Error event expected from one half.
  typedef struct {
    ib_pkg::ib_err_class_e cls;
    ib_pkg::ib_err_req_e   requester;
    bit [31:0]             addr;
    bit [6:0]              syndrome;
    int unsigned           order;      // bank * 2 + half
  } event_t;

  string name;
  int unsigned tcm;  // 0: ITCM, 1: DTCM
  ib_pkg::ib_err_src_e src;
  bit [31:0] base;
  int unsigned size_bytes;
  virtual ib_tcm_port_if vport[NumPorts];
  virtual ib_tcm_err_if verr;
  ib_tcm_backdoor bd;
  ib_tcm_mem_model mem;
  ib_tcm_grant_log log;

  // Copy of the controller's registered state.
  bit busy[2];
  bit lock[2];
  bit starve_axi[2];
  bit starve_drain[2];
  int unsigned lost_axi[2];
  int unsigned lost_drain[2];
  bit hold[2];
  bit turn[2];  // set: the drain is served when both starve
  bit starve_scrub[2];
  int unsigned lost_scrub[2];
  bit sturn[2];  // set: a starving scrubber is served before a starving AXI slave or drain
  int unsigned starve_limit;
  int unsigned scrub_starve_limit;
  // Write-back register per bank, and the corrected read of the last cycle per bank.
  bit fix_valid[2];
  int unsigned fix_word[2];
  bit [1:0] fix_half[2];
  bit [63:0] fix_data[2];
  bit cand_valid[2];
  bit cand_data_port[2];  // the candidate comes from the data port's read
  int unsigned cand_word[2];
  bit [1:0] cand_half[2];
  bit [63:0] cand_data[2];
  // Data port (core A of this bench's controllers): word of its last granted read and the
  // expected stale flag.
  int unsigned data_port = PCoreA;
  int unsigned watch_word;
  bit exp_stale;
  int unsigned stale_sets;  // cycles the flag rose
  int unsigned drops;  // dropped data-port reads
  int unsigned drop_withheld;  // ... whose event or write-back the drop withheld
  int unsigned out_reads;  // data-port reads outside the window (unused EX reads)
  int unsigned out_withheld;  // ... of a word with an error (no event, no write-back)
  int unsigned wsel_checked;  // bank cycles with a write selected, data checked
  int unsigned wsel_read;  // ... of which the bank granted a read
  // Error injection port: used until the arm falls; done pulse expected in the next cycle.
  bit inj_used;
  bit exp_inj_done;
  // Expectations for the next cycle and the one after.
  bit exp_rsp[NumPorts];
  bit exp_rsp_known[NumPorts];
  ib_pkg::ib_mem_rsp_t exp_rsp_val[NumPorts];
  bit exp_wr_err;
  event_t ev_due_next[$];
  event_t ev_due_now[$];
  bit ev_skip_next;
  bit ev_skip_now;
  // Words accessed in this cycle and the previous two (injection and reset).
  bit words_now[int unsigned];
  bit words_1[int unsigned];
  bit words_2[int unsigned];
  bit in_reset;
  // Knobs
  int unsigned inject_per_mille;  // chance of an injection per cycle
  int unsigned core_wait_limit;  // 0: not checked
  int unsigned axi_wait_limit;  // 0: not checked
  int unsigned drain_wait_limit;  // 0: not checked
  int unsigned scrub_wait_limit;  // 0: not checked
  bit check_core_a_only;  // core wait bound applies to core A
  // Statistics
  int unsigned wait_cnt[NumPorts];
  int unsigned axi_req_wait;  // unlocked cycles the current AXI request has waited
  int unsigned axi_port_wait;  // unlocked cycles the AXI port has waited
  int unsigned axi_req_extra;  // bound extension: scrub starvation grants during the wait
  int unsigned axi_port_extra;
  int unsigned drain_req_extra;
  ib_pkg::ib_tcm_req_t axi_req_prev;  // AXI request of the previous cycle
  bit axi_prev_waiting;  // it was presented and not granted
  int unsigned max_axi_req_wait;
  int unsigned drain_req_wait;  // cycles the current drain request has waited, lock cycles not
                                // counted
  int unsigned max_drain_req_wait;
  int unsigned scrub_req_wait;  // unlocked cycles the current scrub request has waited
  int unsigned max_scrub_req_wait;
  int unsigned scrub_starve_wins;
  int unsigned max_wait[NumPorts];
  int unsigned grants[NumPorts];
  int unsigned rmw_grants;
  int unsigned locked_reads;
  int unsigned starve_wins;
  int unsigned starve_wins_drain;
  int unsigned turn_wins;  // starvation grants with both starving
  int unsigned hold_core_wins;  // core grants in a hold cycle with a starving requester
  int unsigned events_checked;
  int unsigned lost_checked;  // cycles with two or more events of this TCM
  int unsigned rsp_checked;
  int unsigned corr_seen;
  int unsigned uncorr_seen;
  int unsigned dropped_merges;
  int unsigned injected_single;
  int unsigned injected_double;
  int unsigned cycles;
  int unsigned fix_loads;  // write-back registers loaded
  int unsigned fix_writes;  // write-backs granted
  int unsigned fix_cancels;  // write-backs cancelled by a newer write
  int unsigned fix_skipped;  // corrected reads not queued (register full or word written)
  int unsigned inj_applied;  // injections through the port
  string history[$];  // last cycles, printed on a failure
  string last_axi_write;  // the last AXI write granted, for messages

  function new(string n, int unsigned t, ib_pkg::ib_err_src_e s, bit [31:0] b, int unsigned size,
               ib_hsiao_model code, ib_tcm_grant_log l);
    name               = n;
    tcm                = t;
    src                = s;
    base               = b;
    size_bytes         = size;
    mem                = new(size, code);
    log                = l;
    starve_limit       = 2;
    scrub_starve_limit = 16;
    scrub_wait_limit   = 0;
    inject_per_mille   = 0;
    core_wait_limit    = 0;
    axi_wait_limit     = 0;
    drain_wait_limit   = 0;
    check_core_a_only  = 1'b1;
    clear_state();
    foreach (max_wait[p]) max_wait[p] = 0;
    max_axi_req_wait   = 0;
    max_drain_req_wait = 0;
    max_scrub_req_wait = 0;
    axi_req_wait       = 0;
    axi_prev_waiting   = 1'b0;
    foreach (grants[p]) grants[p] = 0;
  endfunction

  function void clear_state();
    foreach (busy[b]) begin
      busy[b]         = 1'b0;
      lock[b]         = 1'b0;
      starve_axi[b]   = 1'b0;
      starve_drain[b] = 1'b0;
      lost_axi[b]     = 0;
      lost_drain[b]   = 0;
      hold[b]         = 1'b0;
      turn[b]         = 1'b0;
      starve_scrub[b] = 1'b0;
      lost_scrub[b]   = 0;
      sturn[b]        = 1'b0;
    end
    drain_req_wait  = 0;
    scrub_req_wait  = 0;
    axi_req_wait    = 0;
    axi_port_wait   = 0;
    axi_req_extra   = 0;
    axi_port_extra  = 0;
    drain_req_extra = 0;
    foreach (exp_rsp[p]) begin
      exp_rsp[p]  = 1'b0;
      wait_cnt[p] = 0;
    end
    exp_wr_err = 1'b0;
    foreach (fix_valid[b]) begin
      fix_valid[b]  = 1'b0;
      cand_valid[b] = 1'b0;
    end
    inj_used     = 1'b0;
    exp_inj_done = 1'b0;
    exp_stale    = 1'b1;
    ev_due_next.delete();
    ev_due_now.delete();
    ev_skip_next = 1'b0;
    ev_skip_now  = 1'b0;
  endfunction

  function void fail(string msg);
    foreach (history[i]) $display("%s", history[i]);
    tb_fail("tcm", $sformatf("%s: %s", name, msg));
  endfunction

  static function string port_name(int unsigned p);
    case (p)
      PCoreA:  return "core A";
      PCoreB:  return "core B";
      PDrain:  return "drain";
      PAxi:    return "AXI";
      default: return "scrub";
    endcase
  endfunction

  static function ib_pkg::ib_err_req_e port_req(int unsigned p);
    case (p)
      PCoreA:  return ib_pkg::EREQ_CORE_A;
      PCoreB:  return ib_pkg::EREQ_CORE_B;
      PDrain:  return ib_pkg::EREQ_DRAIN;
      PAxi:    return ib_pkg::EREQ_AXI;
      default: return ib_pkg::EREQ_SCRUB;
    endcase
  endfunction

  // Class of an error per the contract's table.
  static function ib_pkg::ib_err_class_e err_class(int unsigned p, int errs, bit rmw);
    if (errs == 1) return ib_pkg::ECLS_CORRECTED;
    if (!rmw && (p == PCoreA || p == PCoreB || p == PAxi)) return ib_pkg::ECLS_UNCORRECTED;
    if (rmw && p == PAxi) return ib_pkg::ECLS_UNCORRECTED;
    return ib_pkg::ECLS_FATAL;
  endfunction

  static function int unsigned class_rank(ib_pkg::ib_err_class_e c);
    case (c)
      ib_pkg::ECLS_FATAL:       return 0;
      ib_pkg::ECLS_UNCORRECTED: return 1;
      default:                  return 2;
    endcase
  endfunction

  function int unsigned word_of(bit [31:0] addr);
    return (addr - base) >> 3;
  endfunction

  // Word of the offset bits of any address (the window is aligned to its size).
  function int unsigned word_in(bit [31:0] addr);
    return (addr & (size_bytes - 1)) >> 3;
  endfunction

  // Priority: core B, core A, drain, AXI slave, scrubber.
  static function int unsigned prio_port(int unsigned k);
    int unsigned order[NumPorts] = '{PCoreB, PCoreA, PDrain, PAxi, PScrub};
    return order[k];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Per-cycle check
  // Write select of bank b: the requester the bank would grant with only the write requests
  // presented (the same rules; the starvation flags see all requests). -1: none, WinFix: the
  // write-back.
  function int write_cand(int unsigned b, bit req[NumPorts], bit bank_of[NumPorts]);
    bit wr            [NumPorts];
    bit axi_starves;
    bit drain_starves;
    bit scrub_starves;
    int served;
    // The core ports' writes are deferred (written from the bank's registers in the next cycle)
    // and are never the write select.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      wr[p] = req[p] && bank_of[p] == b && vport[p].req.we && p != PCoreA && p != PCoreB;
    end
    axi_starves   = starve_axi[b] && req[PAxi] && bank_of[PAxi] == b;
    drain_starves = starve_drain[b] && req[PDrain] && bank_of[PDrain] == b;
    scrub_starves = starve_scrub[b] && req[PScrub] && bank_of[PScrub] == b;
    if (busy[b]) return -1;
    if (lock[b]) return wr[PCoreA] ? int'(PCoreA) : -1;
    if (axi_starves || drain_starves || scrub_starves) begin
      if (scrub_starves && (sturn[b] || !(axi_starves || drain_starves))) served = PScrub;
      else served = (drain_starves && (!axi_starves || turn[b])) ? PDrain : PAxi;
      if (hold[b] && wr[PCoreB]) return PCoreB;
      if (hold[b] && wr[PCoreA]) return PCoreA;
      return wr[served] ? served : -1;
    end
    for (int unsigned k = 0; k < NumPorts; k++) begin
      int unsigned p;
      p = prio_port(k);
      if (p == PScrub && fix_valid[b]) return WinFix;
      if (wr[p]) return p;
    end
    return fix_valid[b] ? WinFix : -1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  task step();
    bit req[NumPorts];
    bit bank_of[NumPorts];
    bit exp_gnt[NumPorts];
    int winner[2];
    bit starve_grant[2];
    bit scrub_starving[2];  // the scrubber starves and requests the bank
    bit lock_before[2];
    bit busy_n[2];
    bit lock_n[2];
    bit core_a_granted;
    bit next_rsp[NumPorts];
    bit next_rsp_known[NumPorts];
    ib_pkg::ib_mem_rsp_t next_rsp_val[NumPorts];
    bit next_wr_err;
    event_t ev_new[$];
    bit ev_skip_new;
    bit wr_bank[2];  // a write (not the write-back) is granted
    int unsigned wr_bank_word[2];  // its word
    bit new_cand[2];  // corrected read of this cycle
    int unsigned new_word[2];
    bit [1:0] new_half[2];
    bit [63:0] new_data[2];
    bit new_data_port[2];  // the corrected read of this cycle is the data port's
    int inj_bank;  // bank of the injection carrier, -1 none
    int wcand[2];  // write select per bank

    cycles++;
    if (!verr.rst_n) begin
      if (!in_reset) begin
        // Writes granted in the last two cycles may be incomplete: their words are unknown
        // until the test writes them again.
        foreach (words_1[w]) mem.set_unknown(w);
        foreach (words_2[w]) mem.set_unknown(w);
        foreach (words_now[w]) mem.set_unknown(w);
      end
      // A write presented during the reset may or may not reach the RAM.
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (vport[p].valid === 1'b1 && vport[p].req.we && vport[p].req.addr >= base
            && vport[p].req.addr - base < size_bytes) begin
          mem.set_unknown(word_of(vport[p].req.addr));
        end
      end
      in_reset = 1'b1;
      clear_state();
      words_now.delete();
      words_1.delete();
      words_2.delete();
      return;
    end
    in_reset = 1'b0;

    // 1. Responses of the previous cycle's grants.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (p == PDrain) continue;
      if (vport[p].rsp_valid !== exp_rsp[p]) begin
        fail($sformatf("%s rsp_valid %b, expected %b", port_name(p), vport[p].rsp_valid, exp_rsp[p]
             ));
      end
      if (exp_rsp[p] && exp_rsp_known[p]) begin
        ib_pkg::ib_mem_rsp_t r;
        r = vport[p].rsp;
        if (r.rdata !== exp_rsp_val[p].rdata || r.corr !== exp_rsp_val[p].corr
            || r.uncorr !== exp_rsp_val[p].uncorr || r.err !== 1'b0) begin
          fail($sformatf(
               "%s response data %h corr %b uncorr %b err %b, expected %h %b %b 0",
               port_name(
                   p
               ),
               r.rdata,
               r.corr,
               r.uncorr,
               r.err,
               exp_rsp_val[p].rdata,
               exp_rsp_val[p].corr,
               exp_rsp_val[p].uncorr
               ));
        end
        rsp_checked++;
        if (r.corr != 0) corr_seen++;
        if (r.uncorr != 0) uncorr_seen++;
      end
    end
    if (verr.data_stale !== exp_stale) begin
      fail($sformatf(
           "data_stale_o %b, expected %b (word %0d)", verr.data_stale, exp_stale, watch_word));
    end
    if (verr.inject_done !== exp_inj_done) begin
      fail($sformatf("inject_done_o %b, expected %b", verr.inject_done, exp_inj_done));
    end
    if (vport[PAxi].wr_err !== exp_wr_err) begin
      fail($sformatf(
           "axi_wr_err_o %b, expected %b (%s)", vport[PAxi].wr_err, exp_wr_err, last_axi_write));
    end

    // 2. Error event due now. A dropped data-port read of the last cycle gives no event (due in
    // the next cycle) and no write-back candidate.
    if (verr.data_drop === 1'b1) begin
      bit     withheld = 1'b0;
      event_t keep            [$];
      drops++;
      foreach (ev_due_next[i]) begin
        if (ev_due_next[i].requester == port_req(data_port)) withheld = 1'b1;
        else keep.push_back(ev_due_next[i]);
      end
      ev_due_next = keep;
      for (int unsigned b = 0; b < 2; b++) begin
        if (cand_valid[b] && cand_data_port[b]) begin
          cand_valid[b] = 1'b0;
          withheld      = 1'b1;
        end
      end
      if (withheld) drop_withheld++;
    end
    check_events();

    // 3. Arbitration.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      req[p]     = (vport[p].valid === 1'b1);
      bank_of[p] = vport[p].req.addr[3];
      exp_gnt[p] = 1'b0;
    end
    for (int unsigned b = 0; b < 2; b++) begin
      bit axi_starves;
      bit drain_starves;
      bit scrub_starves;
      winner[b]         = -1;
      starve_grant[b]   = 1'b0;
      axi_starves       = starve_axi[b] && req[PAxi] && bank_of[PAxi] == b;
      drain_starves     = starve_drain[b] && req[PDrain] && bank_of[PDrain] == b;
      scrub_starves     = starve_scrub[b] && req[PScrub] && bank_of[PScrub] == b;
      scrub_starving[b] = scrub_starves;
      if (busy[b]) begin
        winner[b] = -1;
      end else if (lock[b]) begin
        if (req[PCoreA] && bank_of[PCoreA] == b) winner[b] = PCoreA;
      end else if (axi_starves || drain_starves || scrub_starves) begin
        // Rule 3: the served starving requester (the scrubber when it starves alone or its turn
        // is set, else the drain when both starve and the turn is set); in a hold cycle a core
        // request (core B before core A) goes first.
        int served;
        if (scrub_starves && (sturn[b] || !(axi_starves || drain_starves))) served = PScrub;
        else served = (drain_starves && (!axi_starves || turn[b])) ? PDrain : PAxi;
        if (hold[b] && req[PCoreB] && bank_of[PCoreB] == b) begin
          winner[b] = PCoreB;
          hold_core_wins++;
        end else if (hold[b] && req[PCoreA] && bank_of[PCoreA] == b) begin
          winner[b] = PCoreA;
          hold_core_wins++;
        end else begin
          winner[b]       = served;
          starve_grant[b] = 1'b1;
          starve_wins++;
          if (served == PDrain) starve_wins_drain++;
          if (served == PScrub) scrub_starve_wins++;
          if (axi_starves && drain_starves) turn_wins++;
        end
      end else begin
        // Rule 4: core B, core A, drain, AXI slave, write-back, scrubber.
        for (int unsigned k = 0; k < NumPorts; k++) begin
          int unsigned p;
          p = prio_port(k);
          if (p == PScrub && fix_valid[b]) begin
            winner[b] = WinFix;
            break;
          end
          if (req[p] && bank_of[p] == b) begin
            winner[b] = p;
            break;
          end
        end
        if (winner[b] == -1 && fix_valid[b]) winner[b] = WinFix;
      end
      if (winner[b] >= 0) exp_gnt[winner[b]] = 1'b1;
    end
    // Write data at the bank inputs: that of the write select, whatever the bank grants.
    for (int unsigned b = 0; b < 2; b++) begin
      bit [63:0] wd;
      bit [63:0] bm;
      bit [ 7:0] wb;
      wcand[b] = write_cand(b, req, bank_of);
      if (wcand[b] == -1) continue;
      if (wcand[b] == WinFix) begin
        wd = fix_data[b];
        wb = {{4{fix_half[b][1]}}, {4{fix_half[b][0]}}};
      end else begin
        wd = vport[wcand[b]].req.wdata;
        wb = vport[wcand[b]].req.be;
      end
      // Only the enabled bytes are written.
      for (int unsigned k = 0; k < 8; k++) bm[8*k+:8] = {8{wb[k]}};
      if (((verr.bank_wdata[b] ^ wd) & bm) !== '0 || verr.bank_be[b] !== wb) begin
        fail($sformatf(
             "bank %0d write data %h be %b, expected %h %b (write of %s, winner %0d)",
             b,
             verr.bank_wdata[b],
             verr.bank_be[b],
             wd,
             wb,
             (wcand[b] == WinFix) ? "write-back" : port_name(
                 wcand[b]
             ),
             winner[b]
             ));
      end
      wsel_checked++;
      if (winner[b] >= 0 && !vport[winner[b]].req.we) wsel_read++;
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (vport[p].gnt !== exp_gnt[p]) begin
        for (int unsigned q = 0; q < NumPorts; q++) begin
          $display("%s: %s valid %b addr %h we %b be %b lock %b gnt %b (expected %b)", name,
                   port_name(q), req[q], vport[q].req.addr, vport[q].req.we, vport[q].req.be,
                   vport[q].req.lock, vport[q].gnt, exp_gnt[q]);
        end
        fail($sformatf(
             "%s gnt %b, expected %b (valid %b bank %0d; busy %b%b lock %b%b starve AXI %b%b %s",
             port_name(
                 p
             ),
             vport[p].gnt,
             exp_gnt[p],
             req[p],
             bank_of[p],
             busy[1],
             busy[0],
             lock[1],
             lock[0],
             starve_axi[1],
             starve_axi[0],
             $sformatf(
                 "drain %b%b hold %b%b turn %b%b)",
                 starve_drain[1],
                 starve_drain[0],
                 hold[1],
                 hold[0],
                 turn[1],
                 turn[0]
             )
             ));
      end
    end

    begin
      string line;
      line = $sformatf(
          "%s %0t: busy %b%b lock %b%b starve AXI %b%b drain %b%b hold %b%b turn %b%b %s",
          name,
          $time,
          busy[1],
          busy[0],
          lock[1],
          lock[0],
          starve_axi[1],
          starve_axi[0],
          starve_drain[1],
          starve_drain[0],
          hold[1],
          hold[0],
          turn[1],
          turn[0],
          $sformatf(
              "lost AXI %0d/%0d drain %0d/%0d limit %0d |",
              lost_axi[1],
              lost_axi[0],
              lost_drain[1],
              lost_drain[0],
              starve_limit
          )
      );
      for (int unsigned q = 0; q < NumPorts; q++) begin
        if (req[q]) begin
          line = {
            line,
            $sformatf(
                " %s:b%0d%s%s%s",
                port_name(
                    q
                ),
                bank_of[q],
                vport[q].req.we ? "w" : "r",
                vport[q].req.lock ? "L" : "",
                exp_gnt[q] ? "*" : ""
            )
          };
        end
      end
      history.push_back(line);
      if (history.size() > 12) void'(history.pop_front());
    end

    // 4. Granted accesses.
    foreach (next_rsp[p]) next_rsp[p] = 1'b0;
    next_wr_err    = 1'b0;
    ev_skip_new    = 1'b0;
    core_a_granted = 1'b0;
    busy_n         = '{1'b0, 1'b0};
    lock_n         = lock;
    wr_bank        = '{1'b0, 1'b0};
    wr_bank_word   = '{0, 0};
    new_cand       = '{1'b0, 1'b0};
    new_half       = '{2'b00, 2'b00};
    new_data       = '{64'd0, 64'd0};
    new_data_port  = '{1'b0, 1'b0};
    new_word       = '{0, 0};
    // Injection carrier: the selected write of a bank, with a byte enabled, by the drain or the
    // AXI slave (bank 0's when both banks have one); applied when that write is granted. When no
    // bank has one: a granted core write with a byte enabled (bank 0's first), which the bank
    // writes in the next cycle.
    inj_bank       = -1;
    if (verr.inject_arm === 1'b1 && !inj_used) begin
      bit car       [2];
      int flip_bank;
      for (int b = 0; b < 2; b++) begin
        car[b] = wcand[b] >= 0 && wcand[b] != PScrub && wcand[b] != WinFix
              && vport[wcand[b]].req.be != '0;
      end
      flip_bank = car[0] ? 0 : (car[1] ? 1 : -1);
      if (flip_bank >= 0 && winner[flip_bank] == wcand[flip_bank]) inj_bank = flip_bank;
      if (flip_bank < 0) begin
        for (int b = 1; b >= 0; b--) begin
          if ((winner[b] == PCoreA || winner[b] == PCoreB) && vport[winner[b]].req.we
              && vport[winner[b]].req.be != '0) begin
            inj_bank = b;
          end
        end
      end
    end
    for (int unsigned p = 0; p < NumPorts; p++) begin
      ib_pkg::ib_tcm_req_t            r;
      int unsigned                    word;
      ib_tcm_mem_model::half_result_t res  [2];
      bit                             out;
      if (!exp_gnt[p]) continue;
      r = vport[p].req;
      grants[p]++;
      // A read of the data port may lie outside the window (the core's unused EX read): it
      // reads the word of the address's offset bits, answers, and gives no event and no
      // write-back candidate.
      out = (r.addr < base || r.addr - base >= size_bytes);
      if (out && (p != data_port || r.we)) begin
        fail($sformatf("%s granted address %h outside the TCM", port_name(p), r.addr));
      end
      word            = out ? word_in(r.addr) : word_of(r.addr);
      words_now[word] = 1'b1;
      if (p == PCoreA) core_a_granted = 1'b1;
      if (!r.we) begin
        bit [63:0] data;
        bit [ 1:0] corr;
        bit [ 1:0] uncorr;
        bit        known;
        if (p == PDrain) fail("drain read");
        mem.read(word, data, corr, uncorr, known, res);
        next_rsp[p]            = 1'b1;
        next_rsp_known[p]      = known;
        next_rsp_val[p].rdata  = data;
        next_rsp_val[p].corr   = corr;
        next_rsp_val[p].uncorr = uncorr;
        next_rsp_val[p].err    = 1'b0;
        if (p == PAxi) begin
          ib_tcm_grant g;
          g        = new();
          g.tcm    = tcm;
          g.at     = $time;
          g.addr   = r.addr;
          g.we     = 1'b0;
          g.known  = known;
          g.rdata  = data;
          g.uncorr = uncorr;
          log.rd.push_back(g);
        end
        if (p == PCoreA && r.lock) locked_reads++;
        if (out) begin
          out_reads++;
          if (res[0].errs > 0 || res[1].errs > 0) out_withheld++;
          continue;
        end
        // A corrected half is a write-back candidate for the next cycle.
        for (int unsigned h = 0; h < 2; h++) begin
          if (res[h].known && res[h].errs == 1) begin
            new_cand[bank_of[p]]           = 1'b1;
            new_data_port[bank_of[p]]      = (p == data_port);
            new_word[bank_of[p]]           = word;
            new_half[bank_of[p]][h]        = 1'b1;
            new_data[bank_of[p]][32*h+:32] = data[32*h+:32];
          end
        end
        for (int unsigned h = 0; h < 2; h++) begin
          if (!res[h].known) ev_skip_new = 1'b1;
          else if (res[h].errs > 0) begin
            ev_new.push_back('{cls: err_class(p, res[h].errs, 1'b0), requester: port_req(p),
                             addr: {r.addr[31:3], h[0], 2'b00}, syndrome: res[h].syndrome,
                             order: 2 * bank_of[p] + h});
          end
        end
      end else begin
        bit rmw;
        bit dropped;
        wr_bank[bank_of[p]]      = 1'b1;
        wr_bank_word[bank_of[p]] = word;
        mem.write(word, r.be, r.wdata, res);
        // Injected flips go into the lowest half written, unless its merge was dropped.
        if (inj_bank == int'(bank_of[p])) begin
          int unsigned hs;
          hs = (r.be[3:0] != 4'h0) ? 0 : 1;
          if (!res[hs].dropped && mem.is_known(word, hs)) mem.inject(word, hs, verr.inject_mask);
          inj_applied++;
        end
        rmw     = 1'b0;
        dropped = 1'b0;
        for (int unsigned h = 0; h < 2; h++) begin
          if (res[h].was_read) begin
            rmw = 1'b1;
            if (!res[h].known) ev_skip_new = 1'b1;
            else if (res[h].errs > 0) begin
              ev_new.push_back('{cls: err_class(p, res[h].errs, 1'b1), requester: port_req(p),
                               addr: {r.addr[31:3], h[0], 2'b00}, syndrome: res[h].syndrome,
                               order: 2 * bank_of[p] + h});
            end
            if (res[h].dropped) dropped = 1'b1;
          end
        end
        if (dropped) dropped_merges++;
        // A core port's write is deferred: the bank writes it in the next cycle (busy).
        if ((p == PCoreA || p == PCoreB) && r.be != '0) rmw = 1'b1;
        if (rmw) begin
          busy_n[bank_of[p]] = 1'b1;
          rmw_grants++;
        end
        if (p == PAxi) begin
          ib_tcm_grant g;
          g        = new();
          g.tcm    = tcm;
          g.at     = $time;
          g.addr   = r.addr;
          g.we     = 1'b1;
          g.be     = r.be;
          g.wdata  = r.wdata;
          g.wr_err = dropped;
          log.wr.push_back(g);
          last_axi_write = $sformatf(
              "AXI write %h be %b at %0t: half 0 read %b errs %0d, half 1 read %b errs %0d",
              r.addr,
              r.be,
              $time,
              res[0].was_read,
              res[0].errs,
              res[1].was_read,
              res[1].errs
          );
          next_wr_err = dropped;
          log.dma_exp = 1'b1;
          log.dma_addr = {r.addr[31:3], 3'b000};
        end
      end
    end

    // Write-back registers: a granted write-back writes its halves; a write of another requester
    // to its word cancels it; an empty register takes the corrected read of the last cycle
    // unless its word is written in this cycle.
    for (int unsigned b = 0; b < 2; b++) begin
      if (fix_valid[b]) begin
        if (winner[b] == WinFix) begin
          ib_tcm_mem_model::half_result_t fres[2];
          mem.write(fix_word[b], {{4{fix_half[b][1]}}, {4{fix_half[b][0]}}}, fix_data[b], fres);
          words_now[fix_word[b]] = 1'b1;
          fix_valid[b]           = 1'b0;
          fix_writes++;
        end else if (wr_bank[b] && wr_bank_word[b] == fix_word[b]) begin
          fix_valid[b] = 1'b0;
          fix_cancels++;
        end
        if (cand_valid[b]) fix_skipped++;
      end else if (cand_valid[b]) begin
        if (wr_bank[b] && wr_bank_word[b] == cand_word[b]) begin
          fix_skipped++;
        end else begin
          fix_valid[b] = 1'b1;
          fix_word[b]  = cand_word[b];
          fix_half[b]  = cand_half[b];
          fix_data[b]  = cand_data[b];
          fix_loads++;
        end
      end
    end
    cand_valid     = new_cand;
    cand_data_port = new_data_port;
    cand_word      = new_word;
    cand_half      = new_half;
    cand_data      = new_data;
    // Stale flag: cleared by the data port's read (new word), set by a write to the word.
    if (exp_gnt[data_port] && !vport[data_port].req.we) begin
      exp_stale  = 1'b0;
      watch_word = word_in(vport[data_port].req.addr);
    end else if ((wr_bank[0] && wr_bank_word[0] == watch_word)
                 || (wr_bank[1] && wr_bank_word[1] == watch_word)) begin
      if (!exp_stale) stale_sets++;
      exp_stale = 1'b1;
    end
    exp_inj_done = (inj_bank >= 0);
    inj_used     = (verr.inject_arm === 1'b1) && (inj_used || (inj_bank >= 0));

    // 5. Next registered state.
    if (core_a_granted) begin
      lock_n = '{1'b0, 1'b0};
      if (!vport[PCoreA].req.we && vport[PCoreA].req.lock) lock_n[bank_of[PCoreA]] = 1'b1;
    end
    for (int unsigned b = 0; b < 2; b++) begin
      bit axi_lost;
      bit drain_lost;
      bit scrub_lost;
      axi_lost   = req[PAxi] && bank_of[PAxi] == b && !exp_gnt[PAxi];
      drain_lost = req[PDrain] && bank_of[PDrain] == b && !exp_gnt[PDrain];
      scrub_lost = req[PScrub] && bank_of[PScrub] == b && !exp_gnt[PScrub];
      count_lost(axi_lost, lost_axi[b], starve_axi[b], starve_limit);
      count_lost(drain_lost, lost_drain[b], starve_drain[b], starve_limit);
      count_lost(scrub_lost, lost_scrub[b], starve_scrub[b], scrub_starve_limit);
      // Hold: set by a starvation grant, kept through a busy cycle, else cleared. Turn: passes
      // to the other requester after a starvation grant of the AXI slave or the drain. Scrub
      // turn: set when one of those is served over a starving scrubber, cleared when the
      // scrubber is served.
      if (starve_grant[b]) begin
        hold[b] = 1'b1;
        if (winner[b] != PScrub) turn[b] = (winner[b] == PAxi);
        sturn[b] = (winner[b] != PScrub) && scrub_starving[b];
      end else if (!busy[b]) begin
        hold[b] = 1'b0;
      end
    end
    lock_before   = lock;
    busy          = busy_n;
    lock          = lock_n;
    exp_rsp       = next_rsp;
    exp_rsp_known = next_rsp_known;
    exp_rsp_val   = next_rsp_val;
    exp_wr_err    = next_wr_err;
    ev_due_now    = ev_due_next;
    ev_skip_now   = ev_skip_next;
    ev_due_next   = ev_new;
    ev_skip_next  = ev_skip_new;

    // 6. Waits.
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (req[p] && !exp_gnt[p]) begin
        wait_cnt[p]++;
        if (wait_cnt[p] > max_wait[p]) max_wait[p] = wait_cnt[p];
        if (core_wait_limit > 0 && (p == PCoreA || (!check_core_a_only && p == PCoreB))
            && wait_cnt[p] > core_wait_limit) begin
          fail($sformatf(
               "%s waited %0d cycles (bound %0d)", port_name(p), wait_cnt[p], core_wait_limit));
        end
      end else begin
        wait_cnt[p] = 0;
      end
    end
    // Starvation bound of the AXI slave and the drain: max(limit, 1) lost cycles, then at most
    // six more (core access in a hold cycle, the other requester's starvation grant, core access
    // in the next hold cycle, each with its read-modify-write cycle); cycles in which the bank is
    // locked are not counted. The AXI port may switch to the other path's beat while waiting
    // (port sharing): the bound holds per presented request, twice the bound per port. Each
    // starvation grant of the scrubber on the waiting request's bank extends the bound by three
    // cycles (the scrub access, then a core access in the hold cycle with its read-modify-write
    // cycle).
    if (req[PAxi] && !exp_gnt[PAxi]) begin
      bit scrub_won;
      scrub_won = starve_grant[bank_of[PAxi]] && (winner[bank_of[PAxi]] == PScrub);
      if (!(axi_prev_waiting && vport[PAxi].req.addr == axi_req_prev.addr
          && vport[PAxi].req.we == axi_req_prev.we)) begin
        axi_req_wait  = 0;
        axi_req_extra = 0;
      end
      if (scrub_won) begin
        axi_req_extra += 3;
        axi_port_extra += 3;
      end
      if (!lock_before[bank_of[PAxi]]) axi_req_wait++;
      if (axi_req_wait > max_axi_req_wait) max_axi_req_wait = axi_req_wait;
      if (axi_wait_limit > 0 && axi_req_wait > axi_wait_limit + axi_req_extra) begin
        fail($sformatf(
             "AXI request %h waited %0d cycles (bound %0d)",
             vport[PAxi].req.addr,
             axi_req_wait,
             axi_wait_limit + axi_req_extra
             ));
      end
      if (!lock_before[bank_of[PAxi]]) axi_port_wait++;
      if (axi_wait_limit > 0 && axi_port_wait > 2 * axi_wait_limit + axi_port_extra) begin
        fail($sformatf(
             "AXI port waited %0d unlocked cycles (bound %0d)",
             axi_port_wait,
             2 * axi_wait_limit + axi_port_extra
             ));
      end
    end else begin
      axi_req_wait   = 0;
      axi_port_wait  = 0;
      axi_req_extra  = 0;
      axi_port_extra = 0;
    end
    axi_prev_waiting = req[PAxi] && !exp_gnt[PAxi];
    axi_req_prev     = vport[PAxi].req;
    // The drain holds its request until granted.
    if (req[PDrain] && !exp_gnt[PDrain]) begin
      if (starve_grant[bank_of[PDrain]] && (winner[bank_of[PDrain]] == PScrub)) begin
        drain_req_extra += 3;
      end
      if (!lock_before[bank_of[PDrain]]) drain_req_wait++;
      if (drain_req_wait > max_drain_req_wait) max_drain_req_wait = drain_req_wait;
      if (drain_wait_limit > 0 && drain_req_wait > drain_wait_limit + drain_req_extra) begin
        fail($sformatf(
             "drain request %h waited %0d unlocked cycles (bound %0d)",
             vport[PDrain].req.addr,
             drain_req_wait,
             drain_wait_limit + drain_req_extra
             ));
      end
    end else begin
      drain_req_wait  = 0;
      drain_req_extra = 0;
    end
    // The scrubber holds its request until granted: max(limit, 1) lost cycles, then at most
    // seven more (the second cycle of a read-modify-write granted in the last lost cycle, a core
    // in a hold cycle, one other starving requester, a core in the next hold cycle, the last
    // three each with its read-modify-write cycle); lock cycles not counted.
    if (req[PScrub] && !exp_gnt[PScrub]) begin
      if (!lock_before[bank_of[PScrub]]) scrub_req_wait++;
      if (scrub_req_wait > max_scrub_req_wait) max_scrub_req_wait = scrub_req_wait;
      if (scrub_wait_limit > 0 && scrub_req_wait > scrub_wait_limit) begin
        fail($sformatf(
             "scrub request %h waited %0d unlocked cycles (bound %0d)",
             vport[PScrub].req.addr,
             scrub_req_wait,
             scrub_wait_limit
             ));
      end
    end else begin
      scrub_req_wait = 0;
    end

    // 7. Error injection into a word not accessed in this or the previous cycle.
    if (inject_per_mille > 0 && $urandom_range(999) < inject_per_mille) inject_random();
    words_2 = words_1;
    words_1 = words_now;
    words_now.delete();
  endtask

  // Starvation counter and flag of one requester and bank at the end of a cycle.
  function void count_lost(bit lost_now, ref int unsigned cnt, ref bit flag,
                           input int unsigned lim);
    if (lost_now) begin
      if (cnt < 255) cnt++;
      flag = (cnt >= ((lim == 0) ? 1 : lim));
    end else begin
      cnt  = 0;
      flag = 1'b0;
    end
  endfunction

  // Checks the event port of every bank and half (order = bank * 2 + half) against the events of
  // two cycles ago: each detector reports its own error, none is lost.
  function void check_events();
    bit     [3:0] exp_valid = '0;
    event_t       exp            [4];
    if (ev_skip_now) return;
    foreach (ev_due_now[i]) begin
      exp_valid[ev_due_now[i].order] = 1'b1;
      exp[ev_due_now[i].order]       = ev_due_now[i];
    end
    for (int unsigned o = 0; o < 4; o++) begin
      ib_pkg::ib_err_event_t e;
      if (verr.err_valid[o] !== exp_valid[o]) begin
        fail($sformatf(
             "err_valid_o[%0d] %b, expected %b (%0d events due)",
             o,
             verr.err_valid[o],
             exp_valid[o],
             ev_due_now.size()
             ));
        continue;
      end
      if (!exp_valid[o]) continue;
      e = verr.err[o];
      if (e.src !== src || e.cls !== exp[o].cls || e.requester !== exp[o].requester
          || e.addr !== exp[o].addr || e.syndrome !== exp[o].syndrome) begin
        fail($sformatf(
             "error event %0d src %s cls %s req %s addr %h syn %h, expected %s %s %s %h %h",
             o,
             e.src.name(),
             e.cls.name(),
             e.requester.name(),
             e.addr,
             e.syndrome,
             src.name(),
             exp[o].cls.name(),
             exp[o].requester.name(),
             exp[o].addr,
             exp[o].syndrome
             ));
      end
      events_checked++;
    end
    if (ev_due_now.size() > 1) lost_checked++;
  endfunction

  // Back-door access to one half of the RAM.
  task backdoor(int unsigned word, int unsigned h, bit write, bit [38:0] code);
    bd.access(tcm, word & 1, h, word >> 1, write, code);
  endtask

  task inject_random();
    int unsigned        word;
    int unsigned        h;
    int                 e;
    bit          [38:0] mask;
    int unsigned        bit_pos;
    word = $urandom_range(mem.words - 1);
    h    = $urandom_range(1);
    if (words_now.exists(word) || words_1.exists(word) || !mem.is_known(word, h)) return;
    e = mem.errs(word, h);
    if (e >= 2) return;
    // One flip (single error, or a second flip making a double error); sometimes two at once.
    mask = '0;
    do bit_pos = $urandom_range(38); while (mem.flips[mem.key(word, h)][bit_pos]);
    mask[bit_pos] = 1'b1;
    if (e == 0 && $urandom_range(3) == 0) begin
      int unsigned bit2;
      do bit2 = $urandom_range(38); while (bit2 == bit_pos);
      mask[bit2] = 1'b1;
    end
    backdoor(word, h, 1'b0, mask);
    mem.inject(word, h, mask);
    if (mem.errs(word, h) == 1) injected_single++;
    else injected_double++;
  endtask

  // Writes random clean data into a word (both halves), in the RAM and the model.
  task fill_word(int unsigned word);
    for (int unsigned h = 0; h < 2; h++) begin
      bit [31:0] d;
      d = $urandom();
      backdoor(word, h, 1'b1, mem.code.encode(d));
      mem.set_half(word, h, d);
    end
  endtask

  // Rewrites every unknown word (after a reset in the middle of traffic).
  task refill_unknown(output int unsigned n);
    n = 0;
    for (int unsigned w = 0; w < mem.words; w++) begin
      if (!mem.is_known(w, 0) || !mem.is_known(w, 1)) begin
        fill_word(w);
        n++;
        if (n % 64 == 0) #1;  // each back-door access is a scheduler iteration
      end
    end
  endtask

  task run();
    forever begin
      @(negedge verr.clk);
      step();
    end
  endtask

endclass : ib_tcm_ref
