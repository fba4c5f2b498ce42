// ib_fault_axi_tmo: model of the per-ID progress timeout of one AXI master, written from the
// fault-collector chapter (timeouts) and the cache chapters (AXI masters), fed with the
// handshakes at the master's pins. Reads: the AR handshake starts an ID, every R beat is
// progress, the beat with RLAST ends it. Writes: the AW handshake starts, every W beat is
// progress of the write whose data is owed (W beats follow the AW order), B ends it. A
// transaction whose last handshake lies limit cycles back (cycle P) expires in cycle P + limit
// unless a handshake of its ID falls in that cycle (a normal response). After an injection
// (a write of INJ_CTRL with AXI_I_TIMEOUT or AXI_D_TIMEOUT, seen at the collector's page), the
// next transaction started on the master from the cycle after the write expires in its first
// cycle without progress (the read when a read and a write start together). An expired ID is
// quarantined until its late last handshake; a start on an outstanding or quarantined ID fails.
// Kept: every expiry (direction, ID, address, P, expiry cycle, forced), the handshakes in the
// expiry cycle, the late beats and the late ends.
class ib_fault_axi_tmo;

  typedef struct {
    bit              is_write;
    bit [3:0]        id;
    bit [31:0]       addr;
    longint unsigned p;         // last progress
    longint unsigned t;         // expiry cycle
    bit              forced;    // by the injection register
  } exp_t;

  typedef struct {
    bit              busy;
    bit              quar;
    bit              forced;
    bit [31:0]       addr;
    longint unsigned p;
  } id_t;

  string name;
  ib_axi_pkg::ib_axi_vif vif;
  virtual ib_fault_if fvif;
  int unsigned inj_bit;  // INJ_CTRL bit of this master's forced timeout
  int unsigned limit;  // AXI_TIMEOUT of the test
  bit failed;
  string fail_msg;
  exp_t exps[$];
  int unsigned n_expiry_cycle_hs;  // handshakes that fell in the expiry cycle (normal)
  int unsigned n_late_beats;  // R or W beats of expired transactions
  int unsigned n_late_done;  // late last handshakes (quarantine ended)
  int unsigned n_starts;
  bit verbose;  // +TMO_VERBOSE

  local id_t rd[16];
  local id_t wr[16];
  local int unsigned w_owed_id[$];  // writes whose W beats are owed, AW order
  local int unsigned w_owed_beats[$];
  local bit force_pending;
  local longint unsigned force_from;
  local longint unsigned cycle;

  localparam int unsigned OffInjCtrl = 'h0b0;

  function new(string name, ib_axi_pkg::ib_axi_vif vif, virtual ib_fault_if fvif,
               int unsigned inj_bit, int unsigned limit);
    this.name    = name;
    this.vif     = vif;
    this.fvif    = fvif;
    this.inj_bit = inj_bit;
    this.limit   = limit;
    verbose      = $test$plusargs("TMO_VERBOSE");
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = {name, " timeout model: ", msg};
      $display("[%0d] %s", cycle, fail_msg);
    end
  endfunction

  // Expiry of one outstanding ID in this cycle (hs: a handshake of the ID in this cycle).
  local function void expiry(ref id_t s, input bit is_write, input int unsigned id, input bit hs);
    bit due;
    if (!s.busy) return;
    due = s.forced ? (cycle > s.p) : (cycle - s.p >= limit);
    if (!due) return;
    if (hs) begin
      // Only the cycle the counter reaches the limit counts as the corner case.
      if (!s.forced && cycle - s.p == limit) n_expiry_cycle_hs++;
      return;
    end
    begin
      exp_t e;
      e.is_write = is_write;
      e.id       = 4'(id);
      e.addr     = s.addr;
      e.p        = s.p;
      e.t        = cycle;
      e.forced   = s.forced;
      exps.push_back(e);
      if (verbose) begin
        string dir = is_write ? "write" : "read";
        string how = s.forced ? "forced" : "limit";
        $display("[%0d] %s: %s id %0d addr %h expired (last progress %0d, %s)", cycle, name, dir,
                 id, s.addr, s.p, how);
      end
    end
    s.busy = 1'b0;
    s.quar = 1'b1;
  endfunction

  local function void start(ref id_t s, input bit is_write, input int unsigned id,
                            input bit [31:0] addr, input bit forced);
    if (s.busy || s.quar) begin
      fail($sformatf(
           "%s on id %0d (%h) while it is %s",
           is_write ? "AW" : "AR",
           id,
           addr,
           s.busy ? "outstanding" : "quarantined"
           ));
    end
    s.busy   = 1'b1;
    s.forced = forced;
    s.addr   = addr;
    s.p      = cycle;
    n_starts++;
  endfunction

  // Progress (last = the ending handshake) of an ID.
  local function void progress(ref id_t s, input bit last);
    if (s.quar) begin
      n_late_beats++;
      if (last) begin
        s.quar = 1'b0;
        n_late_done++;
      end
      return;
    end
    if (!s.busy) begin
      fail("handshake of an ID with nothing outstanding");
      return;
    end
    s.p = cycle;
    if (last) s.busy = 1'b0;
  endfunction

  function void reset_state();
    foreach (rd[i]) begin
      rd[i] = '{default: 0};
      wr[i] = '{default: 0};
    end
    w_owed_id.delete();
    w_owed_beats.delete();
    force_pending = 1'b0;
  endfunction

  task run();
    reset_state();
    forever begin
      bit       ar_hs;
      bit       r_hs;
      bit       aw_hs;
      bit       w_hs;
      bit       b_hs;
      bit [3:0] w_id;
      bit       forced_rd;
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        continue;
      end
      ar_hs = vif.arvalid === 1'b1 && vif.arready === 1'b1;
      r_hs  = vif.rvalid === 1'b1 && vif.rready === 1'b1;
      aw_hs = vif.awvalid === 1'b1 && vif.awready === 1'b1;
      w_hs  = vif.wvalid === 1'b1 && vif.wready === 1'b1;
      b_hs  = vif.bvalid === 1'b1 && vif.bready === 1'b1;
      w_id  = (w_owed_id.size() != 0) ? 4'(w_owed_id[0]) : 4'(vif.awid);
      // Expiries of this cycle (transactions started before it)
      for (int unsigned i = 0; i < 16; i++) begin
        expiry(rd[i], 1'b0, i, r_hs && vif.rid == 4'(i));
        expiry(wr[i], 1'b1, i, (b_hs && vif.bid == 4'(i)) || (w_hs && w_id == 4'(i)));
      end
      // Starts (the injection goes to the read when both start together)
      forced_rd = 1'b0;
      if (ar_hs) begin
        forced_rd = force_pending && cycle >= force_from;
        start(rd[vif.arid], 1'b0, vif.arid, vif.araddr, forced_rd);
        if (forced_rd) force_pending = 1'b0;
      end
      if (aw_hs) begin
        bit forced_wr = force_pending && cycle >= force_from;
        start(wr[vif.awid], 1'b1, vif.awid, vif.awaddr, forced_wr);
        if (forced_wr) force_pending = 1'b0;
        w_owed_id.push_back(vif.awid);
        w_owed_beats.push_back(int'(vif.awlen) + 1);
      end
      // Progress and ends
      if (r_hs) progress(rd[vif.rid], vif.rlast === 1'b1);
      if (w_hs) begin
        if (w_owed_id.size() == 0) begin
          fail("W beat with no write owed");
        end else begin
          progress(wr[w_owed_id[0]], 1'b0);
          w_owed_beats[0]--;
          if (w_owed_beats[0] == 0) begin
            void'(w_owed_id.pop_front());
            void'(w_owed_beats.pop_front());
          end
        end
      end
      if (b_hs) progress(wr[vif.bid], 1'b1);
      // Injection written in this cycle: the next start from the next cycle takes it.
      if (fvif.reg_valid === 1'b1 && fvif.reg_req.we && fvif.reg_req.offset == OffInjCtrl &&
          fvif.reg_req.be[inj_bit/8] && fvif.reg_req.wdata[inj_bit] && !fvif.reg_rsp.err) begin
        force_pending = 1'b1;
        force_from    = cycle + 1;
      end
    end
  endtask

endclass : ib_fault_axi_tmo
