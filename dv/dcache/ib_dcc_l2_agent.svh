// ib_dcc_l2_agent: the L2 side of the coherent D-cache bench: answers the L1's requests from its
// memory (the inherited bus memory of ib_dc_axi_slave, so the core-side agents' checks of the
// memory apply unchanged) and keeps the directory of each line (ib_dcc_line). A request waits a
// random latency before the L2 starts it, and not while a snoop of its line is outstanding (the
// L2 serializes the transactions of a line); reads answer in wrap order from the critical beat
// with a random grant (Shared, Exclusive, Modified where allowed), CleanUnique answers a
// completion or, when a snoop took the line meanwhile, data as a ReadUnique; WriteBack, Evict
// and WriteNoSnoop answer a completion. Beats of different transactions interleave; errors are
// given on fills of read-only lines and on uncached reads where the core-side bench allows them,
// and where a directed test asks for them (every beat of a fill, CleanUnique answers: the next
// ones or every one of a line). Checks of the request side: one transaction per requester ID and
// per line in flight, the request's fields per operation, the directory state a request may come
// in (for a request that comes while the L1 holds a snoop of the line unanswered, the state
// that snoop's answer leaves), request data in request order with len + 1 beats and last on
// the final one, an acknowledge after every ReadShared, ReadUnique and CleanUnique fill, also
// one answered with an error (the interface chapter, Transactions), exactly once and after its
// last beat.
// sample() runs at the falling edge, drive() 1 ps after the rising edge.
class ib_dcc_l2_agent extends ib_dc_axi_slave;
  localparam int unsigned BeatSize = $clog2(BusBytes);

  virtual ib_dc_coh_if cvif;
  virtual ib_dc_lsu_if lvif;
  ib_dcc_cfg ccfg;
  ib_dcc_ref refm;
  ib_dc_seq_agent seq;  // evict pulses of the core side
  ib_dcc_line lines[int unsigned];
  ib_dcc_req by_id[int unsigned];  // per requester ID, not yet answered
  ib_dcc_req wq[$];  // requests whose data beats are owed, in order
  ib_dcc_req pend[$];  // handshaken, not started
  ib_dcc_req act[$];  // started, not answered
  ib_dcc_req ack_owed[int unsigned];  // fills answered (also with an error), acknowledge owed
  ib_dcc_req rsp_cur;  // the transaction whose beat is on the response channel
  int unsigned n_req[16];
  int unsigned n_grant[4];
  int unsigned n_ack;
  int unsigned n_cu_data;  // CleanUnique answered with data
  int unsigned n_cu_err;  // CleanUnique answered with an error
  int unsigned n_wb_dropped;  // WriteBack data not taken (the line was snooped)
  int unsigned n_silent;  // clean lines left without Evict (excl mode only)
  int unsigned n_checks;
  bit force_tmo;  // the next error answer is a timeout
  int unsigned force_cu_err;  // the next force_cu_err CleanUniques are answered with an error
  bit cu_err_line_valid;  // every CleanUnique of cu_err_line is answered with an error
  logic [31:0] cu_err_line;
  bit inval_valid;  // a CBO inval of inval_line runs
  logic [31:0] inval_line;
  int unsigned force_grant;  // the next line read is granted force_grant - 1 (0: random)
  ib_coh_pkg::coh_req_op_e last_op[int unsigned];  // last request of each line
  int cv_op;
  int cv_grant;
  int cv_resp;

  covergroup cg_req;
    cp_op: coverpoint cv_op {
      bins read_shared = {ib_coh_pkg::COH_READ_SHARED};
      bins read_unique = {ib_coh_pkg::COH_READ_UNIQUE};
      bins clean_unique = {ib_coh_pkg::COH_CLEAN_UNIQUE};
      bins write_back = {ib_coh_pkg::COH_WRITE_BACK};
      bins evict = {ib_coh_pkg::COH_EVICT};
      bins read_no_snoop = {ib_coh_pkg::COH_READ_NO_SNOOP};
      bins write_no_snoop = {ib_coh_pkg::COH_WRITE_NO_SNOOP};
    }
    cp_grant: coverpoint cv_grant {
      bins shared = {ib_coh_pkg::COH_GRANT_SHARED};
      bins exclusive = {ib_coh_pkg::COH_GRANT_EXCLUSIVE};
      bins modified = {ib_coh_pkg::COH_GRANT_MODIFIED};
    }
    cp_resp: coverpoint cv_resp {bins okay = {0}; bins error = {1}; bins timeout = {2};}
    x_op_grant: cross cp_op, cp_grant;
    x_op_resp: cross cp_op, cp_resp;
  endgroup
  // Sampled handshakes of the cycle
  bit req_hs;
  bit wd_hs;
  bit rsp_hs;
  bit ack_hs;

  function new(virtual ib_dc_coh_if cvif, virtual ib_dc_lsu_if lvif, virtual ib_axi_if avif,
               ib_dc_cfg cfg, ib_dcc_cfg ccfg, ib_dcc_ref refm);
    super.new(avif, cfg);
    this.cvif = cvif;
    this.lvif = lvif;
    this.ccfg = ccfg;
    this.refm = refm;
    cg_req    = new();
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d L2 side: %s", lvif.cycle, what));
  endfunction

  function automatic ib_dcc_line line(logic [31:0] a);
    logic [31:0] l;
    l = line_of(a);
    if (!lines.exists(l)) begin
      lines[l]      = new();
      lines[l].addr = l;
    end
    return lines[l];
  endfunction

  function automatic bit is_line_op(ib_coh_pkg::coh_req_op_e op);
    return op inside {ib_coh_pkg::COH_READ_SHARED, ib_coh_pkg::COH_READ_UNIQUE,
                      ib_coh_pkg::COH_CLEAN_UNIQUE, ib_coh_pkg::COH_WRITE_BACK,
                      ib_coh_pkg::COH_EVICT};
  endfunction

  // The L1 dropped the line from its array since its last fill (an evict pulse of the line or a
  // set-only pulse of its set).
  function automatic bit dropped(ib_dcc_line ln);
    return seq.evicted_since(ln.addr, ln.fill_cycle);
  endfunction

  function automatic void reset();
    super.reset();
    lines.delete();
    by_id.delete();
    wq.delete();
    pend.delete();
    act.delete();
    ack_owed.delete();
    rsp_cur        = null;
    cvif.req_ready = 1'b0;
    cvif.wd_ready  = 1'b0;
    cvif.rsp_valid = 1'b0;
    cvif.rsp_kind  = ib_coh_pkg::COH_RSP_DATA;
    cvif.rsp_id    = '0;
    cvif.rsp_data  = '0;
    cvif.rsp_last  = 1'b0;
    cvif.rsp_resp  = ib_coh_pkg::COH_OKAY;
    cvif.rsp_grant = ib_coh_pkg::COH_GRANT_EXCLUSIVE;
    cvif.ack_ready = 1'b1;
  endfunction

  // A clean hand-over of the line by the L1 (an Evict, a snoop answer without data of a unique
  // line): the L2's copy must hold every store the L1 performed.
  function automatic void check_l2_copy(ib_dcc_line ln, string what);
    for (int i = 0; i < DcLineBytes; i++) begin
      if (!refm.take_byte(ln.addr + i, rd_byte(ln.addr + i))) begin
        fail($sformatf(
             "%s of %h: the L2 holds %h at %h, the core wrote %h (dirty data lost)",
             what,
             ln.addr,
             rd_byte(
                 ln.addr + i
             ),
             ln.addr + i,
             refm.rd_byte(
                 ln.addr + i
             )
             ));
      end
    end
  endfunction

  // The L1's data of a line (a WriteBack's beat, a snoop's dirty beat): checked against the
  // reference, byte by byte.
  function automatic void check_l1_beat(logic [31:0] ba, logic [63:0] d, logic [7:0] s,
                                        string what);
    string more = " or an earlier store's";
    for (int i = 0; i < BusBytes; i++) begin
      if (s[i] && !refm.take_byte(ba + i, d[8*i+:8])) begin
        fail($sformatf(
             "%s: byte %h is %h, the reference allows %h%s",
             what,
             ba + i,
             d[8*i+:8],
             refm.rd_byte(
                 ba + i
             ),
             refm.pending(
                 ba + i
             ) ? more : ""
             ));
      end
    end
  endfunction

  function automatic void check_fields(ib_dcc_req r);
    logic [3:0] exp_cache;
    case (r.op)
      ib_coh_pkg::COH_READ_SHARED, ib_coh_pkg::COH_READ_UNIQUE: begin
        if (r.len != 8'(Beats - 1) || r.size != 3'(BeatSize) || !r.wrap) begin
          fail($sformatf(
               "%s: len %0d size %0d wrap %0b, expected a wrapping line read",
               r.name(),
               r.len,
               r.size,
               r.wrap
               ));
        end
      end
      ib_coh_pkg::COH_WRITE_BACK: begin
        if (r.len != 8'(Beats - 1) || r.size != 3'(BeatSize)
            || (r.addr & (BusBytes - 1)) != 0) begin
          fail($sformatf(
               "%s: len %0d size %0d, expected the line's %0d beats", r.name(), r.len, r.size, Beats
               ));
        end
      end
      ib_coh_pkg::COH_READ_NO_SNOOP, ib_coh_pkg::COH_WRITE_NO_SNOOP: begin
        exp_cache = r.addr >= MemBase ? ib_coh_pkg::CohCacheNormalNc : ib_coh_pkg::CohCacheDevice;
        if (r.len != 0 || r.size > 3'd2 || r.cache != exp_cache
            || (r.addr & ((1 << r.size) - 1)) != 0) begin
          fail($sformatf(
               "%s: len %0d size %0d cache %b, expected a single aligned access with %b",
               r.name(),
               r.len,
               r.size,
               r.cache,
               exp_cache
               ));
        end
      end
      default: ;
    endcase
    if (is_line_op(r.op) && r.addr < MemBase) fail($sformatf("%s: not in AXI memory", r.name()));
    if (r.op inside {ib_coh_pkg::COH_READ_ONCE, ib_coh_pkg::COH_READ_NO_SNOOP_EXCL,
                     ib_coh_pkg::COH_WRITE_NO_SNOOP_EXCL}) begin
      fail($sformatf("%s: not an operation of this D-cache traffic", r.name()));
    end
    if (int'(r.op) > int'(ib_coh_pkg::COH_WRITE_NO_SNOOP_EXCL)) begin
      fail($sformatf("request with an undefined operation %0d", r.op));
    end
  endfunction

  // A ReadShared or ReadUnique when the L2 starts it (snoops of its line answered): only for a
  // line the L1 no longer holds, its Evict or WriteBack first.
  function automatic void check_fill_dir(ib_dcc_req r, ib_dcc_line ln);
    if (ln.dir == ib_coh_pkg::COH_S && ccfg.shared_drop_ok && dropped(ln)) begin
      // MEI: a to-Shared snoop took the line (clean: the L2 holds its data)
      ln.dir = ib_coh_pkg::COH_I;
      n_silent++;
    end
    if (ln.dir != ib_coh_pkg::COH_I && !ccfg.evict_strict && dropped(ln) && !ln.granted_m) begin
      // The AXI bridge's contract: a clean line left without its Evict
      check_l2_copy(ln, "clean line left without Evict");
      ln.dir = ib_coh_pkg::COH_I;
      n_silent++;
    end
    if (ln.dir != ib_coh_pkg::COH_I) begin
      string why;
      why = dropped(ln) ? ": it left the array (evict pulse) with no Evict or WriteBack" :
          " (its Evict or WriteBack first)";
      fail($sformatf("%s while the L2 records the line %s%s", r.name(), ln.dir.name(), why));
    end
    if (ln.evict_owed) begin
      fail($sformatf(
           "%s: a snoop found the line gone, its Evict never came (%s)",
           r.name(),
           "a to-Shared snoop keeps a Shared copy"
           ));
    end
  endfunction

  // The directory state a request of the line may come in (fills: check_fill_dir).
  function automatic void check_dir(ib_dcc_req r, ib_dcc_line ln);
    case (r.op)
      ib_coh_pkg::COH_CLEAN_UNIQUE: begin
        if (ln.dir == ib_coh_pkg::COH_E) fail($sformatf("%s of a line held unique", r.name()));
        if (ln.dir == ib_coh_pkg::COH_I && !(ln.held && ln.last_snp_valid)) begin
          fail($sformatf("%s of a line the L1 never held Shared", r.name()));
        end
      end
      ib_coh_pkg::COH_WRITE_BACK: begin
        if (!ln.held) fail($sformatf("%s of a line never granted", r.name()));
        if (ln.dir != ib_coh_pkg::COH_E && !ln.snp_data_since) begin
          fail($sformatf(
               "%s of a line held %s that no snoop since its fill found dirty",
               r.name(),
               ln.dir.name()
               ));
        end
      end
      ib_coh_pkg::COH_EVICT: begin
        if (!ln.held) fail($sformatf("%s of a line never granted", r.name()));
        // A CBO inval drops the line's dirty data with it (the bench invalidates only lines
        // whose data the L2 holds, so the reference stays right).
        if (ln.dir == ib_coh_pkg::COH_E && ln.granted_m && !(inval_valid && inval_line == ln.addr))
        begin
          fail($sformatf("%s of a line granted Modified (its dirty data is lost)", r.name()));
        end
        if (ln.dir == ib_coh_pkg::COH_E) check_l2_copy(ln, r.name());
      end
      default: ;
    endcase
  endfunction

  // The snoop of ln that the L1 had taken is answered, the directory updated: the check of a
  // request that came meanwhile.
  function automatic void snoop_answered(ib_dcc_line ln);
    ln.snp_taken = 0;
    if (ln.req != null && ln.req.dir_late) begin
      ln.req.dir_late = 0;
      check_dir(ln.req, ln);
    end
  endfunction

  function automatic void take_req();
    ib_dcc_req  r;
    ib_dcc_line ln;
    r           = new();
    r.op        = cvif.req_op;
    r.id        = cvif.req_id;
    r.addr      = cvif.req_addr;
    r.len       = cvif.req_len;
    r.size      = cvif.req_size;
    r.wrap      = cvif.req_wrap;
    r.cache     = cvif.req_cache;
    r.req_cycle = lvif.cycle;
    n_checks++;
    n_req[r.op]++;
    trace(r.addr, lvif.cycle, $sformatf("request %s", r.name()));
    if (by_id.exists(r.id)) fail($sformatf("%s: ID %0d already outstanding", r.name(), r.id));
    if (ack_owed.exists(r.id))
      fail($sformatf("%s: the fill of ID %0d not acknowledged", r.name(), r.id));
    check_fields(r);
    if (is_line_op(r.op)) begin
      ln = line(r.addr);
      if (ln.req != null)
        fail($sformatf("%s while %s of the line is in flight", r.name(), ln.req.name()));
      // The L1 takes a snoop's state change at the snoop's lookup and may ask for the line
      // from the new state (a CleanUnique of the line a to-Shared made Shared) before the
      // L2 has its answer (a dirty answer's beats, the snoop-response channel not ready):
      // the L2 serves the request after the snoop (rule 1, start waits for the answer), so
      // the request is checked against the directory the answer leaves.
      if (ln.snp_taken) r.dir_late = 1;
      else check_dir(r, ln);
      ln.req           = r;
      last_op[ln.addr] = r.op;
      if (r.op inside {ib_coh_pkg::COH_WRITE_BACK, ib_coh_pkg::COH_EVICT}) ln.evict_owed = 0;
    end
    if (ib_coh_pkg::coh_req_has_data(r.op)) begin
      ib_dc_axi_txn t;
      wq.push_back(r);
      // Placeholder for the core-side checks that ask whether a write of an ID is in flight
      t    = new();
      t.id = 4'(r.id);
      b_q.push_back(t);
      n_wr++;
    end
    r.start_cycle = lvif.cycle + 1 + ccfg.lat_min + $urandom_range(ccfg.lat_max);
    by_id[r.id]   = r;
    pend.push_back(r);
  endfunction

  function automatic void take_wd();
    ib_dcc_req r;
    if (wq.size() == 0) begin
      fail("request data beat with no write request owing it");
      return;
    end
    r = wq[0];
    r.wdata.push_back(cvif.wd_data);
    r.wstrb.push_back(cvif.wd_strb);
    if (cvif.wd_last !== (r.wdata.size() == r.len + 1)) begin
      fail(
          $sformatf(
          "%s: data beat %0d of %0d with last %b", r.name(), r.wdata.size(), r.len + 1, cvif.wd_last
          ));
    end
    if (r.op == ib_coh_pkg::COH_WRITE_BACK && cvif.wd_strb[BusBytes-1:0] != '1) begin
      fail($sformatf(
           "%s: beat %0d strobes %b, expected all", r.name(), r.wdata.size() - 1, cvif.wd_strb));
    end
    if (r.wdata.size() == r.len + 1) void'(wq.pop_front());
  endfunction

  function automatic void take_ack();
    ib_dcc_req        r;
    ib_dcc_line       ln;
    logic       [7:0] id;
    id = cvif.ack_id;
    n_ack++;
    if (ack_owed.exists(id)) begin
      r = ack_owed[id];
      ack_owed.delete(id);
      trace(r.addr, lvif.cycle, $sformatf("acknowledge %s", r.name()));
      ln      = line(r.addr);
      ln.busy = 0;
      ln.req  = null;
    end else if (by_id.exists(id) && !by_id[id].answered) begin
      fail($sformatf("acknowledge of %s before its last response", by_id[id].name()));
    end else begin
      fail($sformatf("acknowledge of ID %0d with no fill owing one", id));
    end
  endfunction

  // A response beat taken by the L1.
  function automatic void beat_taken();
    ib_dcc_req    r;
    ib_dcc_line   ln;
    ib_dc_axi_txn t;
    r       = rsp_cur;
    rsp_cur = null;
    if (r.beat == 0 && is_line_op(r.op)) begin
      ln = line(r.addr);
      if (r.as_data && !r.failed) begin
        ln.dir = r.grant == ib_coh_pkg::COH_GRANT_SHARED ? ib_coh_pkg::COH_S : ib_coh_pkg::COH_E;
        ln.granted_m = r.grant == ib_coh_pkg::COH_GRANT_MODIFIED;
        ln.held = 1;
        ln.fill_cycle = lvif.cycle;
        ln.last_snp_valid = 0;
        ln.last_snp_data = 0;
        ln.snp_data_since = 0;
        n_grant[r.grant]++;
      end else if (r.op == ib_coh_pkg::COH_CLEAN_UNIQUE && !r.as_data && !r.failed) begin
        ln.dir = ib_coh_pkg::COH_E;
        n_grant[r.grant]++;
      end
    end
    r.beat++;
    if (r.beat < (r.as_data ? r.rdata.size() : 1)) return;
    // Last beat: the transaction is answered
    r.answered  = 1;
    r.end_cycle = lvif.cycle;
    foreach (act[k]) begin
      if (act[k] == r) begin
        act.delete(k);
        break;
      end
    end
    foreach (failed_rd[k])
    if (failed_rd[k].start_cycle == r.req_cycle && failed_rd[k].addr == r.addr)
      failed_rd[k].end_cycle = lvif.cycle;
    by_id.delete(r.id);
    if (ib_coh_pkg::coh_req_has_data(r.op)) begin
      foreach (b_q[k]) begin
        if (b_q[k].id == 4'(r.id)) begin
          b_q.delete(k);
          break;
        end
      end
    end
    trace(r.addr, lvif.cycle, $sformatf(
          "answered %s grant %s failed %0d", r.name(), r.grant.name(), r.failed));
    case (r.op)
      ib_coh_pkg::COH_READ_SHARED, ib_coh_pkg::COH_READ_UNIQUE, ib_coh_pkg::COH_CLEAN_UNIQUE: begin
        // A failed fill owes its acknowledge too; the line stays busy until it comes. A failed
        // upgrade leaves the line Shared.
        ln = line(r.addr);
        if (r.failed && r.op == ib_coh_pkg::COH_CLEAN_UNIQUE && !r.as_data) begin
          ln.dir = ib_coh_pkg::COH_S;
        end
        ack_owed[r.id] = r;
      end
      ib_coh_pkg::COH_WRITE_BACK: begin
        ln = line(r.addr);
        if (ln.dir == ib_coh_pkg::COH_E) begin
          for (int k = 0; k < r.wdata.size(); k++) begin
            check_l1_beat(r.beat_addr(k), r.wdata[k], r.wstrb[k], r.name());
            for (int i = 0; i < BusBytes; i++) mem[r.beat_addr(k)+i] = r.wdata[k][8*i+:8];
          end
        end else begin
          n_wb_dropped++;  // the core no longer owns the line: a snoop took the data
        end
        ln.granted_m = 0;
        // A clean operation keeps the line (Exclusive); a victim or a flush left the array.
        if (dropped(ln)) ln.dir = ib_coh_pkg::COH_I;
        ln.busy = 0;
        ln.req  = null;
      end
      ib_coh_pkg::COH_EVICT: begin
        ln           = line(r.addr);
        ln.dir       = ib_coh_pkg::COH_I;
        ln.granted_m = 0;
        ln.busy      = 0;
        ln.req       = null;
      end
      ib_coh_pkg::COH_WRITE_NO_SNOOP: begin
        t       = new();
        t.addr  = r.addr;
        t.len   = r.len;
        t.size  = r.size;
        t.burst = 2'b01;
        t.data  = r.wdata;
        t.strb  = r.wstrb;
        write_mem(t);
      end
      default: ;
    endcase
  endfunction

  // An error status (SLVERR or DECERR).
  function automatic ib_coh_pkg::coh_resp_e err_resp();
    return ($urandom_range(1) != 0) ? ib_coh_pkg::COH_SLVERR : ib_coh_pkg::COH_DECERR;
  endfunction

  // Data beats of a line read: wrap order from the critical beat of the request. A forced error
  // fails every beat, a random one some beats (read-only lines only).
  function automatic void fill_line(ib_dcc_req r);
    logic        [31:0] ba;
    logic        [63:0] d;
    int unsigned        b0;
    bit                 err;
    bit                 all;
    b0  = (r.addr - r.line()) / BusBytes;
    all = force_rd_err != 0;
    err = all || (cfg.is_ro(r.addr) && $urandom_range(99) < ccfg.rd_err_pct);
    if (all) force_rd_err--;
    for (int k = 0; k < Beats; k++) begin
      ba = r.line() + ((b0 + k) % Beats) * BusBytes;
      d  = '0;
      for (int i = 0; i < BusBytes; i++) d[8*i+:8] = rd_byte(ba + i);
      r.rdata.push_back(d);
      if (err && (all || $urandom_range(Beats - 1) == k || $urandom_range(3) == 0)) begin
        r.resp.push_back(err_resp());
        r.failed = 1;
      end else begin
        r.resp.push_back(ib_coh_pkg::COH_OKAY);
      end
    end
    r.as_data = 1;
  endfunction

  // For the core-side read checks (rd_err_ok): a failed read as an AXI transaction.
  function automatic void log_failed(ib_dcc_req r);
    ib_dc_axi_txn t;
    t             = new();
    t.id          = 4'(r.id);
    t.addr        = r.addr;
    t.size        = r.as_data && is_line_op(r.op) ? 3'(BeatSize) : r.size;
    t.len         = r.as_data && is_line_op(r.op) ? 8'(Beats - 1) : r.len;
    t.burst       = r.as_data && is_line_op(r.op) ? 2'b10 : 2'b01;
    t.failed      = 1;
    t.start_cycle = r.req_cycle;
    foreach (r.resp[k]) t.resp.push_back(r.resp[k]);
    failed_rd.push_back(t);
    n_err++;
  endfunction

  function automatic ib_coh_pkg::coh_grant_e unique_grant();
    if (ccfg.grant_mod && $urandom_range(99) < ccfg.mod_pct) return ib_coh_pkg::COH_GRANT_MODIFIED;
    return ib_coh_pkg::COH_GRANT_EXCLUSIVE;
  endfunction

  function automatic ib_coh_pkg::coh_grant_e shared_grant();
    if (ccfg.grant_shared && $urandom_range(99) < ccfg.shared_pct)
      return ib_coh_pkg::COH_GRANT_SHARED;
    return unique_grant();
  endfunction

  function automatic void start(ib_dcc_req r);
    ib_dcc_line        ln;
    logic       [31:0] ba;
    logic       [63:0] d;
    r.started     = 1;
    r.ready_cycle = lvif.cycle + $urandom_range(ccfg.lat_max);
    r.grant       = ib_coh_pkg::COH_GRANT_EXCLUSIVE;
    r.comp_resp   = ib_coh_pkg::COH_OKAY;
    if (is_line_op(r.op)) begin
      ln      = line(r.addr);
      ln.busy = 1;
    end
    if (r.op inside {ib_coh_pkg::COH_READ_SHARED, ib_coh_pkg::COH_READ_UNIQUE}) begin
      check_fill_dir(r, ln);
    end
    case (r.op)
      ib_coh_pkg::COH_READ_SHARED: begin
        fill_line(r);
        r.grant = shared_grant();
      end
      ib_coh_pkg::COH_READ_UNIQUE: begin
        fill_line(r);
        r.grant = unique_grant();
      end
      ib_coh_pkg::COH_CLEAN_UNIQUE: begin
        if (ln.dir == ib_coh_pkg::COH_I) begin
          // A snoop took the line while the upgrade waited: served as a ReadUnique
          fill_line(r);
          r.grant = unique_grant();
          n_cu_data++;
        end
        if (force_cu_err != 0 || (cu_err_line_valid && cu_err_line == ln.addr)) begin
          // An error answer of the upgrade: every data beat, or the completion
          if (force_cu_err != 0) force_cu_err--;
          r.failed = 1;
          n_cu_err++;
          if (r.as_data) foreach (r.resp[k]) r.resp[k] = err_resp();
          else begin
            r.comp_resp = err_resp();
            n_err++;
          end
        end
      end
      ib_coh_pkg::COH_READ_NO_SNOOP: begin
        for (int k = 0; k <= r.len; k++) begin
          ba = r.beat_addr(k) & ~(BusBytes - 1);
          d  = '0;
          for (int i = 0; i < BusBytes; i++) d[8*i+:8] = rd_byte(ba + i);
          r.rdata.push_back(d);
          r.resp.push_back(ib_coh_pkg::COH_OKAY);
        end
        if (err_allowed(
                r.addr
            ) && (force_rd_err != 0 || $urandom_range(
                99
            ) < ccfg.rd_err_pct)) begin
          r.resp[0] = err_resp();
          r.failed  = 1;
          if (force_rd_err != 0) force_rd_err--;
        end
        r.as_data = 1;
      end
      ib_coh_pkg::COH_WRITE_BACK, ib_coh_pkg::COH_WRITE_NO_SNOOP: begin
        if (force_b_err || $urandom_range(99) < ccfg.comp_err_pct) begin
          force_b_err = 0;
          r.comp_resp = err_resp();
          r.failed    = 1;
          n_err++;
        end
      end
      default: ;  // completions of CleanUnique and Evict
    endcase
    if (force_grant != 0 && r.as_data && is_line_op(r.op)) begin
      r.grant     = ib_coh_pkg::coh_grant_e'(force_grant - 1);
      force_grant = 0;
    end
    if (r.failed && (force_tmo || $urandom_range(99) < ccfg.tmo_pct)) begin
      r.timeout = 1;
      force_tmo = 0;
    end
    if (r.failed && r.as_data) log_failed(r);
    trace(r.addr, lvif.cycle, $sformatf("start %s grant %s", r.name(), r.grant.name()));
    act.push_back(r);
  endfunction

  function automatic void sample ();
    req_hs = cvif.req_valid && cvif.req_ready;
    wd_hs  = cvif.wd_valid && cvif.wd_ready;
    rsp_hs = cvif.rsp_valid && cvif.rsp_ready;
    ack_hs = cvif.ack_valid && cvif.ack_ready;
    if (!lvif.rst_n) return;
    if (cvif.rsp_valid && cvif.rsp_ready !== 1'b1) fail("response channel not ready");
    if (ack_hs) take_ack();
    if (req_hs) take_req();
    if (wd_hs) take_wd();
    if (rsp_hs && rsp_cur != null) beat_taken();
  endfunction

  // A transaction may send its next beat: started, its latency over, a write's data all in.
  function automatic bit can_answer(ib_dcc_req r);
    if (r.ready_cycle > lvif.cycle) return 0;
    if (ib_coh_pkg::coh_req_has_data(r.op) && r.wdata.size() != r.len + 1) return 0;
    return 1;
  endfunction

  function automatic void drive();
    int unsigned cand[$];
    ib_dcc_req   r;
    if (!lvif.rst_n) begin
      reset();
      return;
    end
    cvif.req_ready = $urandom_range(99) < ccfg.req_ready_pct;
    cvif.wd_ready  = $urandom_range(99) < ccfg.wd_ready_pct;
    cvif.ack_ready = 1'b1;
    // Start requests whose latency is over (a line's request waits while the line is snooped)
    for (int k = 0; k < pend.size(); k++) begin
      r = pend[k];
      if (r.start_cycle > lvif.cycle) continue;
      if (is_line_op(r.op) && line(r.addr).snp_open) continue;
      start(r);
      pend.delete(k);
      k--;
    end
    // Next response beat (transactions interleave beat by beat)
    if (rsp_cur == null) begin
      cand.delete();
      foreach (act[k]) if (can_answer(act[k])) cand.push_back(k);
      if (cand.size() != 0 && $urandom_range(99) < ccfg.beat_pct) begin
        rsp_cur = act[cand[$urandom_range(cand.size()-1)]];
      end
    end
    if (rsp_cur != null) begin
      r              = rsp_cur;
      cvif.rsp_valid = 1'b1;
      cvif.rsp_id    = r.id;
      cvif.rsp_grant = r.grant;
      if (r.as_data) begin
        cvif.rsp_kind = ib_coh_pkg::COH_RSP_DATA;
        cvif.rsp_data = r.rdata[r.beat];
        cvif.rsp_resp = r.resp[r.beat];
        cvif.rsp_last = r.beat == r.rdata.size() - 1;
      end else begin
        cvif.rsp_kind = ib_coh_pkg::COH_RSP_COMP;
        cvif.rsp_data = 'x;
        cvif.rsp_resp = r.comp_resp;
        cvif.rsp_last = 1'b1;
      end
      cvif.rsp_timeout = r.timeout && cvif.rsp_resp != ib_coh_pkg::COH_OKAY;
    end else begin
      cvif.rsp_valid   = 1'b0;
      cvif.rsp_data    = 'x;
      cvif.rsp_timeout = 1'b0;
    end
  endfunction

  // Nothing outstanding: every request answered, every acknowledge received.
  function automatic bit idle();
    return by_id.size() == 0 && ack_owed.size() == 0 && wq.size() == 0;
  endfunction

  // End of a test: no acknowledge or owed Evict left.
  function automatic void check_end();
    foreach (ack_owed[id]) fail($sformatf("acknowledge of %s never sent", ack_owed[id].name()));
    foreach (by_id[id]) fail($sformatf("%s never answered", by_id[id].name()));
    foreach (lines[l]) begin
      if (lines[l].evict_owed)
        fail($sformatf("line %h: the Evict of its dropped copy never came", l));
    end
  endfunction
endclass : ib_dcc_l2_agent
