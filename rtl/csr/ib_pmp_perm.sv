// ib_pmp_perm: PMP permission check from a match vector (Privileged specification PMP rules, and
//   the Smepmp rules when the entries carry mseccfg.MML / MMWP).
// Function: per entry, in parallel with the match and from registered state only (entry fields,
//   privilege, permission needed), the grant of the access (ib_pmp_grant); then the
//   lowest-numbered matching entry's grant is picked (ib_pmp_sel). The rules (MML, MMWP, the
//   shared-region encodings, no match, PMP_ACC_NONE) are in ib_pmp_grant.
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
    input  ib_pmp_entry_t [PmpW-1:0] entry_i,  // decoded entries (MML, MMWP, L, R, W, X)
    input  logic          [PmpW-1:0] match_i,  // from ib_pmp_match
    input  ib_priv_e                 priv_i,   // effective privilege
    input  ib_pmp_acc_e              acc_i,    // permission needed
    output logic                     allow_o
);

  logic [PmpW-1:0] grant;  // entry i, if it decides, allows the access
  logic            nomatch_ok;  // allowed when no entry matches
  logic            bypass;  // no permission needed

  // Per-entry grants from registered state only: they run beside ib_pmp_match, not behind it.
  ib_pmp_grant #(
      .Cfg(Cfg)
  ) u_grant (
      .entry_i     (entry_i),
      .priv_i      (priv_i),
      .acc_i       (acc_i),
      .grant_o     (grant),
      .nomatch_ok_o(nomatch_ok),
      .bypass_o    (bypass)
  );

  ib_pmp_sel #(
      .Cfg(Cfg)
  ) u_sel (
      .match_i     (match_i),
      .grant_i     (grant),
      .nomatch_ok_i(nomatch_ok),
      .bypass_i    (bypass),
      .allow_o     (allow_o)
  );

endmodule : ib_pmp_perm
