// ib_pmp_perm: PMP permission check from a match vector.
// Function: the lowest-numbered matching entry decides: M-mode with L = 0 is allowed, otherwise
//   the entry's R/W/X for the access; no match: M-mode allowed, U-mode denied. Accesses that
//   need no permission (PMP_ACC_NONE) are always allowed.
// Latency: combinational. Handshakes: none.
module ib_pmp_perm
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned NumPmp = Cfg.PmpRegions,
    localparam int unsigned PmpW   = (NumPmp > 0) ? NumPmp : 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The address fields of the entries are used by ib_pmp_match only.
    input  ib_pmp_entry_t [PmpW-1:0] entry_i,  // decoded entries (L, R, W, X)
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [PmpW-1:0] match_i,  // from ib_pmp_match
    input  ib_priv_e                 priv_i,   // effective privilege
    input  ib_pmp_acc_e              acc_i,    // permission needed
    output logic                     allow_o
);

  if (NumPmp > PmpMaxEntries) begin : g_chk_pmp
    $error("ib_pmp_perm: PmpRegions must be 0..%0d", PmpMaxEntries);
  end

  logic hit;  // some entry matches
  logic sel_l;  // L, R, W, X of the lowest-numbered matching entry
  logic sel_r;
  logic sel_w;
  logic sel_x;
  logic perm_ok;  // that entry grants the access

  // Priority pick from the highest index down, so the lowest matching index is left.
  always_comb begin
    hit   = 1'b0;
    sel_l = 1'b0;
    sel_r = 1'b0;
    sel_w = 1'b0;
    sel_x = 1'b0;
    for (int i = int'(NumPmp) - 1; i >= 0; i--) begin
      if (match_i[i]) begin
        hit   = 1'b1;
        sel_l = entry_i[i].lock;
        sel_r = entry_i[i].r;
        sel_w = entry_i[i].w;
        sel_x = entry_i[i].x;
      end
    end
  end

  always_comb begin
    unique case (acc_i)
      PMP_ACC_X:   perm_ok = sel_x;
      PMP_ACC_R:   perm_ok = sel_r;
      PMP_ACC_W:   perm_ok = sel_w;
      PMP_ACC_RW:  perm_ok = sel_r && sel_w;
      PMP_ACC_ANY: perm_ok = sel_r || sel_w;
      default:     perm_ok = 1'b1;
    endcase
  end

  always_comb begin
    if (acc_i == PMP_ACC_NONE) begin
      allow_o = 1'b1;
    end else if (!hit) begin
      allow_o = (priv_i == PRIV_M);
    end else if ((priv_i == PRIV_M) && !sel_l) begin
      allow_o = 1'b1;
    end else begin
      allow_o = perm_ok;
    end
  end

endmodule : ib_pmp_perm
