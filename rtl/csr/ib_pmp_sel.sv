// ib_pmp_sel: PMP decision from a match vector and the per-entry grants of ib_pmp_grant.
// Function: the lowest-numbered matching entry decides with its grant; with no match, the
//   no-match answer; a bypassed access (no permission needed) is always allowed. Its inputs may
//   come from the same stage (ib_pmp_perm) or from registers loaded a stage earlier (the LSU's
//   ME check, whose grants are registered in EX).
// Latency: combinational. Handshakes: none.
module ib_pmp_sel
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned NumPmp = Cfg.PmpRegions,
    localparam int unsigned PmpW   = (NumPmp > 0) ? NumPmp : 1
) (
    input  logic [PmpW-1:0] match_i,       // from ib_pmp_match
    input  logic [PmpW-1:0] grant_i,       // from ib_pmp_grant
    input  logic            nomatch_ok_i,  // from ib_pmp_grant
    input  logic            bypass_i,      // from ib_pmp_grant
    output logic            allow_o
);

  logic hit;  // some entry matches
  logic sel_grant;  // grant of the lowest-numbered matching entry

  // Priority pick from the highest index down, so the lowest matching index is left.
  always_comb begin
    hit       = 1'b0;
    sel_grant = 1'b0;
    for (int i = int'(NumPmp) - 1; i >= 0; i--) begin
      if (match_i[i]) begin
        hit       = 1'b1;
        sel_grant = grant_i[i];
      end
    end
  end

  always_comb begin
    if (bypass_i) begin
      allow_o = 1'b1;
    end else if (!hit) begin
      allow_o = nomatch_ok_i;
    end else begin
      allow_o = sel_grant;
    end
  end

endmodule : ib_pmp_sel
