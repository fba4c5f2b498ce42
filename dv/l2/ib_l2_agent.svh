// ib_l2_agent: one core's L1 side of the coherent interface (doc/coherence.rst): a reference cache
// with a MESI state and a copy per line, issuing random transactions (ReadShared, ReadUnique,
// CleanUnique on Shared lines, WriteBack of Modified lines, Evict of clean lines, stores on unique
// lines, ReadOnce of the I-cache, ReadNoSnoop / WriteNoSnoop to its own uncached region), answering
// snoops after a random delay, acknowledging fills (also those answered with an error) after a
// random delay. It checks every answer: data of every fill against the reference line, grants
// against the other agent's state, beat counts, no interleaving, no answer without a request, no
// snoop before the acknowledge of the line's fill, and a watchdog per transaction.
// sample() runs at the falling edge (handshakes of the coming rising edge), drive() 1 ps after
// the rising edge. The directed scenarios issue their operations through ns_req() and
// line_req(); l2_off tells the agent that the L2 is disabled (a ReadOnce then goes to the AXI
// master as a NoSnoop read).
class ib_l2_agent;
  virtual ib_l2_core_if vif;
  ib_l2_ref ref_m;
  ib_l2_agent other;
  int unsigned core;
  // Knobs
  int unsigned lines[$];  // line pool (line addresses)
  int unsigned ops_left;  // operations still to issue
  int unsigned issue_pct = 40;  // chance of an operation per cycle
  int unsigned snp_ready_pct = 70;
  int unsigned snp_delay_max = 8;
  int unsigned ack_delay_max = 6;
  longint unsigned watchdog = 20000;
  bit l2_off;  // ctl_en_i is low
  // Reference cache
  coh_state_e st[int unsigned];
  logic [L2LineW-1:0] cdata[int unsigned];
  bit busy[int unsigned];  // a D-cache transaction of the line is in flight
  bit unacked[int unsigned];  // fill installed, acknowledge not sent yet
  int unsigned wb_st[int unsigned];  // write-back buffer: 2 dirty, 1 clean (snooped to S)
  logic [L2LineW-1:0] wb_data[int unsigned];
  // Transactions
  ib_l2_txn out[int unsigned];  // by requester ID
  ib_l2_txn reqq[$];  // to send on the request channel
  logic [63:0] wq_data[$];
  logic [7:0] wq_strb[$];
  bit wq_last[$];
  bit wq_hold;
  int unsigned ackq_id[$];
  int unsigned ackq_ln[$];
  longint unsigned ackq_due[$];
  ib_l2_snp_ans ansq[$];
  int rsp_cur = -1;
  // Uncached region: words of this core, and the order of its NoSnoop requests (checked by
  // the memory slave at AR/AW) with the status the slave gave each.
  logic [31:0] nsref[int unsigned];
  bit ns_wr_busy[int unsigned];
  bit nsq_w[$];
  logic [31:0] nsq_a[$];
  logic [1:0] ns_rd_resp[$];
  logic [1:0] ns_wr_resp[$];
  // Counters
  int unsigned n_issued[10];
  int unsigned n_done;
  int unsigned n_snp;
  int unsigned n_grant[4];  // fills installed per grant code (Shared, Exclusive, -, Modified)

  function new(int unsigned c);
    core = c;
  endfunction

  function coh_state_e get_st(int unsigned ln);
    return st.exists(ln) ? st[ln] : COH_I;
  endfunction

  function bit line_busy(int unsigned ln);
    return busy.exists(ln) && busy[ln];
  endfunction

  function int free_id(int unsigned first, int unsigned n);
    for (int unsigned i = first; i < first + n; i++) if (!out.exists(i)) return int'(i);
    return -1;
  endfunction

  function bit is_ns_op(coh_req_op_e op);
    return op inside {COH_READ_NO_SNOOP, COH_WRITE_NO_SNOOP, COH_READ_NO_SNOOP_EXCL,
                      COH_WRITE_NO_SNOOP_EXCL};
  endfunction

  function bit idle();
    return out.size() == 0 && reqq.size() == 0 && wq_data.size() == 0 && ansq.size() == 0 &&
        ackq_id.size() == 0;
  endfunction

  function logic [31:0] ns_addr(int unsigned w);
    return NsBase + core * NsSpan + w * 4;
  endfunction

  function logic [31:0] ns_word(int unsigned w);
    logic [31:0] a = ns_addr(w);
    if (!nsref.exists(w))
      nsref[w] = {mem_init(a + 3), mem_init(a + 2), mem_init(a + 1), mem_init(a)};
    return nsref[w];
  endfunction

  function ib_l2_txn mk(coh_req_op_e op, int unsigned id, logic [31:0] addr, int unsigned len);
    ib_l2_txn t = new();
    t.op    = op;
    t.id    = id;
    t.addr  = addr;
    t.ln    = addr >> 5;
    t.len   = len;
    t.issue = ref_m.cycle;
    out[id] = t;
    reqq.push_back(t);
    n_issued[int'(op)]++;
    return t;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operation generation
  // ---------------------------------------------------------------------------------------------
  function void store(int unsigned ln);
    logic        [L2LineW-1:0] d = cdata[ln];
    int unsigned               nb = 1 + $urandom_range(0, 7);
    if (d != ref_m.get(ln).cur())
      ref_m.err($sformatf("core %0d store: copy of line %h stale", core, ln << 5));
    for (int unsigned i = 0; i < nb; i++) d[$urandom_range(0, L2LineBytes-1)*8+:8] = 8'($urandom);
    cdata[ln] = d;
    st[ln]    = COH_M;
    ref_m.store(ln, d);
  endfunction

  function void gen_line_op();
    int unsigned ln = lines[$urandom_range(0, lines.size()-1)];
    int          id;
    int unsigned r = $urandom_range(0, 99);
    ib_l2_txn    t;
    if (line_busy(ln)) return;
    case (get_st(
        ln
    ))
      COH_I: begin
        id = free_id(IdMshr0, IdMshrs);
        if (id < 0) return;
        t = mk(
            r < 55 ? COH_READ_SHARED : COH_READ_UNIQUE,
            id,
            {
              ln[26:0], 5'(BusBytes * $urandom_range(0, Beats - 1))
            },
            Beats - 1
        );
        busy[ln] = 1;
      end
      COH_S: begin
        if (r < 45) begin
          id = free_id(IdMshr0, IdMshrs);
          if (id < 0) return;
          t        = mk(COH_CLEAN_UNIQUE, id, {ln[26:0], 5'd0}, Beats - 1);
          busy[ln] = 1;
        end else if (r < 80) begin
          id = free_id(IdWb0, IdWbs);
          if (id < 0) return;
          t        = mk(COH_EVICT, id, {ln[26:0], 5'd0}, 0);
          st[ln]   = COH_I;
          busy[ln] = 1;
        end
      end
      COH_E: begin
        if (r < 60) store(ln);
        else begin
          id = free_id(IdWb0, IdWbs);
          if (id < 0) return;
          t        = mk(COH_EVICT, id, {ln[26:0], 5'd0}, 0);
          st[ln]   = COH_I;
          busy[ln] = 1;
        end
      end
      COH_M: begin
        if (r < 50) store(ln);
        else begin
          id = free_id(IdWb0, IdWbs);
          if (id < 0) return;
          t           = mk(COH_WRITE_BACK, id, {ln[26:0], 5'd0}, Beats - 1);
          t.line      = cdata[ln];
          wb_st[ln]   = 2;
          wb_data[ln] = cdata[ln];
          st[ln]      = COH_I;
          busy[ln]    = 1;
        end
      end
      default: ;
    endcase
    ops_left--;
  endfunction

  function void gen_ro();
    int unsigned ln = lines[$urandom_range(0, lines.size()-1)];
    int          id = free_id(IdRo0, IdRos);
    ib_l2_txn    t;
    if (id < 0) return;
    t = mk(COH_READ_ONCE, id, {ln[26:0], 5'(BusBytes * $urandom_range(0, Beats - 1))}, Beats - 1);
    t.ver0 = ref_m.get(ln).ver();
    ops_left--;
  endfunction

  function void gen_ns();
    int unsigned        w = $urandom_range(0, NsWords - 1);
    logic        [31:0] a = ns_addr(w);
    ib_l2_txn           t;
    if ($urandom_range(0, 1) == 0) begin
      if (out.exists(IdNsRd) || (ns_wr_busy.exists(w) && ns_wr_busy[w])) return;
      t        = mk(COH_READ_NO_SNOOP, IdNsRd, a, 0);
      t.ns_exp = ns_word(w);
    end else begin
      logic [31:0] v = $urandom;
      logic [ 3:0] s = 4'($urandom_range(1, 15));
      logic [31:0] o = ns_word(w);
      if (out.exists(IdNsWr)) return;
      t = mk(COH_WRITE_NO_SNOOP, IdNsWr, a, 0);
      for (int b = 0; b < 4; b++) if (s[b]) o[b*8+:8] = v[b*8+:8];
      nsref[w]      = o;
      ns_wr_busy[w] = 1;
      t.wdata       = 64'(v) << (8 * (a % BusBytes));
      t.wstrb       = 8'(s) << (a % BusBytes);
    end
    ops_left--;
  endfunction

  // Directed NoSnoop access of word w of the core's region: a read (exclusive or not) expects
  // the reference word; a write of v under strobes s updates the reference (an exclusive write
  // only when it succeeds). Returns null when the access's ID is in use.
  function ib_l2_txn ns_req(coh_req_op_e op, int unsigned w, logic [31:0] v, logic [3:0] s);
    logic     [31:0] a = ns_addr(w);
    logic     [31:0] o = ns_word(w);
    bit              wr = op inside {COH_WRITE_NO_SNOOP, COH_WRITE_NO_SNOOP_EXCL};
    ib_l2_txn        t;
    if (out.exists(wr ? IdNsWr : IdNsRd)) return null;
    t = mk(op, wr ? IdNsWr : IdNsRd, a, 0);
    if (!wr) t.ns_exp = o;
    else begin
      for (int b = 0; b < 4; b++) if (s[b]) o[b*8+:8] = v[b*8+:8];
      if (op == COH_WRITE_NO_SNOOP) nsref[w] = o;
      t.ns_new      = o;
      ns_wr_busy[w] = 1;
      t.wdata       = 64'(v) << (8 * (a % BusBytes));
      t.wstrb       = 8'(s) << (a % BusBytes);
    end
    return t;
  endfunction

  // Directed line operation: ReadShared / ReadUnique of an Invalid line, ReadOnce of any line,
  // WriteBack of a Modified line, Evict of a Shared or Exclusive line. Returns null when the
  // line is busy, its state does not allow the operation or no ID is free.
  function ib_l2_txn line_req(coh_req_op_e op, int unsigned ln);
    int       id;
    ib_l2_txn t;
    if (op == COH_READ_ONCE) begin
      id = free_id(IdRo0, IdRos);
      if (id < 0) return null;
      t      = mk(op, id, {ln[26:0], 5'(BusBytes * $urandom_range(0, Beats - 1))}, Beats - 1);
      t.ver0 = ref_m.get(ln).ver();
      return t;
    end
    if (line_busy(ln)) return null;
    if (op == COH_WRITE_BACK) begin
      if (get_st(ln) != COH_M) return null;
      id = free_id(IdWb0, IdWbs);
      if (id < 0) return null;
      t           = mk(COH_WRITE_BACK, id, {ln[26:0], 5'd0}, Beats - 1);
      t.line      = cdata[ln];
      wb_st[ln]   = 2;
      wb_data[ln] = cdata[ln];
      st[ln]      = COH_I;
      busy[ln]    = 1;
      return t;
    end
    if (op == COH_EVICT) begin
      if (!(get_st(ln) inside {COH_S, COH_E})) return null;
      id = free_id(IdWb0, IdWbs);
      if (id < 0) return null;
      t        = mk(COH_EVICT, id, {ln[26:0], 5'd0}, 0);
      st[ln]   = COH_I;
      busy[ln] = 1;
      return t;
    end
    if (get_st(ln) != COH_I) return null;
    id = free_id(IdMshr0, IdMshrs);
    if (id < 0) return null;
    t        = mk(op, id, {ln[26:0], 5'(BusBytes * $urandom_range(0, Beats - 1))}, Beats - 1);
    busy[ln] = 1;
    return t;
  endfunction

  function void generate_ops();
    int unsigned r;
    if (ops_left == 0 || reqq.size() > 2 || $urandom_range(0, 99) >= issue_pct) return;
    r = $urandom_range(0, 99);
    if (r < 75) gen_line_op();
    else if (r < 87) gen_ro();
    else gen_ns();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------------------------
  function void check_grant(ib_l2_txn t, coh_grant_e g);
    coh_state_e o = other.get_st(t.ln);
    if (!(g inside {COH_GRANT_SHARED, COH_GRANT_EXCLUSIVE, COH_GRANT_MODIFIED}))
      ref_m.err($sformatf("core %0d id %0d: grant code %0d", core, t.id, g));
    if (t.op != COH_READ_SHARED && g == COH_GRANT_SHARED)
      ref_m.err($sformatf(
                "core %0d id %0d %s line %h: granted Shared", core, t.id, t.op.name(), t.ln << 5));
    if (g != COH_GRANT_SHARED && o != COH_I)
      ref_m.err($sformatf(
                "core %0d id %0d %s line %h: granted unique while core %0d holds %s",
                core,
                t.id,
                t.op.name(),
                t.ln << 5,
                other.core,
                o.name()
                ));
    if (g == COH_GRANT_SHARED && o inside {COH_E, COH_M})
      ref_m.err($sformatf(
                "core %0d id %0d line %h: granted Shared while core %0d holds %s",
                core,
                t.id,
                t.ln << 5,
                other.core,
                o.name()
                ));
  endfunction

  // The fill's acknowledge, sent after a random delay (the ID and the line stay busy until then).
  function void ack_fill(ib_l2_txn t);
    unacked[t.ln] = 1;
    ackq_id.push_back(t.id);
    ackq_ln.push_back(t.ln);
    t.done = 1;
    ackq_due.push_back(ref_m.cycle + $urandom_range(0, ack_delay_max));
  endfunction

  function void install(ib_l2_txn t, coh_grant_e g);
    check_grant(t, g);
    n_grant[int'(g)]++;
    st[t.ln]    = (g == COH_GRANT_SHARED) ? COH_S : (g == COH_GRANT_MODIFIED) ? COH_M : COH_E;
    cdata[t.ln] = t.line;
    ack_fill(t);
  endfunction

  function void complete(ib_l2_txn t, bit data);
    ib_l2_line l;
    bit        acked = 0;
    if (!is_ns_op(t.op)) l = ref_m.get(t.ln);
    n_done++;
    if (t.bad) ref_m.n_err_rsp++;
    case (t.op)
      COH_READ_SHARED, COH_READ_UNIQUE, COH_CLEAN_UNIQUE: begin
        if (t.bad) begin
          if (!ref_m.err_allowed(t.ln, t.issue))
            ref_m.err($sformatf(
                      "core %0d id %0d %s line %h: error status without a bus error",
                      core,
                      t.id,
                      t.op.name(),
                      t.ln << 5
                      ));
          if (t.op == COH_CLEAN_UNIQUE && data) st[t.ln] = COH_I;
          // A failed fill is acknowledged too (the interface chapter, Transactions), nothing
          // installed: the L2 holds the line's transaction until then.
          ack_fill(t);
          acked = 1;
        end else if (data) begin
          ref_m.n_fill_checked++;
          if (t.line != l.cur())
            ref_m.err($sformatf(
                      "core %0d id %0d %s line %h: data %h, expected %h",
                      core,
                      t.id,
                      t.op.name(),
                      t.ln << 5,
                      t.line,
                      l.cur()
                      ));
          install(t, t.grant);
          acked = 1;
        end else begin
          // CleanUnique granted without data: the line must still be Shared here.
          if (t.op != COH_CLEAN_UNIQUE)
            ref_m.err($sformatf(
                      "core %0d id %0d %s: completion without data", core, t.id, t.op.name()));
          else if (get_st(t.ln) != COH_S)
            ref_m.err($sformatf(
                      "core %0d id %0d CleanUnique line %h: completion without data %s",
                      core,
                      t.id,
                      t.ln << 5,
                      "after a snoop took the line"
                      ));
          else if (t.grant != COH_GRANT_EXCLUSIVE)
            ref_m.err($sformatf("core %0d id %0d CleanUnique: grant %0d", core, t.id, t.grant));
          else begin
            if (cdata[t.ln] != l.cur())
              ref_m.err($sformatf("core %0d CleanUnique line %h: Shared copy stale", core, t.ln << 5
                        ));
            t.line = cdata[t.ln];
            install(t, t.grant);
            acked = 1;
          end
        end
        if (!acked) busy[t.ln] = 0;
      end
      COH_WRITE_BACK, COH_EVICT: begin
        if (data) ref_m.err($sformatf("core %0d id %0d %s: data beats", core, t.id, t.op.name()));
        if (t.bad)
          ref_m.err($sformatf("core %0d id %0d %s: error status", core, t.id, t.op.name()));
        wb_st.delete(t.ln);
        busy[t.ln] = 0;
      end
      COH_READ_ONCE: begin
        if (t.ns) begin
          logic [1:0] e = 0;
          if (ns_rd_resp.size() == 0)
            ref_m.err($sformatf("core %0d ReadOnce (L2 disabled): answered without a bus read", core
                      ));
          else e = ns_rd_resp.pop_front();
          if (t.bad != e[1])
            ref_m.err($sformatf(
                      "core %0d ReadOnce (L2 disabled) %h: status error %0d, bus %0d",
                      core,
                      t.addr,
                      t.bad,
                      e
                      ));
        end
        if (!data)
          ref_m.err($sformatf("core %0d id %0d ReadOnce: completion without data", core, t.id));
        else if (t.bad) begin
          if (!ref_m.err_allowed(t.ln, t.issue))
            ref_m.err(
                $sformatf(
                "core %0d id %0d ReadOnce line %h: error without a bus error", core, t.id, t.ln << 5
                ));
        end else begin
          ref_m.n_ro_checked++;
          if (!l.seen_since(t.ver0, t.line))
            ref_m.err($sformatf(
                      "core %0d id %0d ReadOnce line %h: data %h, newest %h",
                      core,
                      t.id,
                      t.ln << 5,
                      t.line,
                      l.cur()
                      ));
        end
      end
      COH_READ_NO_SNOOP: begin
        logic [1:0] e;
        if (ns_rd_resp.size() == 0) begin
          ref_m.err($sformatf("core %0d ReadNoSnoop: answered without a bus read", core));
          e = 0;
        end else e = ns_rd_resp.pop_front();
        if (!data) ref_m.err($sformatf("core %0d ReadNoSnoop: no data", core));
        if (t.bad != e[1])
          ref_m.err($sformatf(
                    "core %0d ReadNoSnoop %h: status error %0d, bus %0d", core, t.addr, t.bad, e));
        if (!t.bad && t.line[31:0] != t.ns_exp)
          ref_m.err($sformatf(
                    "core %0d ReadNoSnoop %h: %h, expected %h", core, t.addr, t.line[31:0], t.ns_exp
                    ));
      end
      COH_WRITE_NO_SNOOP: begin
        logic [1:0] e;
        if (ns_wr_resp.size() == 0) begin
          ref_m.err($sformatf("core %0d WriteNoSnoop: completed without a bus write", core));
          e = 0;
        end else e = ns_wr_resp.pop_front();
        if (data) ref_m.err($sformatf("core %0d WriteNoSnoop: data beats", core));
        if (t.bad != e[1])
          ref_m.err($sformatf(
                    "core %0d WriteNoSnoop %h: status error %0d, bus %0d", core, t.addr, t.bad, e));
        ns_wr_busy[(t.addr-ns_addr(0))/4] = 0;
      end
      COH_READ_NO_SNOOP_EXCL: begin
        logic [1:0] e = 0;
        if (ns_rd_resp.size() == 0)
          ref_m.err($sformatf("core %0d ReadNoSnoopExcl: answered without a bus read", core));
        else e = ns_rd_resp.pop_front();
        if (!data) ref_m.err($sformatf("core %0d ReadNoSnoopExcl: no data", core));
        if (t.resp != coh_resp_e'(e))
          ref_m.err(
              $sformatf(
              "core %0d ReadNoSnoopExcl %h: status %s, bus %0d", core, t.addr, t.resp.name(), e));
        if (!t.bad && t.line[31:0] != t.ns_exp)
          ref_m.err(
              $sformatf(
              "core %0d ReadNoSnoopExcl %h: %h, expected %h", core, t.addr, t.line[31:0], t.ns_exp
              ));
      end
      COH_WRITE_NO_SNOOP_EXCL: begin
        logic [1:0] e = 0;
        if (ns_wr_resp.size() == 0)
          ref_m.err($sformatf("core %0d WriteNoSnoopExcl: completed without a bus write", core));
        else e = ns_wr_resp.pop_front();
        if (data) ref_m.err($sformatf("core %0d WriteNoSnoopExcl: data beats", core));
        if (t.resp != coh_resp_e'(e))
          ref_m.err(
              $sformatf(
              "core %0d WriteNoSnoopExcl %h: status %s, bus %0d", core, t.addr, t.resp.name(), e));
        // The slave wrote the word only when it answered EXOKAY.
        if (e == 2'b01) nsref[(t.addr-ns_addr(0))/4] = t.ns_new;
        ns_wr_busy[(t.addr-ns_addr(0))/4] = 0;
      end
      default: ;
    endcase
    // An acknowledged fill keeps its ID until the acknowledge is sent.
    if (!acked) out.delete(t.id);
  endfunction

  function void on_rsp();
    int unsigned id = vif.rsp_id;
    ib_l2_txn    t;
    if (!out.exists(id)) begin
      ref_m.err($sformatf("core %0d: response for id %0d with no transaction", core, id));
      return;
    end
    t = out[id];
    if (t.done) begin
      ref_m.err($sformatf("core %0d: response for id %0d after its completion", core, id));
      return;
    end
    if (rsp_cur >= 0 && rsp_cur != int'(id))
      ref_m.err($sformatf("core %0d: beats of id %0d interleaved with id %0d", core, id, rsp_cur));
    if (reqq.size() > 0 && reqq[0] == t)
      ref_m.err($sformatf("core %0d: response for id %0d before its request", core, id));
    if (vif.rsp_resp[1]) t.bad = 1;
    t.resp = coh_resp_e'(vif.rsp_resp);
    if (coh_rsp_kind_e'(vif.rsp_kind) == COH_RSP_COMP) begin
      if (!vif.rsp_last || t.beats != 0)
        ref_m.err($sformatf("core %0d id %0d: completion not alone or without last", core, id));
      t.grant = coh_grant_e'(vif.rsp_grant);
      if (vif.rsp_resp == COH_EXOKAY && t.op != COH_WRITE_NO_SNOOP_EXCL) t.bad = 1;
      rsp_cur = -1;
      complete(t, 0);
      return;
    end
    if (t.op inside {COH_READ_NO_SNOOP, COH_READ_NO_SNOOP_EXCL}) begin
      t.line[31:0] = 32'(vif.rsp_data >> (8 * (t.addr % BusBytes)));
    end else begin
      int unsigned o = beat_off(t.addr % L2LineBytes, t.beats);
      for (int unsigned b = 0; b < BusBytes; b++) t.line[(o+b)*8+:8] = vif.rsp_data[b*8+:8];
    end
    t.beats++;
    t.grant = coh_grant_e'(vif.rsp_grant);
    if (t.beats > t.len + 1)
      ref_m.err($sformatf("core %0d id %0d: %0d beats, len %0d", core, id, t.beats, t.len));
    if (vif.rsp_last) begin
      if (t.beats != t.len + 1)
        ref_m.err(
            $sformatf(
            "core %0d id %0d %s: last at beat %0d, len %0d", core, id, t.op.name(), t.beats, t.len
            ));
      rsp_cur = -1;
      complete(t, 1);
    end else rsp_cur = int'(id);
  endfunction

  function void on_snoop();
    int unsigned  ln = vif.snp_line;
    ib_l2_snp_ans a = new();
    bit           inval = coh_snp_op_e'(vif.snp_op) == COH_SNP_TO_INVALID;
    coh_state_e   s = get_st(ln);
    n_snp++;
    ref_m.n_snoops++;
    if (unacked.exists(ln) && unacked[ln])
      ref_m.err($sformatf(
                "core %0d: snoop of line %h before the acknowledge of its fill", core, ln << 5));
    a.id  = vif.snp_id;
    a.due = ref_m.cycle + $urandom_range(0, snp_delay_max);
    if (s != COH_I) begin
      a.present = 1;
      if (s == COH_M) begin
        a.dv   = 1;
        a.data = cdata[ln];
      end
      st[ln] = inval ? COH_I : COH_S;
    end else if (wb_st.exists(ln) && wb_st[ln] != 0) begin
      a.present = 1;
      if (wb_st[ln] == 2) begin
        a.dv   = 1;
        a.data = wb_data[ln];
      end
      wb_st[ln] = inval ? 0 : 1;
    end
    if (a.dv) ref_m.n_snoop_data++;
    ansq.push_back(a);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------------------------
  function void sample (bit gen);
    if (vif.req_valid && vif.req_ready) begin
      ib_l2_txn t = reqq.pop_front();
      t.ns = is_ns_op(t.op) || (t.op == COH_READ_ONCE && l2_off);
      if (t.ns) begin
        nsq_w.push_back(t.op inside {COH_WRITE_NO_SNOOP, COH_WRITE_NO_SNOOP_EXCL});
        nsq_a.push_back(t.addr);
      end
      if (t.op == COH_WRITE_BACK)
        for (int unsigned k = 0; k < Beats; k++) begin
          wq_data.push_back(line_beat(t.line, k * BusBytes));
          wq_strb.push_back(8'((1 << BusBytes) - 1));
          wq_last.push_back(k == Beats - 1);
        end
      if (t.op inside {COH_WRITE_NO_SNOOP, COH_WRITE_NO_SNOOP_EXCL}) begin
        wq_data.push_back(t.wdata);
        wq_strb.push_back(t.wstrb);
        wq_last.push_back(1);
      end
    end
    if (vif.wdat_valid && vif.wdat_ready) begin
      void'(wq_data.pop_front());
      void'(wq_strb.pop_front());
      void'(wq_last.pop_front());
    end
    wq_hold = vif.wdat_valid && !vif.wdat_ready;
    if (vif.rsp_valid) on_rsp();
    if (vif.snp_valid && vif.snp_ready) on_snoop();
    if (vif.srsp_valid && vif.srsp_ready) begin
      ib_l2_snp_ans a = ansq[0];
      a.beat++;
      if (!a.dv || a.beat == Beats) void'(ansq.pop_front());
    end
    if (vif.ack_valid && vif.ack_ready) begin
      int unsigned id = ackq_id.pop_front();
      int unsigned ln = ackq_ln.pop_front();
      void'(ackq_due.pop_front());
      out.delete(id);
      unacked[ln] = 0;
      busy[ln]    = 0;
    end
    if (gen) generate_ops();
    foreach (out[i])
    if (!out[i].done && ref_m.cycle - out[i].issue > watchdog) begin
      ref_m.err($sformatf(
                "core %0d id %0d %s line %h: no answer within %0d cycles",
                core,
                i,
                out[i].op.name(),
                out[i].addr,
                watchdog
                ));
      out[i].issue = ref_m.cycle;
    end
  endfunction

  function void drive();
    vif.req_valid = reqq.size() > 0;
    if (reqq.size() > 0) begin
      ib_l2_txn t = reqq[0];
      vif.req_op = 4'(t.op);
      vif.req_id = 5'(t.id);
      vif.req_addr = t.addr;
      vif.req_len = 8'(t.len);
      vif.req_size = is_ns_op(t.op) ? 3'd2 : 3'(SizeBus);
      vif.req_wrap = t.op inside {COH_READ_SHARED, COH_READ_UNIQUE, COH_READ_ONCE,
                                  COH_CLEAN_UNIQUE};
      vif.req_cache = is_ns_op(t.op) ? CohCacheNormalNc : 4'b1111;
      vif.req_user = 0;
    end
    vif.wdat_valid = wq_data.size() > 0 && (wq_hold || $urandom_range(0, 3) != 0);
    if (wq_data.size() > 0) begin
      vif.wdat_data = wq_data[0];
      vif.wdat_strb = wq_strb[0];
      vif.wdat_last = wq_last[0];
    end
    vif.rsp_ready  = 1;
    vif.snp_ready  = $urandom_range(0, 99) < snp_ready_pct;
    vif.srsp_valid = ansq.size() > 0 && ansq[0].due <= ref_m.cycle;
    if (ansq.size() > 0) begin
      ib_l2_snp_ans a = ansq[0];
      vif.srsp_id          = 4'(a.id);
      vif.srsp_was_present = a.present;
      vif.srsp_data_valid  = a.dv;
      vif.srsp_data        = a.dv ? line_beat(a.data, a.beat * BusBytes) : 64'd0;
      vif.srsp_last        = !a.dv || a.beat == Beats - 1;
    end
    vif.ack_valid = ackq_id.size() > 0 && ackq_due[0] <= ref_m.cycle;
    if (ackq_id.size() > 0) vif.ack_id = 5'(ackq_id[0]);
  endfunction
endclass
