// ib_l2_txn: one transaction of an L1 agent, from its request to its completion.
class ib_l2_txn;
  coh_req_op_e                   op;
  int unsigned                   id;
  logic            [       31:0] addr;
  int unsigned                   ln;  // line address (addr >> 5)
  int unsigned                   len;
  logic            [       63:0] wdata;  // WriteNoSnoop: the beat (lanes of the word)
  logic            [        7:0] wstrb;
  logic            [L2LineW-1:0] line;  // data collected, or the WriteBack data
  int unsigned                   beats;  // data beats received
  bit                            bad;  // a beat had an error status
  coh_grant_e                    grant;
  longint unsigned               issue;  // cycle the request was queued
  int unsigned                   ver0;  // ReadOnce: version of the line at the request
  logic            [       31:0] ns_exp;  // ReadNoSnoop: the word expected (agent's own region)
  logic            [       31:0] ns_new;  // WriteNoSnoopExcl: the word if the write succeeds
  bit                            ns;  // sent to the AXI master as a NoSnoop access
  coh_resp_e                     resp;  // status of the last response beat or completion
  bit                            done;  // answered; the acknowledge of its fill is still to be sent
endclass
