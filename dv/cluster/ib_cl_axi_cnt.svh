// ib_cl_axi_cnt: the cluster bench's own counts of the events that the cluster counters count,
// sampled once per cycle at the falling edge: AR and AW handshakes of the L2's AXI master (all,
// line reads of IDs 0 to 7, line writes of IDs 8 to 11, NoSnoop accesses of IDs 12 and 13) and
// the L2's snoop handshakes to either core. Each count is kept cumulative per cycle, so that a
// counter read can be compared with the events between two points of time. It also checks the
// memory attribute of every transaction against the program's non-cacheable block (symbols
// cl_nc_base and cl_nc_size, when the program has them): no line read or line write of the
// block, and a NoSnoop access of ID 12 + c never in the part of the block private to the other
// core (the block's first half is core 0's, the second half's first quarter core 1's).
class ib_cl_axi_cnt;

  typedef enum int {
    E_AR,
    E_AR_LINE,
    E_AR_NS,
    E_AW,
    E_AW_WB,
    E_AW_NS,
    E_SNP,
    E_NUM
  } ev_e;

  ib_axi_pkg::ib_axi_vif vif;
  virtual ib_cl_if cvif;
  longint unsigned cyc0;  // cycle of entry 0
  bit started;
  int unsigned cum[E_NUM][$];
  int unsigned tot[E_NUM];
  bit [31:0] nc_base;
  bit [31:0] nc_size;  // 0: no block
  int unsigned n_ns_id[2];  // NoSnoop transactions per ID 12, 13
  bit failed;
  string fail_msg;

  function new(ib_axi_pkg::ib_axi_vif vif, virtual ib_cl_if cvif);
    this.vif  = vif;
    this.cvif = cvif;
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = msg;
    $display("[cl] cycle %0d FAIL: %s", cvif.cycle, msg);
  endfunction

  local function bit in_nc(bit [31:0] a);
    return nc_size != 0 && a >= nc_base && a < nc_base + nc_size;
  endfunction

  // The part of the non-cacheable block private to core c.
  local function bit in_private(int c, bit [31:0] a);
    if (!in_nc(a)) return 1'b0;
    if (c == 0) return a < nc_base + nc_size / 2;
    return a >= nc_base + nc_size / 2 && a < nc_base + nc_size / 2 + nc_size / 4;
  endfunction

  local function void check_attr(string ch, bit [3:0] id, bit [31:0] a);
    if (id < 12 && in_nc(a)) begin
      fail($sformatf(
           "AXI %s ID %0d (a line transfer) of address %h in the non-cacheable block", ch, id, a));
    end
    if (id == 12 || id == 13) begin
      n_ns_id[id-12]++;
      if (in_private(13 - id, a)) begin
        fail($sformatf(
             "AXI %s ID %0d (core %0d's NoSnoop) of address %h, core %0d's private part",
             ch,
             id,
             id - 12,
             a,
             13 - id
             ));
      end
    end
  endfunction

  // One cycle (called at the falling edge; a valid and ready seen now are the handshake of the
  // next rising edge).
  function void sample ();
    bit hs[E_NUM];
    if (!started) begin
      started = 1'b1;
      cyc0    = cvif.cycle;
    end
    foreach (hs[e]) hs[e] = 1'b0;
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      hs[E_AR]      = 1'b1;
      hs[E_AR_LINE] = vif.arid < 8;
      hs[E_AR_NS]   = vif.arid == 12 || vif.arid == 13;
      check_attr("AR", vif.arid, vif.araddr);
    end
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      hs[E_AW]    = 1'b1;
      hs[E_AW_WB] = vif.awid >= 8 && vif.awid < 12;
      hs[E_AW_NS] = vif.awid == 12 || vif.awid == 13;
      check_attr("AW", vif.awid, vif.awaddr);
    end
    for (int e = 0; e < E_NUM; e++) begin
      if (e == E_SNP) tot[e] += (cvif.snp_hs[0] === 1'b1) + (cvif.snp_hs[1] === 1'b1);
      else tot[e] += hs[e];
      cum[e].push_back(tot[e]);
    end
  endfunction

  // Events of kind e up to and including cycle c.
  function int unsigned at(ev_e e, longint c);
    longint base = longint'(cyc0);
    int     idx;
    if (!started || c < base) return 0;
    idx = int'(c - base);
    if (idx >= cum[e].size()) return tot[e];
    return cum[e][idx];
  endfunction

endclass : ib_cl_axi_cnt
