// ib_dc_seq_agent: the sequenced port (AMO, SC, cache-block operations, FENCE.I clean), the AXI
// device port and the cache control (dc_en, whole-cache walks) as the bench drives them, with
// their checks: one done per granted operation, after the grant; the AMO's old word and the
// SC's outcome against the reference; after a clean or flush (CBO, FENCE.I) the bus memory of
// the line (every line) equals the reference; dc_busy from the walk request to its end; one
// device answer per access, its read data from the reference. The LSU's rules are kept: one
// operation at a time, issued by the test only with the read port and the drain idle.
class ib_dc_seq_agent;
  virtual ib_dc_lsu_if vif;
  ib_dc_cfg            cfg;
  ib_dc_ref            refm;
  ib_dc_axi_slave      slv;
  longint unsigned     evict_cycle[int unsigned];  // last evict pulse of each line
  longint unsigned     evict_set_cycle[int unsigned];  // last set-only evict pulse of each set
  int unsigned         n_evict;
  int unsigned         n_op                                                                    [8];
  int unsigned         n_sc_fail;
  int unsigned         n_dev;
  int unsigned         n_walk;
  int unsigned         n_again;  // answers "again" (the operation was requested again)
  bit                  op_open;  // a sequenced operation is granted and not done
  bit                  dev_open;
  bit                  ecc_ok;  // errors allowed on AMO answers (injection)
  dcs_rsp_t            last_rsp;
  dcs_rsp_t            op_rsp;  // answer taken by sample()
  ib_dev_rsp_t         dev_rsp;
  longint unsigned     op_gnt_cycle;
  localparam int unsigned WalkQuiet = 64;  // cycles after a walk checked for write-backs

  function new(virtual ib_dc_lsu_if vif, ib_dc_cfg cfg, ib_dc_ref refm, ib_dc_axi_slave slv);
    this.vif  = vif;
    this.cfg  = cfg;
    this.refm = refm;
    this.slv  = slv;
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d %s", vif.cycle, what));
  endfunction

  function automatic void reset();
    op_open               = 0;
    dev_open              = 0;
    vif.dcs_valid         = 1'b0;
    vif.dev_valid         = 1'b0;
    vif.ctl.dc_op_valid   = 1'b0;
    vif.ctl.dc_op         = COP_NONE;
    vif.ctl.ic_inval_all  = 1'b0;
    vif.ctl.ic_inval_line = 1'b0;
    vif.ctl.ic_inval_addr = '0;
    vif.ctl.ic_en         = 1'b1;
  endfunction

  // Per-cycle monitor (falling edge): evict pulses, stray answers.
  function automatic void sample ();
    if (!vif.rst_n) return;
    if (vif.evict_valid && vif.evict_set) begin
      // Tag parity error: the address is built from the flipped tag, only its set is known.
      evict_set_cycle[set_of(vif.evict_addr)] = vif.cycle;
      n_evict++;
    end else if (vif.evict_valid) begin
      evict_cycle[line_of(vif.evict_addr)] = vif.cycle;
      trace(vif.evict_addr, vif.cycle, "evicted");
      n_evict++;
    end
    // A posted store (the uncached write ID with no device access open) owes its B: FENCE waits.
    if (vif.wr_idle && slv.in_flight(DcUcWriteId) && !dev_open) begin
      fail("wr_idle high while an uncached store waits for its B");
    end
    if (vif.dcs_done) begin
      if (!op_open) fail("dcs_done with no sequenced operation granted");
      if (vif.cycle <= op_gnt_cycle) fail("dcs_done in the grant cycle");
      op_open = 0;
      op_rsp  = vif.dcs_rsp;
    end
    if (vif.dev_rsp_valid) begin
      if (!dev_open) fail("device answer with no device access");
      dev_open = 0;
      dev_rsp  = vif.dev_rsp;
    end
  endfunction

  function automatic logic [31:0] amo_calc(ib_amo_op_e op, logic [31:0] old, logic [31:0] b);
    case (op)
      AMO_SWAP: return b;
      AMO_ADD:  return old + b;
      AMO_XOR:  return old ^ b;
      AMO_AND:  return old & b;
      AMO_OR:   return old | b;
      AMO_MIN:  return $signed(old) < $signed(b) ? old : b;
      AMO_MAX:  return $signed(old) > $signed(b) ? old : b;
      AMO_MINU: return old < b ? old : b;
      AMO_MAXU: return old > b ? old : b;
      default:  return 'x;
    endcase
  endfunction

  // Bus memory of the line at a equals the reference.
  function automatic void check_line(logic [31:0] a, string what);
    logic [31:0] l;
    l = line_of(a);
    for (int i = 0; i < DcLineBytes; i += 4) begin
      if (slv.word(l + i) !== refm.word(l + i)) begin
        fail($sformatf(
             "after %s: bus memory at %h holds %h, expected %h",
             what,
             l + i,
             slv.word(
                 l + i
             ),
             refm.word(
                 l + i
             )
             ));
      end
    end
  endfunction

  function automatic void check_all(string what);
    foreach (refm.touched[l]) check_line(l, what);
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
    #1ps;
  endtask

  // One sequenced operation; returns its answer. An answer "again" (not performed: the cache
  // started a refill, a write-back or its walk, or found the line busy) is followed by the same
  // request, as the LSU does, until the operation is answered otherwise.
  task automatic op(dcs_op_e o, logic [31:0] a, ib_amo_op_e amo, logic [31:0] wdata,
                    output dcs_rsp_t rsp);
    int unsigned n;
    int unsigned tries;
    tries = 0;
    do begin
      @(posedge vif.clk);
      #1ps;
      vif.dcs_valid      = 1'b1;
      vif.dcs_req.op     = o;
      vif.dcs_req.addr   = a;
      vif.dcs_req.amo_op = amo;
      vif.dcs_req.wdata  = wdata;
      vif.dcs_req.user   = 1'b0;
      n                  = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.dcs_gnt) break;
        if (++n > 20000) fail($sformatf("sequenced operation %s at %h never granted", o.name(), a));
      end
      op_open      = 1;
      op_gnt_cycle = vif.cycle;
      if (trace_on) $display("[trace %0d] %s %h granted", vif.cycle, o.name(), a);
      @(posedge vif.clk);
      #1ps;
      vif.dcs_valid = 1'b0;
      vif.dcs_req   = 'x;
      n             = 0;
      while (op_open) begin
        if (++n > 20000) fail($sformatf("sequenced operation %s at %h never done", o.name(), a));
        @(negedge vif.clk);
      end
      rsp = op_rsp;
      if (rsp.again && (rsp.err || rsp.sc_fail)) begin
        fail($sformatf("%s at %h answered again with err or sc_fail", o.name(), a));
      end
      if (rsp.again) n_again++;
      if (++tries > 1000)
        fail($sformatf("sequenced operation %s at %h answered again %0d times", o.name(), a, tries
             ));
    end while (rsp.again);
    last_rsp = rsp;
    trace(a, vif.cycle, $sformatf(
          "%s done rdata %h err %0d sc_fail %0d", o.name(), rsp.rdata, rsp.err, rsp.sc_fail));
    n_op[o]++;
  endtask

  task automatic amo(logic [31:0] a, ib_amo_op_e o, logic [31:0] b);
    dcs_rsp_t        rsp;
    logic     [31:0] old;
    old = refm.word(a);
    op(DCS_AMO, a, o, b, rsp);
    if (rsp.err) begin
      if (!ecc_ok) fail($sformatf("AMO %s at %h answered err", o.name(), a));
      return;
    end
    if (rsp.rdata !== old) begin
      fail($sformatf("AMO %s at %h: old word %h, expected %h", o.name(), a, rsp.rdata, old));
    end
    refm.write_word(a, 4'hf, amo_calc(o, old, b));
  endtask

  function automatic int unsigned set_of(logic [31:0] a);
    return (a >> DcOffW) & (Sets - 1);
  endfunction

  // The line of a, or any line of its set (set-only pulse), left the cache since cycle c.
  function automatic bit evicted_since(logic [31:0] a, longint unsigned c);
    if (evict_cycle.exists(line_of(a)) && evict_cycle[line_of(a)] >= c) return 1;
    return evict_set_cycle.exists(set_of(a)) && evict_set_cycle[set_of(a)] >= c;
  endfunction

  // SC after an LR granted in cycle lr_cycle; the LSU sends it only while its reservation holds
  // (it clears the reservation on an evict pulse of its line or a set-only pulse of its set).
  task automatic sc(logic [31:0] a, logic [31:0] d, longint unsigned lr_cycle);
    dcs_rsp_t rsp;
    if (evicted_since(a, lr_cycle)) return;
    op(DCS_SC, a, AMO_SWAP, d, rsp);
    if (rsp.err) fail($sformatf("SC at %h answered err", a));
    if (rsp.sc_fail) begin
      n_sc_fail++;
      if (!evicted_since(a, lr_cycle)) begin
        fail($sformatf("SC at %h failed with the reservation's line never evicted since the LR", a
             ));
      end
    end else begin
      refm.write_word(a, 4'hf, d);
    end
  endtask

  task automatic cbo(dcs_op_e o, logic [31:0] a);
    dcs_rsp_t rsp;
    op(o, a, AMO_SWAP, '0, rsp);
    if (rsp.err) fail($sformatf("%s at %h answered err", o.name(), a));
    if (o != DCS_CBO_INVAL) check_line(a, o.name());
  endtask

  task automatic clean_all();
    dcs_rsp_t rsp;
    op(DCS_CLEAN_ALL, '0, AMO_SWAP, '0, rsp);
    if (rsp.err) fail("FENCE.I clean answered err");
    check_all("FENCE.I clean");
  endtask

  // A whole-cache walk of the cache control; returns when dc_busy falls.
  task automatic walk(ib_cache_op_e o);
    int unsigned n;
    @(posedge vif.clk);
    #1ps;
    vif.ctl.dc_op_valid = 1'b1;
    vif.ctl.dc_op       = o;
    @(posedge vif.clk);
    #1ps;
    vif.ctl.dc_op_valid = 1'b0;
    vif.ctl.dc_op       = COP_NONE;
    @(negedge vif.clk);
    if (trace_on) $display("[trace %0d] %s walk requested", vif.cycle, o.name());
    if (!vif.dc_busy) fail($sformatf("dc_busy low in the cycle after the %s request", o.name()));
    n = 0;
    while (vif.dc_busy) begin
      if (++n > 100000) fail($sformatf("%s walk never ends", o.name()));
      @(negedge vif.clk);
    end
    n_walk++;
    if (trace_on) $display("[trace %0d] %s walk ended", vif.cycle, o.name());
    // dc_busy covers the write-backs the walk made up to their B (the slave writes its memory
    // at B): a clean or flush is in memory when busy falls, and no write-back follows it (the
    // read port and the drain are idle).
    if (o != COP_DC_INVAL && !slv.in_flight(DcUcWriteId)) begin
      check_all($sformatf("%s walk when dc_busy fell", o.name()));
    end
    for (int unsigned k = 0; k < WalkQuiet; k++) begin
      if (slv.in_flight(DcWbId) || (WbN > 1 && slv.in_flight(DcWb1Id))) begin
        fail($sformatf("write-back on the bus %0d cycles after dc_busy fell (%s walk)", k, o.name()
             ));
        break;
      end
      @(negedge vif.clk);
    end
  endtask

  // One AXI device access; checks read data against the reference device memory.
  task automatic dev(bit we, logic [31:0] a, logic [3:0] be, logic [31:0] wdata);
    int unsigned            n;
    logic            [31:0] exp;
    ib_dev_rsp_t            rsp;
    longint unsigned        acc_cycle;
    exp = refm.word(a);
    @(posedge vif.clk);
    #1ps;
    vif.dev_valid     = 1'b1;
    vif.dev_req.addr  = a;
    vif.dev_req.we    = we;
    vif.dev_req.be    = be;
    vif.dev_req.wdata = wdata;
    vif.dev_req.user  = 1'b0;
    n                 = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.dev_ready) break;
      if (++n > 20000) fail($sformatf("device access at %h never accepted", a));
    end
    dev_open  = 1;
    acc_cycle = vif.cycle;
    @(posedge vif.clk);
    #1ps;
    vif.dev_valid = 1'b0;
    n             = 0;
    while (dev_open) begin
      if (++n > 20000) fail($sformatf("device access at %h never answered", a));
      @(negedge vif.clk);
    end
    rsp = dev_rsp;
    n_dev++;
    if (we) begin
      refm.write_word(a, be, wdata);
      if (rsp.err && slv.n_err == 0) fail($sformatf("device write at %h answered err", a));
    end else if (rsp.err) begin
      if (!slv.rd_err_ok(a, acc_cycle, vif.cycle)) begin
        fail($sformatf("device read at %h answered err with no bus error", a));
      end
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (be[i] && rsp.rdata[8*i+:8] !== exp[8*i+:8]) begin
          fail($sformatf("device read at %h be %b: data %h, expected %h", a, be, rsp.rdata, exp));
        end
      end
    end
  endtask
endclass : ib_dc_seq_agent
