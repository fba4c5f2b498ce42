// ib_l2_tb_pkg: classes of the L2 unit bench (tb_l2): the reference of every line's newest data,
// the L1 agents with their reference caches, the AXI memory slave and the test that runs the
// phases. Written from the L2 chapter, the coherent L1 interface chapter and the architecture's
// two-core cluster section. Configuration: ib_pkg::IbCfgDefault (IB_CFG_CHANNEL selects channel).
package ib_l2_tb_pkg;
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgDefault;
  localparam int unsigned BusBytes = Cfg.AxiDataWidth / 8;
  localparam int unsigned Beats = L2LineBytes / BusBytes;
  localparam int unsigned SizeBus = (BusBytes == 8) ? 3 : 2;
  localparam int unsigned Ways = Cfg.L2Ways;
  localparam int unsigned Sets = l2_sets(Cfg);  // per bank
  // Lines of one set of one bank are this far apart (bank bit 5, set bits above it).
  localparam int unsigned SetStride = L2LineBytes * L2Banks * Sets;
  // Requester IDs of an agent: D-cache MSHRs, write-back / evict slots, uncached read and write,
  // I-cache fills (bit 4 set: the I-cache of the core).
  localparam int unsigned IdMshr0 = 0;
  localparam int unsigned IdMshrs = 4;
  localparam int unsigned IdWb0 = 4;
  localparam int unsigned IdWbs = 2;
  localparam int unsigned IdNsRd = 6;
  localparam int unsigned IdNsWr = 7;
  localparam int unsigned IdRo0 = 16;
  localparam int unsigned IdRos = 2;
  // Uncached region of core c: NsBase + c * NsSpan, NsWords words (never a coherent line).
  localparam logic [31:0] NsBase = 32'h4000_0000;
  localparam int unsigned NsSpan = 'h1000;
  localparam int unsigned NsWords = 64;

  // Initial content of the memory, the same function in the slave and the reference.
  function automatic byte unsigned mem_init(logic [31:0] a);
    logic [31:0] h;
    h = (a ^ 32'h5a5a_1234) * 32'h9e37_79b1;
    return h[31:24] ^ h[15:8];
  endfunction

  function automatic logic [L2LineW-1:0] line_init(int unsigned ln);
    logic [L2LineW-1:0] d;
    for (int b = 0; b < L2LineBytes; b++) d[b*8+:8] = mem_init({ln[26:0], 5'(b)});
    return d;
  endfunction

  // Byte offset in the line of beat k of a burst starting at offset off (wrap order).
  function automatic int unsigned beat_off(int unsigned off, int unsigned k);
    return (((off / BusBytes) + k) % Beats) * BusBytes;
  endfunction

  // The bus beat of a line holding the bytes from offset off (BusBytes of them, low lanes).
  function automatic logic [63:0] line_beat(logic [L2LineW-1:0] d, int unsigned off);
    logic [63:0] v = '0;
    for (int unsigned b = 0; b < BusBytes; b++) v[b*8+:8] = d[(off+b)*8+:8];
    return v;
  endfunction

  `include "ib_l2_line.svh"
  `include "ib_l2_ref.svh"
  `include "ib_l2_txn.svh"
  `include "ib_l2_snp_ans.svh"
  `include "ib_l2_agent.svh"
  `include "ib_l2_axi_burst.svh"
  `include "ib_l2_axi_mem.svh"
  `include "ib_l2_flush_dir.svh"
  `include "ib_l2_excl_dir.svh"
  `include "ib_l2_waysel_chk.svh"
  `include "ib_l2_test.svh"
endpackage
