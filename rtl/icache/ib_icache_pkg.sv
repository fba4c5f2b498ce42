// ib_icache_pkg: sizes derived from the configuration and the structs passed between the
// modules of the I-cache (ib_icache and its submodules) and the AXI4 instruction master
// (ib_axi_imaster). Payload structs are sized for the largest shipped configuration (64-bit AXI
// data, four ways); smaller configurations leave the upper bits zero.
// Constants, types and pure functions only: no logic, no latency.
package ib_icache_pkg;

  import ib_pkg::*;

  localparam int unsigned IcLineBytes = 32;
  localparam int unsigned IcLineW = 8 * IcLineBytes;  // line data bits
  localparam int unsigned IcWords = IcLineBytes / 4;  // 32-bit words per line (one parity each)
  localparam int unsigned IcBlocks = IcLineBytes / 8;  // 64-bit fetch blocks per line
  localparam int unsigned IcDataEntW = IcLineW + IcWords;  // data RAM entry: line and parity
  localparam int unsigned IcMaxWays = 4;
  localparam int unsigned IcWayW = 2;  // way index (up to four ways)
  localparam int unsigned IcLineAddrW = 32 - $clog2(IcLineBytes);  // line address, addr[31:5]
  localparam int unsigned IcBlkAddrW = 29;  // fetch block address, addr[31:3]
  localparam int unsigned IcAxiIdW = 4;  // AXI ID width of the instruction master
  localparam int unsigned IcMaxBeatW = 64;  // widest AXI beat

  // AXI4 ARCACHE encodings used for fetch
  localparam logic [3:0] IcArCacheWb = 4'b1111;  // write-back, read and write allocate
  localparam logic [3:0] IcArCacheNc = 4'b0011;  // normal non-cacheable bufferable
  localparam logic [3:0] IcArCacheDev = 4'b0000;  // device non-bufferable

  // Derived sizes, from Cfg.IcacheBytes, Cfg.IcacheWays and Cfg.AxiDataWidth.
  function automatic int unsigned ic_sets(int unsigned bytes, int unsigned ways);
    return bytes / (ways * IcLineBytes);
  endfunction

  function automatic int unsigned ic_index_w(int unsigned bytes, int unsigned ways);
    return $clog2(ic_sets(bytes, ways));
  endfunction

  function automatic int unsigned ic_tag_w(int unsigned bytes, int unsigned ways);
    return IcLineAddrW - ic_index_w(bytes, ways);
  endfunction

  function automatic int unsigned ic_beats(int unsigned axi_dw);  // beats per line
    return IcLineW / axi_dw;
  endfunction

  // Kind of a request held by the I-cache, decided at its grant from the region and ic_en.
  typedef enum logic [1:0] {
    IC_REQ_CACHED  = 2'd0,  // AXI memory, cache enabled: lookup, fill on a miss
    IC_REQ_UNC_MEM = 2'd1,  // AXI memory, cache disabled: uncached single transfers
    IC_REQ_UNC_DEV = 2'd2,  // AXI device region: uncached single transfers
    IC_REQ_ERR     = 2'd3   // no fetchable region behind the I-cache: error, no bus cycle
  } ic_req_kind_e;

  // Kind of a line fill buffer's transaction.
  typedef enum logic [1:0] {
    IC_FILL_DEMAND   = 2'd0,  // line fill for a miss, WRAP from the critical block
    IC_FILL_PREFETCH = 2'd1,  // next-line prefetch, WRAP from the line start
    IC_FILL_UNCACHED = 2'd2   // one fetch block in single transfers, never allocated
  } ic_fill_kind_e;

  typedef enum logic [1:0] {
    IC_LFB_FREE  = 2'd0,
    IC_LFB_ISSUE = 2'd1,  // read request waiting for the master's AR FIFO
    IC_LFB_WAIT  = 2'd2,  // read issued, beats arriving
    IC_LFB_DONE  = 2'd3   // every beat arrived (or expired): allocate or release
  } ic_lfb_state_e;

  // Read request of a fill buffer to the instruction master.
  typedef struct packed {
    logic [IcAxiIdW-1:0] id;
    logic [31:0]         addr;
    logic [7:0]          len;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic                user;   // U-mode fetch (ARPROT[0] clear)
  } ic_fill_req_t;

  // R beat passed by the master to the fill buffers (registered).
  typedef struct packed {
    logic [IcAxiIdW-1:0]   id;
    logic [IcMaxBeatW-1:0] data;  // Cfg.AxiDataWidth low bits used
    logic                  err;   // SLVERR or DECERR
    logic                  last;
  } ic_fill_beat_t;

  // Pseudo-LRU bits of one set (ways - 1 used).
  typedef logic [IcMaxWays-2:0] ic_plru_t;

endpackage : ib_icache_pkg
