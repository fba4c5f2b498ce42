// ib_coh_typedef.svh: payload structs of the coherent L1-to-L2 interface of a given ID and data
// width (doc/coherence.rst). The units take them as type parameters; the instantiating module
// declares them with these macros, as it declares the AXI channels with ib_axi_typedef.svh.
// Encodings (operations, snoops, responses, grants) come from ib_coh_pkg.
`ifndef IB_COH_TYPEDEF_SVH
`define IB_COH_TYPEDEF_SVH

// Request (L1 to L2). id names the requester's transaction (an MSHR, the write-back buffer, the
// uncached path); one transaction per id is outstanding.
`define IB_COH_TYPEDEF_REQ(name, id_w) \
  typedef struct packed { \
    ib_coh_pkg::coh_req_op_e op; \
    logic [(id_w)-1:0]       id; \
    logic [31:0]             addr; \
    logic [7:0]              len; \
    logic [2:0]              size; \
    logic                    wrap; \
    logic [3:0]              cache; \
    logic                    user; \
  } name;

// Request data (L1 to L2): the beats of WriteBack and WriteNoSnoop, in request order.
`define IB_COH_TYPEDEF_WDAT(name, data_w) \
  typedef struct packed { \
    logic [(data_w)-1:0]   data; \
    logic [(data_w)/8-1:0] strb; \
    logic                  last; \
  } name;

// Response (L2 to L1): data beats of a read, or one completion. Never back-pressured by the L1.
`define IB_COH_TYPEDEF_RSP(name, id_w, data_w) \
  typedef struct packed { \
    ib_coh_pkg::coh_rsp_kind_e kind; \
    logic [(id_w)-1:0]         id; \
    logic [(data_w)-1:0]       data; \
    logic                      last; \
    ib_coh_pkg::coh_resp_e     resp; \
    ib_coh_pkg::coh_grant_e    grant; \
  } name;

// Snoop (L2 to L1): a line address and the state the L1 keeps.
`define IB_COH_TYPEDEF_SNP(name, sid_w) \
  typedef struct packed { \
    ib_coh_pkg::coh_snp_op_e op; \
    logic [(sid_w)-1:0]      id; \
    logic [31:5]             line; \
  } name;

// Snoop response (L1 to L2): one beat when the line was not dirty, else the line's beats in
// ascending order with data set. was_present tells the L2 whether the L1 held the line.
`define IB_COH_TYPEDEF_SRSP(name, sid_w, data_w) \
  typedef struct packed { \
    logic [(sid_w)-1:0]  id; \
    logic                was_present; \
    logic                data_valid; \
    logic [(data_w)-1:0] data; \
    logic                last; \
  } name;

// Completion acknowledge (L1 to L2): the fill of transaction id is installed.
`define IB_COH_TYPEDEF_ACK(name, id_w) \
  typedef struct packed { \
    logic [(id_w)-1:0] id; \
  } name;

// Channel structs without a name, of the same layout as the typedefs above: the defaults of the
// type parameters of a unit, so that it elaborates as a top of its own (as IB_AXI_AX_T).
`define IB_COH_REQ_T(id_w) \
  struct packed { \
    ib_coh_pkg::coh_req_op_e op; \
    logic [(id_w)-1:0]       id; \
    logic [31:0]             addr; \
    logic [7:0]              len; \
    logic [2:0]              size; \
    logic                    wrap; \
    logic [3:0]              cache; \
    logic                    user; \
  }

`define IB_COH_WDAT_T(data_w) \
  struct packed { \
    logic [(data_w)-1:0]   data; \
    logic [(data_w)/8-1:0] strb; \
    logic                  last; \
  }

`define IB_COH_RSP_T(id_w, data_w) \
  struct packed { \
    ib_coh_pkg::coh_rsp_kind_e kind; \
    logic [(id_w)-1:0]         id; \
    logic [(data_w)-1:0]       data; \
    logic                      last; \
    ib_coh_pkg::coh_resp_e     resp; \
    ib_coh_pkg::coh_grant_e    grant; \
  }

`define IB_COH_SNP_T(sid_w) \
  struct packed { \
    ib_coh_pkg::coh_snp_op_e op; \
    logic [(sid_w)-1:0]      id; \
    logic [31:5]             line; \
  }

`define IB_COH_SRSP_T(sid_w, data_w) \
  struct packed { \
    logic [(sid_w)-1:0]  id; \
    logic                was_present; \
    logic                data_valid; \
    logic [(data_w)-1:0] data; \
    logic                last; \
  }

`define IB_COH_ACK_T(id_w) \
  struct packed { \
    logic [(id_w)-1:0] id; \
  }

`endif
