// ib_l2_snp_ans: a snoop answer waiting to be sent (random delay), with its line's data when the
// agent held it dirty.
class ib_l2_snp_ans;
  int unsigned                   id;
  bit                            present;
  bit                            dv;
  logic            [L2LineW-1:0] data;
  longint unsigned               due;
  int unsigned                   beat;
endclass
