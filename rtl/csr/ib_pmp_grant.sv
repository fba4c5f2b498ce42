// ib_pmp_grant: per-entry PMP grant of an access (Privileged specification PMP rules, and the
//   Smepmp rules when the entries carry mseccfg.MML / MMWP), before the match is known.
// Function: for each entry, whether it allows the access if it is the lowest-numbered matching
//   entry: MML = 0: M-mode with L = 0 is allowed, otherwise the entry's R/W/X. MML = 1: L marks
//   M-mode rules, L = 0 U-mode rules, and the shared-region encodings (R = 0 with W = 1, and L
//   with R, W, X all set) follow the Smepmp truth table. Also the answer when no entry matches
//   (M-mode allowed unless MMWP, and with MML never for a fetch; U-mode denied) and the bypass
//   of PMP_ACC_NONE. Only registered state enters (entry fields, privilege, permission needed),
//   so a stage may register the outputs and pick with ib_pmp_sel one stage later.
// Latency: combinational. Handshakes: none.
module ib_pmp_grant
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
    input  ib_pmp_entry_t [PmpW-1:0] entry_i,       // decoded entries (MML, MMWP, L, R, W, X)
    /* verilator lint_on UNUSEDSIGNAL */
    input  ib_priv_e                 priv_i,        // effective privilege
    input  ib_pmp_acc_e              acc_i,         // permission needed
    output logic          [PmpW-1:0] grant_o,       // entry i allows it, if it decides
    output logic                     nomatch_ok_o,  // allowed when no entry matches
    output logic                     bypass_o       // no permission needed (PMP_ACC_NONE)
);

  if (NumPmp > PmpMaxEntries) begin : g_chk_pmp
    $error("ib_pmp_grant: PmpRegions must be 0..%0d", PmpMaxEntries);
  end

  logic is_m;  // the access is an M-mode access

  assign is_m = priv_i == PRIV_M;

  // Per-entry grant: the R, W and X the entry gives to this privilege, then the permission the
  // access needs.
  for (genvar i = 0; i < PmpW; i++) begin : g_grant
    logic pr;
    logic pw;
    logic px;
    logic shared;  // R = 0, W = 1 under MML: shared data (L = 0) or shared code (L = 1)

    assign shared = entry_i[i].mml && !entry_i[i].r && entry_i[i].w;

    always_comb begin
      if (!entry_i[i].mml) begin
        // Privileged specification: M-mode bypasses unlocked entries.
        pr = (is_m && !entry_i[i].lock) || entry_i[i].r;
        pw = (is_m && !entry_i[i].lock) || entry_i[i].w;
        px = (is_m && !entry_i[i].lock) || entry_i[i].x;
      end else if (entry_i[i].lock && entry_i[i].r && entry_i[i].w && entry_i[i].x) begin
        // Locked shared data region: read-only for both modes.
        pr = 1'b1;
        pw = 1'b0;
        px = 1'b0;
      end else if (shared && !entry_i[i].lock) begin
        // Shared data region: M read/write; U read-only (X = 0) or read/write (X = 1).
        pr = 1'b1;
        pw = is_m || entry_i[i].x;
        px = 1'b0;
      end else if (shared) begin
        // Locked shared code region: execute for both; M also reads when X = 1.
        pr = is_m && entry_i[i].x;
        pw = 1'b0;
        px = 1'b1;
      end else begin
        // M-mode rule (L = 1) or U-mode rule (L = 0): the other mode is denied.
        pr = (is_m == entry_i[i].lock) && entry_i[i].r;
        pw = (is_m == entry_i[i].lock) && entry_i[i].w;
        px = (is_m == entry_i[i].lock) && entry_i[i].x;
      end
    end

    always_comb begin
      unique case (acc_i)
        PMP_ACC_X:   grant_o[i] = px;
        PMP_ACC_R:   grant_o[i] = pr;
        PMP_ACC_W:   grant_o[i] = pw;
        PMP_ACC_RW:  grant_o[i] = pr && pw;
        PMP_ACC_ANY: grant_o[i] = pr || pw;
        default:     grant_o[i] = 1'b1;
      endcase
    end
  end

  // No match: M-mode unless MMWP; under MML an M-mode fetch needs a matching rule.
  assign nomatch_ok_o = is_m && !entry_i[0].mmwp && !(entry_i[0].mml && (acc_i == PMP_ACC_X));
  assign bypass_o     = acc_i == PMP_ACC_NONE;

endmodule : ib_pmp_grant
