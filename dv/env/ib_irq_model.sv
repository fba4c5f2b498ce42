// ib_irq_model: cycle model of the interrupt controller, written from its specification chapter
// (interrupt controller, machine timer and WFI) and the core-local register map, not from the
// RTL. step() is called once per core clock edge with what the testbench saw in the cycle that
// ends at that edge: the pin levels sampled at the edge, a register access of the core-local
// block (bridge cycle) and the interrupt entries and returns of the retirement port (the core
// reports them in the cycle of their record, and the controller acts at the end of it). It
// keeps the two-flop synchronizer, the edge latches, the registers, the registered selection
// (stage 1, stage 2, check stage) with the running level and the nesting stack, and records
// after each edge what the check register presents (meip, ext_id). read() predicts a register
// read in the current cycle.
class ib_irq_model;

  localparam int unsigned Levels = 8;  // priority levels and stack entries
  localparam int unsigned Hist = 32;  // edges of presented-request history

  // Register offsets in the page (core-local register map)
  localparam int unsigned OffStatus = 'h000;
  localparam int unsigned OffPending = 'h008;
  localparam int unsigned OffEnable = 'h010;
  localparam int unsigned OffAck = 'h018;
  localparam int unsigned OffSet = 'h020;
  localparam int unsigned OffClr = 'h028;
  localparam int unsigned OffPset = 'h030;
  localparam int unsigned OffPclr = 'h038;
  localparam int unsigned OffMode = 'h040;
  localparam int unsigned OffVector = 'h048;
  localparam int unsigned OffHighest = 'h04c;
  localparam int unsigned OffMer = 'h050;
  localparam int unsigned OffLevel = 'h054;
  localparam int unsigned OffPrio = 'h080;

  int unsigned n;  // sources
  bit [63:0] src_mask;
  // Registers
  bit [63:0] enable;
  bit [63:0] mode;  // 1 rising edge
  bit [63:0] latch;  // edge / software pending latch
  bit [2:0] prio[64];
  bit me;
  bit hie;
  bit [31:0] vector;
  // Source path
  bit [63:0] sync1;
  bit [63:0] s;  // second flop
  bit [63:0] s_d;  // s of the cycle before (edge detection)
  // Selection pipeline
  bit st1_v;  // stage 1 winner (all groups: the best of the group winners is the best overall)
  bit [6:0] st1_id;
  bit cand_v;  // stage 2: the candidate
  bit [6:0] cand_id;
  bit meip;  // check register
  bit [6:0] ext_id;
  // Running level and nesting stack
  bit [2:0] lvl;
  bit [2:0] stack[$];
  bit ovf;
  bit unf;
  // History of the check register: after edge hist_edge[i]
  longint unsigned hist_edge[Hist];
  bit hist_meip[Hist];
  bit [6:0] hist_id[Hist];
  int unsigned hist_head;
  longint unsigned n_takes;
  longint unsigned n_pushes;
  longint unsigned n_pops;
  int unsigned max_depth;

  function new(int unsigned n);
    this.n   = n;
    src_mask = (n >= 64) ? '1 : ((64'h1 << n) - 1);
    reset();
  endfunction

  function void reset();
    enable = '0;
    mode   = '0;
    latch  = '0;
    foreach (prio[i]) prio[i] = '0;
    me      = 1'b0;
    hie     = 1'b0;
    vector  = '0;
    sync1   = '0;
    s       = '0;
    s_d     = '0;
    st1_v   = 1'b0;
    st1_id  = '0;
    cand_v  = 1'b0;
    cand_id = '0;
    meip    = 1'b0;
    ext_id  = '0;
    lvl     = '0;
    stack.delete();
    ovf = 1'b0;
    unf = 1'b0;
    foreach (hist_meip[i]) begin
      hist_meip[i] = 1'b0;
      hist_edge[i] = 0;
      hist_id[i]   = '0;
    end
    hist_head = 0;
  endfunction

  // Pending and eligible sources in the current cycle.
  function bit [63:0] s_eff();
    return hie ? s : '0;
  endfunction

  function bit [63:0] pending();
    return (latch | (~mode & s_eff())) & src_mask;
  endfunction

  function bit [63:0] eligible();
    bit [63:0] e = pending() & enable;
    if (!me) return '0;
    for (int i = 0; i < 64; i++) if (prio[i] == 0) e[i] = 1'b0;
    return e;
  endfunction

  // Highest priority, lowest number among the sources in set.
  function bit best(bit [63:0] set, output bit [6:0] id);
    bit found = 1'b0;
    id = '0;
    for (int i = 0; i < 64; i++) begin
      if (set[i] && (!found || prio[i] > prio[id])) begin
        found = 1'b1;
        id    = 7'(i);
      end
    end
    return found;
  endfunction

  // True when a beats b (higher priority, or equal and lower number).
  function bit beats(int unsigned a, int unsigned b);
    return prio[a] > prio[b] || (prio[a] == prio[b] && a < b);
  endfunction

  local function void push(bit [2:0] v);
    if (stack.size() == Levels) begin
      void'(stack.pop_front());
      ovf = 1'b1;
    end
    stack.push_back(v);
    n_pushes++;
    if (stack.size() > max_depth) max_depth = stack.size();
  endfunction

  local function bit [31:0] bitmap(bit [63:0] v, int unsigned w);
    return (w == 0) ? v[31:0] : v[63:32];
  endfunction

  // Offset mapped in this configuration.
  function bit mapped(int unsigned off);
    int unsigned words = (n > 32) ? 2 : 1;
    int unsigned prio_words = (n + 7) / 8;
    if (off % 4 != 0) return 1'b0;  // not word aligned: refused
    if (off >= OffPrio && off < OffPrio + 4 * prio_words) return 1'b1;
    if (off inside {OffVector, OffHighest, OffMer, OffLevel}) return 1'b1;
    if (off < OffVector && (off % 8) / 4 < words) return 1'b1;
    return 1'b0;
  endfunction

  // Predicted read data of a register in the current cycle; err for an unmapped offset.
  function bit [31:0] read(int unsigned off, output bit err);
    int unsigned w = (off % 8) / 4;
    err = !mapped(off);
    if (err) return '0;
    if (off >= OffPrio) begin
      bit          [31:0] v = '0;
      int unsigned        pw = (off - OffPrio) / 4;
      for (int k = 0; k < 8; k++) begin
        if (8 * pw + k < n) v[4*k+:3] = prio[8*pw+k];
      end
      return v;
    end
    case (off)
      OffVector:  return vector;
      OffHighest: return meip ? {1'b1, 20'h0, prio[ext_id], 1'b0, ext_id} : 32'h0;
      OffMer:     return {30'h0, hie, me};
      OffLevel:   return {14'h0, unf, ovf, 4'h0, 4'(stack.size()), 5'h0, lvl};
      default:    ;
    endcase
    case (off - 4 * w)
      OffStatus:                 return bitmap(pending(), w);
      OffPending:                return bitmap(pending() & enable, w);
      OffEnable, OffSet, OffClr: return bitmap(enable, w);
      OffMode:                   return bitmap(mode, w);
      default:                   return '0;  // ACK, PSET, PCLR: write-only
    endcase
  endfunction

  // Presented request after edge e (from the history); false when e is no longer held.
  function bit presented_at(longint unsigned e, output bit [6:0] id);
    for (int i = 0; i < Hist; i++) begin
      if (hist_edge[i] == e) begin
        id = hist_id[i];
        return hist_meip[i];
      end
    end
    id = '0;
    return 1'b0;
  endfunction

  // One clock edge. pins: the levels the first synchronizer flop samples at this edge. wr: a
  // write to the page in the cycle before the edge (offset, byte enables, data; refused
  // accesses are not passed). take_ext/take_id: an external interrupt entry; push_only: a timer
  // or software interrupt entry or an exception; pop: an MRET (records of that cycle).
  function void step(longint unsigned edge_no, bit [63:0] pins, bit wr, int unsigned off,
                     bit [3:0] be, bit [31:0] wdata, bit take_ext, bit [6:0] take_id, bit push_only,
                     bit pop);
    bit          [63:0] elig = eligible();
    bit          [63:0] rise = mode & s_eff() & ~s_d;
    bit          [63:0] set_b = rise;
    bit          [63:0] clr_b = '0;
    bit          [31:0] wm = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    bit          [63:0] wv;
    bit          [63:0] wmask;
    int unsigned        w = (off % 8) / 4;
    bit                 b_v;
    bit          [ 6:0] b_id;
    // Check stage, stage 2 and stage 1 (registered at this edge from this cycle's state)
    bit                 n_meip = cand_v && elig[cand_id] && prio[cand_id] > lvl;
    bit          [ 6:0] n_ext = cand_id;
    bit                 n_cand_v = st1_v;
    bit          [ 6:0] n_cand_id = st1_id;
    b_v   = best(elig, b_id);
    // Register writes
    wv    = (w == 0) ? {32'h0, wdata & wm} : {wdata & wm, 32'h0};
    wmask = (w == 0) ? {32'h0, wm} : {wm, 32'h0};
    if (wr && mapped(off)) begin
      if (off >= OffPrio) begin
        int unsigned pw = (off - OffPrio) / 4;
        for (int k = 0; k < 8; k++) begin
          if (8 * pw + k < n && be[k/2]) prio[8*pw+k] = wdata[4*k+:3];
        end
      end else if (off == OffMer) begin
        if (be[0]) begin
          me  = wdata[0];
          hie = wdata[1];
        end
      end else if (off == OffLevel) begin
        if (be[2] && wdata[16]) ovf = 1'b0;
        if (be[2] && wdata[17]) unf = 1'b0;
      end else begin
        case (off - 4 * w)
          OffEnable:       enable = ((enable & ~wmask) | wv) & src_mask;
          OffSet:          enable = (enable | wv) & src_mask;
          OffClr:          enable = enable & ~wv;
          OffAck, OffPclr: clr_b |= wv;
          OffPset:         set_b |= wv & src_mask;
          OffMode:         mode = ((mode & ~wmask) | wv) & src_mask;
          default:         ;
        endcase
      end
    end
    // Interrupt entries and returns
    if (take_ext) begin
      clr_b[take_id] = 1'b1;
      push(lvl);
      vector = {1'b1, 20'h0, prio[take_id], 1'b0, take_id};
      if (prio[take_id] > lvl) lvl = prio[take_id];
      n_takes++;
    end else if (push_only) begin
      push(lvl);
    end else if (pop) begin
      n_pops++;
      if (stack.size() == 0) begin
        lvl = '0;
        unf = 1'b1;
      end else begin
        lvl = stack.pop_back();
      end
    end
    latch                = ((latch & ~clr_b) | set_b) & src_mask;
    // Source path
    s_d                  = s_eff();
    s                    = sync1;
    sync1                = pins & src_mask;
    // Pipeline registers
    meip                 = n_meip;
    ext_id               = n_ext;
    cand_v               = n_cand_v;
    cand_id              = n_cand_id;
    st1_v                = b_v;
    st1_id               = b_id;
    hist_head            = (hist_head + 1) % Hist;
    hist_edge[hist_head] = edge_no;
    hist_meip[hist_head] = meip;
    hist_id[hist_head]   = ext_id;
  endfunction

endclass : ib_irq_model
