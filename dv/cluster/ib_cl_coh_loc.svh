// ib_cl_coh_loc: the coherence constraints of one byte of AXI memory (RISC-V unprivileged
// specification, RVWMO: the coherence order is a total order of the stores to each byte, every
// load returns the latest store in global memory order or in its hart's program order, an AMO
// or a paired SC is placed immediately after the store its read part read).
// Nodes: node 0 is the initial value, each further node a committed store (its byte, hart, cycle
// and store event). Atomic successions join nodes into blocks, contiguous runs of the coherence
// order (an atomic store appended to the block of the store it read); constraints "a before b in
// the coherence order" are edges between blocks, and a run of stores and loads has a coherence
// order exactly when the block graph has no cycle and no edge goes backwards inside a block.
// Edges per hart h: its previous store to this byte (write-write, program order), the store its
// last load read (read-write) and the initial value precede each new store of h; a load of h
// that reads node k has its hart's last store and last read source before k, unless it is that
// node (write-read, read-read). An edge that would close a cycle is refused with a message.
class ib_cl_coh_loc;

  bit [31:0] addr;
  bit [7:0] val[$];  // per node
  int hart[$];  // -1 for the initial value
  longint unsigned cyc[$];  // cycle of the store's retirement
  int ev[$];  // store event (0: the initial value)
  int blk[$];  // block: the node index of its first node
  int pos[$];  // position inside the block
  int anext[$];  // the atomic store that read this node, or -1
  int blist[int][$];  // nodes of each block, in order
  bit bsucc[int][int];  // block edges
  int by_val[bit [7:0]][$];  // nodes by value
  int last_own[2];
  int last_read[2];
  int unsigned n_edges;

  function new(bit [31:0] addr, bit [7:0] init);
    this.addr = addr;
    void'(push(init, -1, 0, 0));
    blk[0] = 0;
    pos[0] = 0;
    blist[0].push_back(0);
    last_own  = '{-1, -1};
    last_read = '{-1, -1};
  endfunction

  local function int push(bit [7:0] v, int h, longint unsigned c, int e);
    int k = val.size();
    val.push_back(v);
    hart.push_back(h);
    cyc.push_back(c);
    ev.push_back(e);
    blk.push_back(k);
    pos.push_back(0);
    anext.push_back(-1);
    by_val[v].push_back(k);
    return k;
  endfunction

  function string describe(int k);
    if (k == 0) return $sformatf("the initial value %02h", val[0]);
    return $sformatf("%02h stored by core %0d at cycle %0d", val[k], hart[k], cyc[k]);
  endfunction

  // Block `to` reachable from block `from` over the block edges.
  local function bit reaches(int from, int to);
    int todo[$];
    bit seen[int];
    todo.push_back(from);
    seen[from] = 1'b1;
    while (todo.size() != 0) begin
      int b = todo.pop_back();
      if (b == to) return 1'b1;
      if (!bsucc.exists(b)) continue;
      foreach (bsucc[b][n]) begin
        if (!seen.exists(n)) begin
          seen[n] = 1'b1;
          todo.push_back(n);
        end
      end
    end
    return 1'b0;
  endfunction

  // Node a before node b in the coherence order; "" or why no order allows it.
  function string add_edge(int a, int b, string why);
    int ba = blk[a];
    int bb = blk[b];
    if (a == b) return "";
    if (ba == bb) begin
      if (pos[a] < pos[b]) return "";
      return $sformatf(
          "%s: %s must precede %s, which an atomic access placed right before it",
          why,
          describe(
              a
          ),
          describe(
              b
          )
      );
    end
    if (bsucc.exists(ba) && bsucc[ba].exists(bb)) return "";
    if (reaches(bb, ba)) begin
      return $sformatf(
          "%s: %s must precede %s, but the order so far has it after it",
          why,
          describe(
              a
          ),
          describe(
              b
          )
      );
    end
    bsucc[ba][bb] = 1'b1;
    n_edges++;
    return "";
  endfunction

  // Hart h read node k.
  function string read(int h, int k);
    string err = "";
    if (last_own[h] >= 0 && last_own[h] != k) begin
      err = add_edge(last_own[h], k, "write-read coherence (the hart's own store is older)");
    end
    if (err == "" && last_read[h] >= 0 && last_read[h] != k) begin
      err = add_edge(last_read[h], k, "read-read coherence (the hart's earlier load read it)");
    end
    last_read[h] = k;
    return err;
  endfunction

  // Hart h stores v (store event e); atomic_src >= 0: the node the store's atomic read part
  // read, which it follows immediately. Returns the new node in k.
  function string store(int h, bit [7:0] v, longint unsigned c, int e, int atomic_src,
                        output int k);
    string err = "";
    k = push(v, h, c, e);
    if (atomic_src >= 0) begin
      int b = blk[atomic_src];
      if (anext[atomic_src] >= 0) begin
        return $sformatf(
            "atomicity: %s was read by two atomic accesses (the other stored %s)",
            describe(
                atomic_src
            ),
            describe(
                anext[atomic_src]
            )
        );
      end
      anext[atomic_src] = k;
      blk[k]            = b;
      pos[k]            = blist[b].size();
      blist[b].push_back(k);
    end else begin
      blist[k].push_back(k);
    end
    err = add_edge(0, k, "the initial value precedes every store");
    if (err == "" && last_own[h] >= 0) begin
      err = add_edge(last_own[h], k, "write-write coherence (program order)");
    end
    if (err == "" && last_read[h] >= 0) begin
      err = add_edge(last_read[h], k, "read-write coherence (the hart read it before)");
    end
    last_own[h]  = k;
    last_read[h] = -1;
    return err;
  endfunction

endclass : ib_cl_coh_loc
