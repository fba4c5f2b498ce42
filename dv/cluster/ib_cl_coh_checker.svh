// ib_cl_coh_checker: coherence checker of the cluster bench over both cores' committed accesses
// to AXI memory (loads, stores, AMOs, LR and successful SC, as their retirement records give
// them, after the core's reference model accepted the record). Per byte an ib_cl_coh_loc holds
// the stores in a coherence order built from the constraints of RVWMO (read-read, read-write,
// write-read and write-write coherence, atomicity of AMOs and of paired LR/SC); each load is
// resolved to the store it read by its value (the programs store unique values per address; a
// word load picks, per byte, the store whose other bytes also match) and must be one that the
// order allows at that point of its hart's program order. A value that no store retired by then
// wrote (nor an AMO or SC retired up to AtomicEarly cycles later, nor the initial memory) is a
// violation, once DeferCycles have passed and the other core has nothing older left. The first
// violation is reported with its cycle, core, pc and address; a load whose store cannot be told
// apart is counted as unresolved (its constraints are not added).
// Events of one core are taken in program order; the two cores' queues advance independently.
class ib_cl_coh_checker;

  localparam int unsigned DeferCycles = 64;
  // An AMO or SC writes before it retires (it retires once its write is done, on non-cacheable
  // memory after the B response): a load may return its value up to this many cycles before.
  localparam int unsigned AtomicEarly = 48;

  typedef enum int {
    EV_LOAD,
    EV_STORE,
    EV_AMO,
    EV_LR,
    EV_SC
  } kind_e;

  typedef struct {
    kind_e           kind;
    bit [31:0]       addr;   // word address
    bit [3:0]        be;
    bit [31:0]       rdata;  // lane-aligned
    bit [31:0]       wdata;
    longint unsigned cyc;
    bit [31:0]       pc;
  } ev_t;

  ib_axi_mem_pkg::ib_axi_mem init_mem;  // the initial memory (image, unwritten-byte values)
  ib_cl_coh_loc locs[bit [31:0]];
  ev_t q[2][$];
  // Store events: word address and lanes (event 0, the initial value, covers every byte).
  bit [31:0] ev_addr[$];
  bit [3:0] ev_be[$];
  bit ev_atomic[$];  // written by an AMO or SC
  // LR of each hart: word address and the node each byte read (-1 unresolved)
  bit lr_valid[2];
  bit [31:0] lr_addr[2];
  int lr_node[2][4];
  bit failed;
  string fail_msg;
  int unsigned n_viol;
  int unsigned n_loads[2];  // reads resolved (loads, LR, AMO read parts)
  int unsigned n_stores[2];  // stores (stores, SC, AMO write parts)
  int unsigned n_atomic[2];  // atomic successions recorded (AMO, paired SC)
  int unsigned n_remote[2];  // reads that returned the other core's store
  int unsigned n_unresolved;

  function new(ib_axi_mem_pkg::ib_axi_mem init_mem);
    this.init_mem = init_mem;
    ev_addr.push_back(32'h0);
    ev_be.push_back(4'h0);
    ev_atomic.push_back(1'b0);
  endfunction

  function void put(int h, kind_e kind, bit [31:0] addr, bit [3:0] be, bit [31:0] rdata,
                    bit [31:0] wdata, longint unsigned cyc, bit [31:0] pc);
    ev_t e;
    e.kind  = kind;
    e.addr  = {addr[31:2], 2'b00};
    e.be    = be;
    e.rdata = rdata;
    e.wdata = wdata;
    e.cyc   = cyc;
    e.pc    = pc;
    q[h].push_back(e);
  endfunction

  local function ib_cl_coh_loc loc(bit [31:0] a);
    if (!locs.exists(a)) locs[a] = new(a, init_mem.read8(a));
    return locs[a];
  endfunction

  local function void violation(int h, ev_t e, bit [31:0] a, string msg);
    n_viol++;
    if (failed) return;
    failed = 1'b1;
    fail_msg =
        $sformatf("coherence: cycle %0d core %0d pc %h address %h: %s", e.cyc, h, e.pc, a, msg);
    $display("[coh] %s", fail_msg);
  endfunction

  // Store event e covers byte a.
  local function bit covers(int e, bit [31:0] a);
    if (e == 0) return 1'b1;
    return ev_addr[e] == {a[31:2], 2'b00} && ev_be[e][a[1:0]];
  endfunction

  // The node each byte of the read of e returned: 0 found (node[b] >= 0, or -1 unresolved), 1
  // not yet. A byte's candidates are the stores of its value retired by then (an AMO or SC up
  // to AtomicEarly cycles later); of them, those whose store event also matches every other byte
  // of the read that it covers. While some byte has no such candidate the read waits (its store
  // may not have retired yet); once decide is set, a byte without one takes its only candidate
  // by value (the bytes came from stores of different sizes), and a byte with none is a value
  // no store wrote.
  local function bit resolve(ev_t e, bit decide, output int node[4]);
    int cand[4][$];
    int keep[4][$];
    for (int b = 0; b < 4; b++) begin
      node[b] = -1;
      if (!e.be[b]) continue;
      begin
        ib_cl_coh_loc       l = loc(e.addr + b);
        bit           [7:0] v = e.rdata[8*b+:8];
        if (!l.by_val.exists(v)) return 1'b1;
        foreach (l.by_val[v][i]) begin
          int k = l.by_val[v][i];
          if (l.cyc[k] <= e.cyc || (ev_atomic[l.ev[k]] && l.cyc[k] <= e.cyc + AtomicEarly)) begin
            cand[b].push_back(k);
          end
        end
        if (cand[b].size() == 0) return 1'b1;
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (!e.be[b]) continue;
      foreach (cand[b][i]) begin
        int evk = locs[e.addr+b].ev[cand[b][i]];
        bit ok = 1'b1;
        for (int o = 0; o < 4; o++) begin
          bit found = 1'b0;
          if (o == b || !e.be[o] || !covers(evk, e.addr + o)) continue;
          foreach (cand[o][j]) if (locs[e.addr+o].ev[cand[o][j]] == evk) found = 1'b1;
          if (!found) ok = 1'b0;
        end
        if (ok) keep[b].push_back(cand[b][i]);
      end
      if (keep[b].size() == 0 && !decide) return 1'b1;
    end
    for (int b = 0; b < 4; b++) begin
      if (!e.be[b]) continue;
      if (keep[b].size() == 1) node[b] = keep[b][0];
      else if (keep[b].size() == 0 && cand[b].size() == 1) node[b] = cand[b][0];
      else n_unresolved++;
    end
    return 1'b0;
  endfunction

  local function void do_read(int h, ev_t e, int node[4]);
    for (int b = 0; b < 4; b++) begin
      string err;
      if (!e.be[b] || node[b] < 0) continue;
      err = locs[e.addr+b].read(h, node[b]);
      if (err != "") violation(h, e, e.addr + b, err);
      if (locs[e.addr+b].hart[node[b]] == 1 - h) n_remote[h]++;
    end
    n_loads[h]++;
  endfunction

  local function void do_store(int h, ev_t e, int src[4]);
    int ev_id = ev_addr.size();
    ev_addr.push_back(e.addr);
    ev_be.push_back(e.be);
    ev_atomic.push_back(e.kind == EV_AMO || e.kind == EV_SC);
    for (int b = 0; b < 4; b++) begin
      string err;
      int    k;
      if (!e.be[b]) continue;
      err = loc(e.addr + b).store(h, e.wdata[8*b+:8], e.cyc, ev_id, src[b], k);
      if (err != "") violation(h, e, e.addr + b, err);
    end
    n_stores[h]++;
  endfunction

  // Takes the oldest event of hart h: 1 when taken. A read whose value no store processed so
  // far wrote waits, unless decide (then it is a violation).
  local function bit step(int h, bit decide);
    ev_t e = q[h][0];
    int  node        [4];
    int  none        [4] = '{-1, -1, -1, -1};
    if (e.kind != EV_STORE && e.kind != EV_SC) begin
      if (resolve(e, decide, node)) begin
        if (!decide) return 1'b0;
        violation(
            h, e, e.addr, $sformatf(
            "read %h (lanes %b): no store to these bytes retired by then wrote it", e.rdata, e.be));
        void'(q[h].pop_front());
        return 1'b1;
      end
    end
    void'(q[h].pop_front());
    case (e.kind)
      EV_LOAD: do_read(h, e, node);
      EV_LR: begin
        do_read(h, e, node);
        lr_valid[h] = 1'b1;
        lr_addr[h]  = e.addr;
        lr_node[h]  = node;
      end
      EV_AMO: begin
        do_read(h, e, node);
        do_store(h, e, node);
        n_atomic[h]++;
      end
      EV_SC: begin
        if (lr_valid[h] && lr_addr[h] == e.addr) begin
          do_store(h, e, lr_node[h]);
          n_atomic[h]++;
        end else begin
          do_store(h, e, none);
        end
        lr_valid[h] = 1'b0;
      end
      default: do_store(h, e, none);
    endcase
    return 1'b1;
  endfunction

  // Takes every event that can be decided at cycle now. When both queues are stuck, the oldest
  // waiting read that retired DeferCycles or more before now is decided: no store of the other
  // core that retired by then can still come, as that core's queue holds nothing older.
  function void process(longint unsigned now);
    forever begin
      bit progress = 1'b1;
      int oldest = -1;
      while (progress) begin
        progress = 1'b0;
        for (int h = 0; h < 2; h++) begin
          if (q[h].size() != 0 && step(h, 1'b0)) progress = 1'b1;
        end
      end
      for (int h = 0; h < 2; h++) begin
        if (q[h].size() == 0 || now < q[h][0].cyc + DeferCycles) continue;
        if (oldest < 0 || q[h][0].cyc < q[oldest][0].cyc) oldest = h;
      end
      if (oldest < 0) return;
      void'(step(oldest, 1'b1));
    end
  endfunction

  function int unsigned pending();
    return q[0].size() + q[1].size();
  endfunction

  function string summary();
    int unsigned edges = 0;
    foreach (locs[a]) edges += locs[a].n_edges;
    return $sformatf(
        {
          "coherence: %0d bytes; per core 0/1: reads %0d/%0d, bytes read from the other core's ",
          "stores %0d/%0d, stores %0d/%0d, atomic %0d/%0d; order edges %0d, unresolved %0d, ",
          "violations %0d"
        },
        locs.num(),
        n_loads[0],
        n_loads[1],
        n_remote[0],
        n_remote[1],
        n_stores[0],
        n_stores[1],
        n_atomic[0],
        n_atomic[1],
        edges,
        n_unresolved,
        n_viol
    );
  endfunction

endclass : ib_cl_coh_checker
