// ib_axi_typedef.svh: AXI4 channel structs of a given ID and data width.
// The AXI channel payloads depend on the configuration's data width, so the units that use them
// take them as type parameters and the instantiating module declares them with these macros.
// Signals follow the AXI4 specification names (region and user signals are not used).
`ifndef IB_AXI_TYPEDEF_SVH
`define IB_AXI_TYPEDEF_SVH

// Channel structs without a name: the default of a type parameter, so that a unit using them
// elaborates alone (a layout unit); the typedef macros below name the same structs.
// Address channel (AW and AR share the layout).
`define IB_AXI_AX_T(id_w) \
  struct packed { \
    logic [(id_w)-1:0] id; \
    logic [31:0]       addr; \
    logic [7:0]        len; \
    logic [2:0]        size; \
    logic [1:0]        burst; \
    logic              lock; \
    logic [3:0]        cache; \
    logic [2:0]        prot; \
    logic [3:0]        qos; \
  }

`define IB_AXI_W_T(data_w) \
  struct packed { \
    logic [(data_w)-1:0]   data; \
    logic [(data_w)/8-1:0] strb; \
    logic                  last; \
  }

`define IB_AXI_B_T(id_w) \
  struct packed { \
    logic [(id_w)-1:0] id; \
    logic [1:0]        resp; \
  }

`define IB_AXI_R_T(id_w, data_w) \
  struct packed { \
    logic [(id_w)-1:0]   id; \
    logic [(data_w)-1:0] data; \
    logic [1:0]          resp; \
    logic                last; \
  }

`define IB_AXI_TYPEDEF_AX(name, id_w) typedef `IB_AXI_AX_T(id_w) name;
`define IB_AXI_TYPEDEF_W(name, data_w) typedef `IB_AXI_W_T(data_w) name;
`define IB_AXI_TYPEDEF_B(name, id_w) typedef `IB_AXI_B_T(id_w) name;
`define IB_AXI_TYPEDEF_R(name, id_w, data_w) typedef `IB_AXI_R_T(id_w, data_w) name;

`endif
