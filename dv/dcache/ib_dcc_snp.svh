// ib_dcc_snp: one snoop of the coherent D-cache bench: operation, ID, line, the L2's view of the
// line when it was sent (directory state, the L1's request of the line and whether the L2 had
// started it, the race case), and the answer as it arrives (was present, data valid, beats).
class ib_dcc_snp;
  ib_coh_pkg::coh_snp_op_e op;
  logic [7:0] id;
  logic [31:0] line;
  ib_coh_pkg::coh_state_e dir;  // directory state at the send
  int unsigned race;  // race case at the answer (ib_dcc_snp_agent::race_e)
  longint unsigned offer_cycle;
  longint unsigned hs_cycle;
  bit in_array;  // no evict pulse of the line since its fill at the send
  bit present;
  bit data_valid;
  logic [63:0] data[$];
  int unsigned beats;

  function automatic string name();
    return $sformatf("snoop %s id %0d of %h", op.name(), id, line);
  endfunction
endclass : ib_dcc_snp
