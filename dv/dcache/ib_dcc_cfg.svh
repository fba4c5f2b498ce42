// ib_dcc_cfg: knobs of the L2 side of the coherent D-cache bench (tb_dcache_coh), shared by the
// L2 agent and the snoop agent. The core side keeps its own knobs (ib_dc_cfg).
class ib_dcc_cfg;
  bit grant_shared = 0;  // ReadShared may be granted Shared (else Exclusive only)
  bit grant_mod = 0;  // reads may be granted Modified (the L2 passes dirty data on)
  bit snoop_en = 0;  // the snoop agent sends snoops
  bit evict_strict = 1;  // a clean line leaves by Evict (else silently, as the AXI
                         // bridge, which answers Evict at once, cannot tell)
  bit shared_drop_ok = 0;  // a to-Shared snoop may give the line up (MEI: no Shared state):
                           // a line the L2 records Shared that left the array owes no Evict
  int unsigned shared_pct = 50;  // a ReadShared granted Shared (when grant_shared)
  int unsigned mod_pct = 15;  // a read granted Modified (when grant_mod)
  int unsigned lat_max = 12;  // cycles from a request's handshake to its start in the L2
  int unsigned lat_min = 0;  // ... at least (directed races)
  int unsigned comp_lat_max = 8;  // cycles from a write's last data beat to its completion
  int unsigned beat_pct = 80;  // a ready response beat is sent in a cycle
  int unsigned req_ready_pct = 70;  // request channel ready in a cycle
  int unsigned wd_ready_pct = 70;  // request-data channel ready in a cycle
  int unsigned sr_ready_pct = 80;  // snoop-response channel ready in a cycle
  int unsigned rd_err_pct = 0;  // a fill of a read-only line carries an error beat
  int unsigned comp_err_pct = 0;  // a WriteBack or WriteNoSnoop completes with an error (the
                                  // data is written all the same)
  int unsigned tmo_pct = 0;  // an error answer is flagged a progress timeout
  int unsigned snp_pct = 6;  // a snoop is offered in a cycle
  int unsigned snp_hot_pct = 70;  // the snoop targets a line the L1 holds or asks for
  int unsigned snp_max = 2;  // snoops outstanding at once (different lines)
  int unsigned inval_pct = 55;  // a snoop is to Invalid
  int unsigned foreign_pct = 60;  // a to-Invalid snoop of a read-only line writes a word of it
  int unsigned snp_limit = 200;  // cycles a snoop may wait for its handshake, and its answer
endclass : ib_dcc_cfg
