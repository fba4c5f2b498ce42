// ib_l2_line: reference of one line: its newest value (memory or the unique holder's copy) and
// every value it has had, so that a ReadOnce snapshot can be matched against the values the line
// held while the read was outstanding.
class ib_l2_line;
  logic [L2LineW-1:0] hist[$];  // values in order; the last is the newest
  int unsigned ln;  // line address (byte address >> 5)

  function new(int unsigned ln_i);
    ln = ln_i;
    hist.push_back(line_init(ln_i));
  endfunction

  function logic [L2LineW-1:0] cur();
    return hist[hist.size()-1];
  endfunction

  function int unsigned ver();
    return hist.size() - 1;
  endfunction

  // Some value from version v0 on equals d.
  function bit seen_since(int unsigned v0, logic [L2LineW-1:0] d);
    for (int unsigned v = v0; v < hist.size(); v++) if (hist[v] == d) return 1;
    return 0;
  endfunction
endclass
