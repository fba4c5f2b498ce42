// ib_dcache_tb_pkg: classes of the D-cache unit bench (tb_dcache): the reference memory, the
// AXI memory slave, the port agents and checkers of the core side, the AXI protocol checker and
// the state coverage. Configuration: ib_pkg::IbCfgDefault (IB_CFG_CHANNEL selects channel).
package ib_dcache_tb_pkg;
  import ib_pkg::*;
  import ib_dcache_pkg::*;
  import ib_common_tb_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgDefault;
  localparam string Name = "dcache";
  localparam int unsigned BusBytes = Cfg.AxiDataWidth / 8;
  localparam int unsigned Beats = DcLineBytes / BusBytes;
  localparam int unsigned Sets = dc_sets(Cfg);
  localparam int unsigned Ways = Cfg.DcacheWays;
  localparam int unsigned Mshrs = Cfg.DcacheMshrs;
  localparam int unsigned WbN = dc_wb_lines(Cfg);  // write-back lines, one write ID each
  localparam logic [31:0] MemBase = Cfg.AxiMemBase;
  localparam logic [31:0] DevBase = Cfg.AxiDevBase;
  localparam int unsigned RwTags = 6;  // tags of the lines the bench reads and writes
  localparam int unsigned RoTag0 = 8;  // first tag of the read-only lines (bus errors allowed)
  localparam int unsigned RoTags = 3;
  localparam int unsigned DevErrOff = 'h100;  // device offsets from here may answer an error

  // Initial content of the bus memory, the same function in the slave and the reference.
  function automatic byte unsigned mem_init(logic [31:0] a);
    logic [31:0] h;
    h = a * 32'h9e37_79b1;
    return h[31:24] ^ h[15:8];
  endfunction

  // Write ID of write-back line i, and whether an ID is a write-back's.
  function automatic logic [3:0] wb_id(int unsigned i);
    return (i == 0) ? DcWbId : DcWb1Id;
  endfunction

  function automatic bit is_wb_id(logic [3:0] id);
    return (id == DcWbId) || (WbN > 1 && id == DcWb1Id);
  endfunction

  function automatic logic [31:0] line_of(logic [31:0] a);
    return {a[31:DcOffW], {DcOffW{1'b0}}};
  endfunction

  // +dc_trace_line=<hex line address>: print every event of that line (debugging a failure).
  bit trace_on;
  logic [31:0] trace_line;

  function automatic void trace(logic [31:0] a, longint unsigned cycle, string what);
    if (trace_on && line_of(a) == trace_line) $display("[trace %0d] %h %s", cycle, a, what);
  endfunction

  `include "ib_dc_cfg.svh"
  `include "ib_dc_rd_txn.svh"
  `include "ib_dc_ref.svh"
  `include "ib_dc_axi_txn.svh"
  `include "ib_dc_axi_slave.svh"
  `include "ib_dc_axi_checker.svh"
  `include "ib_dc_rd_agent.svh"
  `include "ib_dc_st_agent.svh"
  `include "ib_dc_seq_agent.svh"
  `include "ib_dc_event_checker.svh"
  `include "ib_dc_cov.svh"
  `include "ib_dc_test.svh"

endpackage : ib_dcache_tb_pkg
