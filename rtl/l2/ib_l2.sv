// ib_l2: shared, inclusive, coherent L2 of the two-core cluster (doc/l2.rst).
// Function: serves both cores' coherent L1 ports (doc/coherence.rst) from two banks by line
//   address bit 5, each a pipeline of tag and directory lookup and data access; a directory
//   entry per line sends snoops only to holders; per-bank transaction tables serialize each
//   line; MSHRs read missing lines over the AXI4 master, a write-back buffer writes dirty
//   victims; ReadNoSnoop and WriteNoSnoop pass to the AXI master in each core's order.
// Latency: see doc/l2.rst (an L1 miss hitting in the L2: critical word within 14 cycles of the
//   L1's miss at the cluster).
// Handshakes: every coherent channel and every AXI channel valid/ready, payload held until
//   ready; rsp_ready_i and the L2's ack_ready_o are high in every cycle (coherence rule 4).
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_l2
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg         = IbCfgDefault,
    // Source codes of the error events (the cluster fault collector's sources for the L2)
    parameter  ib_err_src_e ErrSrcArray = ESRC_DCACHE,
    parameter  ib_err_src_e ErrSrcAxi   = ESRC_AXI_D,
    // Coherent channel payloads (ib_coh_typedef.svh): requester IDs L2ReqIdW, snoop IDs
    // L2SnpIdW, data Cfg.AxiDataWidth
    parameter  type         coh_req_t   = `IB_COH_REQ_T(L2ReqIdW),
    parameter  type         coh_wdat_t  = `IB_COH_WDAT_T(Cfg.AxiDataWidth),
    parameter  type         coh_rsp_t   = `IB_COH_RSP_T(L2ReqIdW, Cfg.AxiDataWidth),
    parameter  type         coh_snp_t   = `IB_COH_SNP_T(L2SnpIdW),
    parameter  type         coh_srsp_t  = `IB_COH_SRSP_T(L2SnpIdW, Cfg.AxiDataWidth),
    parameter  type         coh_ack_t   = `IB_COH_ACK_T(L2ReqIdW),
    // AXI4 master channels (ib_axi_typedef.svh): IDs L2AxiIdW, data Cfg.AxiDataWidth
    parameter  type         aw_chan_t   = `IB_AXI_AX_T(L2AxiIdW),
    parameter  type         w_chan_t    = `IB_AXI_W_T(Cfg.AxiDataWidth),
    parameter  type         b_chan_t    = `IB_AXI_B_T(L2AxiIdW),
    parameter  type         ar_chan_t   = `IB_AXI_AX_T(L2AxiIdW),
    parameter  type         r_chan_t    = `IB_AXI_R_T(L2AxiIdW, Cfg.AxiDataWidth),
    localparam int unsigned NC          = L2Cores
) (
    // Clock and reset
    input  logic                           clk_i,            // core clock
    input  logic                           rst_ni,           // asynchronous reset, active low
    // Coherent L1 ports, index c = core c: request (L1 to L2)
    input  logic           [       NC-1:0] req_valid_i,
    input  coh_req_t       [       NC-1:0] req_i,
    output logic           [       NC-1:0] req_ready_o,
    // ... request data (L1 to L2): WriteBack and WriteNoSnoop beats in request order
    input  logic           [       NC-1:0] wdat_valid_i,
    input  coh_wdat_t      [       NC-1:0] wdat_i,
    output logic           [       NC-1:0] wdat_ready_o,
    // ... response (L2 to L1): data beats and completions; the L1 is always ready
    output logic           [       NC-1:0] rsp_valid_o,
    output coh_rsp_t       [       NC-1:0] rsp_o,
    input  logic           [       NC-1:0] rsp_ready_i,
    // ... snoop (L2 to L1)
    output logic           [       NC-1:0] snp_valid_o,
    output coh_snp_t       [       NC-1:0] snp_o,
    input  logic           [       NC-1:0] snp_ready_i,
    // ... snoop response (L1 to L2): never waits for the request channels
    input  logic           [       NC-1:0] srsp_valid_i,
    input  coh_srsp_t      [       NC-1:0] srsp_i,
    output logic           [       NC-1:0] srsp_ready_o,
    // ... completion acknowledge (L1 to L2): the L2 is always ready
    input  logic           [       NC-1:0] ack_valid_i,
    input  coh_ack_t       [       NC-1:0] ack_i,
    output logic           [       NC-1:0] ack_ready_o,
    // AXI4 master (8-bit IDs, see ib_l2_pkg)
    output logic                           aw_valid_o,
    output aw_chan_t                       aw_o,
    input  logic                           aw_ready_i,
    output logic                           w_valid_o,
    output w_chan_t                        w_o,
    input  logic                           w_ready_i,
    input  logic                           b_valid_i,
    input  b_chan_t                        b_i,
    output logic                           b_ready_o,
    output logic                           ar_valid_o,
    output ar_chan_t                       ar_o,
    input  logic                           ar_ready_i,
    input  logic                           r_valid_i,
    input  r_chan_t                        r_i,
    output logic                           r_ready_o,
    // Control (cluster register block)
    input  logic                           ctl_en_i,         // L2 enabled (doc/l2.rst)
    input  logic                           ctl_op_valid_i,   // start a maintenance operation
    output logic                           ctl_op_ready_o,   // operation taken (not busy)
    input  l2_op_e                         ctl_op_i,         // invalidate, clean or flush
    input  logic                           ctl_op_all_i,     // every line (else ctl_op_addr_i)
    input  logic           [         31:0] ctl_op_addr_i,    // byte address of the line
    output logic                           ctl_busy_o,       // an operation is running
    // Timeouts of the AXI master (per ID, the fault collector's rules)
    input  logic           [         31:0] timeout_limit_i,  // cycles without progress; 0 off
    // Error injection (cluster register block)
    input  l2_inject_t                     inj_i,
    output l2_inject_ack_t                 inj_ack_o,
    // Error events toward the cluster fault collector, one port per detector (ib_l2_pkg)
    output logic           [L2ErrDets-1:0] err_valid_o,
    output ib_err_event_t  [L2ErrDets-1:0] err_o,
    // Event-counter pulses
    output l2_perf_t                       perf_o
);

  // The body is being written: this revision fixes the port list only.

endmodule : ib_l2
