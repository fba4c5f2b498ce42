// ib_icache_prefetch: next-line prefetch candidate of the I-cache.
// Trigger (trig_i, from the lookup stage L): a demand miss on line X, or L served by a fill
// buffer of line X; a new candidate X + 1 is taken when X differs from the last trigger line
// and X + 1 lies in AXI memory with the cache enabled. The candidate asks for a tag read of its
// set (probe_req_o until probe_gnt_i); in the next cycle (check_o) it takes a fill buffer
// (create_o) when the line is in no way (hit_i) and no live buffer (lfb_match_i), two buffers
// are usable (free_two_i, one stays for a demand miss) and L does not take one in the same
// cycle (l_create_i) and the PMP lets the candidate's privilege execute its first granule
// (checked on the registered candidate, result registered); otherwise it is dropped. A flush or
// maintenance drops the candidate.
// Outputs from registers except create_o (combinational from the probe's tag compare).
module ib_icache_prefetch
  import ib_pkg::*;
  import ib_icache_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Trigger from the lookup stage
    input logic trig_i,  // L missed or is served by a fill buffer
    input logic [IcLineAddrW-1:0] l_line_i,  // its line
    input logic l_user_i,  // its privilege (U-mode)
    input logic ic_en_i,  // cache enabled
    input logic drop_i,  // flush, maintenance pulse or walk
    input logic maint_i,  // maintenance pulse or walk (forget history)
    // Probe of the candidate's set
    output logic probe_req_o,  // tag read of line_o's set wanted
    input logic probe_gnt_i,  // the read is made in this cycle
    output logic check_o,  // the probe's tags are on the RAM outputs
    input logic hit_i,  // the candidate is in a way
    input logic lfb_match_i,  // the candidate is in a live fill buffer
    input logic free_two_i,  // two fill buffers usable
    input logic l_create_i,  // L takes a fill buffer in this cycle
    input ib_pmp_entry_t [PmpW-1:0] pmp_entry_i,  // decoded PMP entries
    // Candidate and buffer creation
    output logic [IcLineAddrW-1:0] line_o,  // candidate line
    output logic user_o,  // its privilege
    output logic create_o  // take a fill buffer for it
);

  typedef enum logic [1:0] {
    PF_IDLE  = 2'd0,
    PF_PROBE = 2'd1,  // candidate waits for its tag read
    PF_CHECK = 2'd2   // tags of the candidate on the RAM outputs
  } pf_state_e;

  pf_state_e                   pf_q;
  logic                        last_valid_q;
  logic      [IcLineAddrW-1:0] last_q;  // line of the last trigger
  logic      [IcLineAddrW-1:0] line_q;
  logic                        user_q;
  logic      [IcLineAddrW-1:0] cand;
  logic                        take;  // a new candidate

  assign cand = l_line_i + IcLineAddrW'(1);
  assign take = trig_i && !drop_i && ic_en_i && (!last_valid_q || (last_q != l_line_i)) &&
                ib_in_pow2(
      {cand, 5'd0}, Cfg.AxiMemBase, IbAxiMemSizeLog2
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_q         <= PF_IDLE;
      last_valid_q <= 1'b0;
    end else if (drop_i) begin
      pf_q         <= PF_IDLE;
      last_valid_q <= last_valid_q && !maint_i;
    end else if (take) begin
      pf_q         <= PF_PROBE;
      last_valid_q <= 1'b1;
    end else if (probe_gnt_i) begin
      pf_q <= PF_CHECK;
    end else if (pf_q == PF_CHECK) begin
      pf_q <= PF_IDLE;
    end
  end

  // Datapath: the candidate at its trigger.
  always_ff @(posedge clk_i) begin
    if (take) begin
      line_q <= cand;
      user_q <= l_user_i;
      last_q <= l_line_i;
    end
  end

  // PMP check of the candidate's first granule (the line is read as a whole). line_q is loaded
  // at the take, the probe's check comes two cycles later at the earliest: the registered result
  // belongs to the candidate by then.
  logic [PmpW-1:0] pmp_match;
  logic            pmp_allow;
  logic            pmp_allow_q;

  ib_pmp_match #(
      .Cfg(Cfg)
  ) u_pmp_match (
      .entry_i(pmp_entry_i),
      .addr_i ({line_q, 5'd0}),
      .match_o(pmp_match)
  );

  ib_pmp_perm #(
      .Cfg(Cfg)
  ) u_pmp_perm (
      .entry_i(pmp_entry_i),
      .match_i(pmp_match),
      .priv_i (user_q ? ib_isa_pkg::PRIV_U : ib_isa_pkg::PRIV_M),
      .acc_i  (PMP_ACC_X),
      .allow_o(pmp_allow)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pmp_allow_q <= 1'b0;
    end else begin
      pmp_allow_q <= pmp_allow;
    end
  end

  assign probe_req_o = (pf_q == PF_PROBE) && !drop_i;
  assign check_o = (pf_q == PF_CHECK);
  assign create_o    = check_o && !hit_i && !lfb_match_i && free_two_i && !l_create_i &&
                       !drop_i && ic_en_i && pmp_allow_q;
  assign line_o = line_q;
  assign user_o = user_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_gnt_i |-> probe_req_o)
  else $error("ib_icache_prefetch: probe granted without a request");
  a_create_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) create_o |-> free_two_i)
  else $error("ib_icache_prefetch: buffer taken without two usable");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {trig_i, drop_i, probe_gnt_i}
  ))
  else $error("ib_icache_prefetch: control unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_icache_prefetch
