// ib_axi_slave_pkg: default AXI4 channel types of the TCM slave port, for the default
// configuration (ib_pkg::IbCfgDefault). An instantiating module declares its own channel types
// with the macros of ib_axi_typedef.svh and passes them as type parameters; these defaults only
// let the modules elaborate alone. Types only: no logic, no latency, no handshakes.
`include "ib_axi_typedef.svh"

package ib_axi_slave_pkg;

  localparam int unsigned DefaultIdW = ib_pkg::IbCfgDefault.AxiIdWidth;
  localparam int unsigned DefaultDataW = ib_pkg::IbCfgDefault.AxiDataWidth;

  `IB_AXI_TYPEDEF_AX(ax_chan_t, DefaultIdW)
  `IB_AXI_TYPEDEF_W(w_chan_t, DefaultDataW)
  `IB_AXI_TYPEDEF_B(b_chan_t, DefaultIdW)
  `IB_AXI_TYPEDEF_R(r_chan_t, DefaultIdW, DefaultDataW)

endpackage : ib_axi_slave_pkg
