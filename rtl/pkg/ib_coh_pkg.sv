// ib_coh_pkg: encodings of the coherent L1-to-L2 interface (doc/coherence.rst).
// The interface has five channels, each valid/ready: request and request data (L1 to L2),
// response (L2 to L1), snoop (L2 to L1), snoop response (L1 to L2) and completion acknowledge
// (L1 to L2). Their payload structs depend on the data and ID widths and are declared by the
// macros of ib_coh_typedef.svh in the module that instantiates the units (as the AXI channels).
// Constants and types only: no logic, no latency, no handshakes.
package ib_coh_pkg;

  // Request operations.
  typedef enum logic [3:0] {
    COH_READ_SHARED         = 4'd0,  // load miss: line granted Shared or Exclusive
    COH_READ_UNIQUE         = 4'd1,  // store or AMO miss: line granted Exclusive
    COH_CLEAN_UNIQUE        = 4'd2,  // store to a Shared line: upgrade, data only when lost
    COH_WRITE_BACK          = 4'd3,  // dirty victim or clean operation: line data follow
    COH_EVICT               = 4'd4,  // clean victim leaves the cache: no data
    COH_READ_ONCE           = 4'd5,  // instruction fill: a snapshot, not tracked
    COH_READ_NO_SNOOP       = 4'd6,  // uncached or device read: passed to the AXI master
    COH_WRITE_NO_SNOOP      = 4'd7,  // uncached or device write: data follow
    COH_READ_NO_SNOOP_EXCL  = 4'd8,  // LR.W / AMO read to non-cacheable memory (ARLOCK)
    COH_WRITE_NO_SNOOP_EXCL = 4'd9   // SC.W / AMO write to non-cacheable memory (AWLOCK)
  } coh_req_op_e;

  // Snoop operations (L2 to L1). Both return the line's data when the L1 holds it dirty.
  typedef enum logic [0:0] {
    COH_SNP_TO_SHARED  = 1'b0,  // keep a Shared copy (a Modified line becomes Shared, clean)
    COH_SNP_TO_INVALID = 1'b1   // give the line up
  } coh_snp_op_e;

  // Response kinds (L2 to L1).
  typedef enum logic [0:0] {
    COH_RSP_DATA = 1'b0,  // a data beat of a read (beats of one transaction in wrap order)
    COH_RSP_COMP = 1'b1   // completion without data (write, Evict, CleanUnique granted)
  } coh_rsp_kind_e;

  // Response status: AXI RRESP/BRESP encodings, so the bridges pass them through.
  typedef enum logic [1:0] {
    COH_OKAY   = 2'b00,
    COH_EXOKAY = 2'b01,
    COH_SLVERR = 2'b10,
    COH_DECERR = 2'b11
  } coh_resp_e;

  // Line state granted with a read or an upgrade (MESI: valid, unique, dirty).
  typedef enum logic [1:0] {
    COH_GRANT_SHARED    = 2'b00,  // Shared, clean
    COH_GRANT_EXCLUSIVE = 2'b01,  // unique, clean
    COH_GRANT_MODIFIED  = 2'b11   // unique, dirty (the L2 passed the dirty responsibility)
  } coh_grant_e;

  // Line states of an L1 D-cache (kept as valid, unique and dirty flops per line).
  typedef enum logic [1:0] {
    COH_I = 2'b00,
    COH_S = 2'b01,
    COH_E = 2'b10,
    COH_M = 2'b11
  } coh_state_e;

  // Fixed geometry: 32-byte lines in both caches and the L2.
  localparam int unsigned CohLineBytes = 32;
  localparam int unsigned CohOffW = 5;

  // AxCACHE values carried by ReadNoSnoop and WriteNoSnoop (the AXI4 memory types).
  localparam logic [3:0] CohCacheNormalNc = 4'b0011;  // normal non-cacheable bufferable
  localparam logic [3:0] CohCacheDevice = 4'b0000;  // device non-bufferable

  // Request operations that carry data beats on the request-data channel.
  function automatic logic coh_req_has_data(coh_req_op_e op);
    return op inside {COH_WRITE_BACK, COH_WRITE_NO_SNOOP, COH_WRITE_NO_SNOOP_EXCL};
  endfunction

  // Request operations answered by data beats (CleanUnique may be answered by data too: when a
  // snoop took the line while the upgrade waited, the L2 serves it as a ReadUnique).
  function automatic logic coh_req_reads(coh_req_op_e op);
    return op inside {COH_READ_SHARED, COH_READ_UNIQUE, COH_READ_ONCE, COH_READ_NO_SNOOP,
                      COH_READ_NO_SNOOP_EXCL};
  endfunction

  // Request operations whose fill is acknowledged on the completion-acknowledge channel.
  function automatic logic coh_req_acked(coh_req_op_e op);
    return op inside {COH_READ_SHARED, COH_READ_UNIQUE, COH_CLEAN_UNIQUE};
  endfunction

endpackage
