// ib_tcm_backdoor: back-door access to the RAM macro models of the TCMs, implemented by the
// harness (which knows the instance paths): flip (XOR) or write the 39-bit code word of half
// `half` of row `row` in bank `bank` of TCM `tcm` (0: ITCM, 1: DTCM), at once.
virtual class ib_tcm_backdoor;
  pure virtual task access (int unsigned tcm, int unsigned bank, int unsigned half,
                            int unsigned row, bit write, bit [38:0] code);
endclass : ib_tcm_backdoor
