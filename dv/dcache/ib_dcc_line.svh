// ib_dcc_line: the L2 side's view of one line of the coherent D-cache bench: the state the L1
// may hold it in (the directory: I, S, or unique E/M), whether the L2 granted it Modified and no
// snoop took the dirty data since, the L1's request of the line in flight (one at most), a
// transaction of the line in progress in the L2 (no snoop then), the snoop outstanding for it
// (offered, or taken by the L1), and the cycles that the snoop checks use (last fill, last snoop
// answer).
class ib_dcc_line;
  logic [31:0] addr;
  ib_coh_pkg::coh_state_e dir = ib_coh_pkg::COH_I;  // COH_E stands for unique (E or M)
  bit granted_m;  // granted Modified, no snoop or write-back since
  ib_dcc_req req;  // the L1's transaction of the line (handshaken, not finished)
  bit busy;  // the L2 serves req: no snoop until its end (or the ack)
  bit snp_open;  // a snoop of the line is outstanding
  bit snp_taken;  // ... and the L1 took it: it may have changed the line's state before its
                  // answer reaches the L2 (the directory follows at the answer)
  bit held;  // the L1 held the line since the reset
  longint unsigned fill_cycle;  // first response beat of the last successful fill
  bit last_snp_data;  // the last snoop answer carried data
  bit last_snp_valid;  // a snoop was answered since the last fill
  bit snp_data_since;  // a snoop answer since the last fill carried data (a later snoop then
                       // finds a line the write-back buffer gave up, whose WriteBack follows)
  bit evict_owed;  // answered not present while held: an Evict or a
                   // WriteBack of the line must follow
endclass : ib_dcc_line
