// ib_dcc_ref: reference of the coherent D-cache bench: the program's memory (ib_dc_ref: every
// accepted store, AMO and SC of the core, every write of the other core that the snoops stand
// for) and, per byte the core wrote, the values it held before, oldest first, back to the last
// value that data leaving the L1 showed. Data that leaves the L1 (a snoop's dirty data, a
// WriteBack's beats) or that the L1 leaves to the L2 (a clean answer, an Evict) must hold, per
// byte, the current value or one of those earlier ones (a store the cache accepted may still wait
// for its line), and never an older one than the last data of the byte showed: the stores of one
// core reach the L2 in their order.
class ib_dcc_ref extends ib_dc_ref;
  byte unsigned hist[int unsigned][$];  // earlier values of a byte, oldest first
  byte unsigned spec[int unsigned];  // the value an AMO or SC granted and not done may write
  int unsigned n_data_checks;

  virtual function automatic void write_word(logic [31:0] a, logic [3:0] be, logic [31:0] wdata);
    logic [31:0] wa;
    wa = {a[31:2], 2'b00};
    for (int i = 0; i < 4; i++) if (be[i]) hist[wa+i].push_back(rd_byte(wa + i));
    super.write_word(a, be, wdata);
  endfunction

  // A write of the other core (at a snoop that took the line from the L1): no earlier value of
  // the byte is allowed in L1 data any more.
  function automatic void foreign_write(logic [31:0] a, logic [31:0] wdata);
    logic [31:0] wa;
    wa = {a[31:2], 2'b00};
    for (int i = 0; i < 4; i++) hist.delete(wa + i);
    super.write_word(a, 4'hf, wdata);
    for (int i = 0; i < 4; i++) hist.delete(wa + i);
  endfunction

  // Byte v at a in data of the L1 (or of the L2 where the L1 claims its copy is clean): allowed,
  // and the earlier values before the one it matches are dropped. Returns 0 when not allowed.
  function automatic bit take_byte(logic [31:0] a, byte unsigned v);
    int k;
    n_data_checks++;
    if (spec.exists(a) && spec[a] == v) return 1;
    k = -1;
    if (hist.exists(a)) begin
      foreach (hist[a][i]) begin
        if (hist[a][i] == v) begin
          k = i;
          break;
        end
      end
    end
    if (k < 0) begin
      if (v != rd_byte(a)) return 0;
      hist.delete(a);
      return 1;
    end
    for (int i = 0; i < k; i++) void'(hist[a].pop_front());
    return 1;
  endfunction

  // Could byte v at a be in L1 data (the check of take_byte, nothing dropped)?
  function automatic bit allows_byte(logic [31:0] a, byte unsigned v);
    if (v == rd_byte(a)) return 1;
    if (spec.exists(a) && spec[a] == v) return 1;
    if (hist.exists(a)) foreach (hist[a][i]) if (hist[a][i] == v) return 1;
    return 0;
  endfunction

  function automatic bit pending(logic [31:0] a);
    return hist.exists(a) && hist[a].size() != 0;
  endfunction

  // A store of word a that the L1 reported lost (a fatal memory-side event): the word holds old
  // again, as the L2 does.
  function automatic void forget_word(logic [31:0] a, logic [31:0] old);
    logic [31:0] wa;
    wa = {a[31:2], 2'b00};
    for (int i = 0; i < 4; i++) begin
      mem[wa+i] = old[8*i+:8];
      hist.delete(wa + i);
    end
  endfunction

  // An AMO or SC of word a may write v before the bench sees its answer.
  function automatic void speculate(logic [31:0] a, logic [31:0] v);
    for (int i = 0; i < 4; i++) spec[{a[31:2], 2'b00}+i] = v[8*i+:8];
  endfunction

  virtual function automatic void load(const ref byte unsigned bus[int unsigned]);
    super.load(bus);
    hist.delete();
    spec.delete();
  endfunction
endclass : ib_dcc_ref
