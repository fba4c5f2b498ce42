// ib_l2_flush_dir: directed scenario of the L2 unit bench (mode flush), from the l2 chapter,
// Control: a clean or flush writes the dirty data to memory, ctl_busy_o is high until the last
// operation ends, and once ctl_en_i is cleared a ReadOnce goes to the AXI master as a NoSnoop
// read. Each round: core a makes line X dirty in the L2 (ReadUnique, a store, WriteBack); the
// control port runs one operation (by address: flush or clean of X; whole L2: clean or flush,
// X in the last set of bank 1 so that it is the walk's last line); when ctl_busy_o falls,
// ctl_en_i is cleared and core b reads X by ReadOnce, whose data the agent checks against the
// reference (X's newest value). The memory slave takes AW in 10 % of the cycles, answers B 20
// to 40 cycles after a write's last W and AW, and writes memory only at the B. Then victim
// rounds: X is made dirty in the L2 without presence (core a's store, core b's ReadUnique
// snooping it, core b's Evict), core b fills the other ways of X's set and reads one more line
// of the set, so that the L2 evicts X to its write-back buffer; when that line's read reaches
// the AXI master, X is flushed by address (it misses: its dirty data are still on their way to
// memory) and core a's ReadOnce after ctl_busy_o falls is checked. The victim rounds count how
// often X's write had not reached memory at the flush and fail if it was less than half.
// step() runs at the falling edge after the agents' sample(), drive() 1 ps after the rising edge.
class ib_l2_flush_dir;
  virtual ib_l2_axi_if vif;
  ib_l2_ref ref_m;
  ib_l2_agent ag[2];
  int unsigned rounds = 16;  // rounds of an operation on a line made dirty by a WriteBack
  int unsigned vrounds = 8;  // victim rounds
  ib_l2_axi_mem mem;
  int unsigned round;
  int unsigned step_no;
  bit done;
  ib_l2_txn t;
  int unsigned ln;
  int unsigned a;
  int unsigned b;
  int unsigned rd;  // core of the ReadOnce
  int unsigned k;  // victim rounds: lines of the set filled so far
  int unsigned n_in_flight;  // victim rounds: X not yet in memory at the flush
  l2_op_e op;
  bit all;
  bit en = 1;
  bit op_valid;
  int unsigned n_checked;
  longint unsigned t_busy;  // cycle the operation was taken
  longint unsigned busy_min[2];  // cycles from the operation's handshake to ctl_busy_o low
  longint unsigned busy_max[2];  // (index 0 by address, 1 whole L2)

  function void setup(ib_l2_axi_mem m);
    mem              = m;
    mem.aw_ready_pct = 10;
    mem.b_lat_min    = 20;
    mem.b_lat_max    = 40;
    mem.wr_at_b      = 1;
    mem.rd_err_pm    = 0;
    mem.wr_err_pm    = 0;
  endfunction

  // By-address rounds: a random bank and set; whole-L2 rounds: the last set of bank 1. Each
  // round its own tag.
  function int unsigned pick_line();
    int unsigned base = 32'h0020_0000 >> 5;
    int unsigned tag_step = SetStride / L2LineBytes;
    if (all) return base + 1 + 2 * (Sets - 1) + round * tag_step;
    return base + $urandom_range(0, 1) + 2 * $urandom_range(0, Sets - 1) + round * tag_step;
  endfunction

  // Victim rounds: line j of the round's set (0: X, 1 to Ways - 1: the fill, Ways: the last).
  function int unsigned vline(int unsigned j);
    int unsigned base = 32'h0030_0000 >> 5;
    return base + round % 2 + 2 * (round - rounds) + j * (SetStride / L2LineBytes);
  endfunction

  function bit mem_has_newest(int unsigned l);
    logic [L2LineW-1:0] m;
    for (int unsigned i = 0; i < L2LineBytes; i++) m[i*8+:8] = mem.rd_byte({l[26:0], 5'(i)});
    return m == ref_m.get(l).cur();
  endfunction

  function void step();
    case (step_no)
      0:
      if (round >= rounds) step_no = 10;
      else begin
        a   = round % 2;
        b   = 1 - a;
        rd  = b;
        op  = (round % 4 == 1 || round % 4 == 2) ? L2OP_CLEAN : L2OP_FLUSH;
        all = (round % 4) >= 2;
        ln  = pick_line();
        t   = ag[a].line_req(COH_READ_UNIQUE, ln);
        if (t != null) step_no = 1;
      end
      1:
      if (ag[a].get_st(ln) inside {COH_E, COH_M} && !ag[a].line_busy(ln)) begin
        ag[a].store(ln);
        t = ag[a].line_req(COH_WRITE_BACK, ln);
        if (t == null) ref_m.err("flush scenario: WriteBack not issued");
        step_no = 2;
      end
      2:
      if (!ag[a].line_busy(ln)) begin
        op_valid = 1;
        step_no  = 3;
      end
      3:
      if (vif.ctl_op_valid && vif.ctl_op_ready) begin
        op_valid = 0;
        t_busy   = ref_m.cycle;
        step_no  = 4;
      end
      4:
      if (!vif.ctl_busy) begin
        longint unsigned d = ref_m.cycle - t_busy;
        if (busy_min[all] == 0 || d < busy_min[all]) busy_min[all] = d;
        if (d > busy_max[all]) busy_max[all] = d;
        en            = 0;
        ag[rd].l2_off = 1;
        t             = ag[rd].line_req(COH_READ_ONCE, ln);
        if (t == null) ref_m.err("flush scenario: ReadOnce not issued");
        else step_no = 5;
      end
      5:
      if (!(ag[rd].out.exists(t.id) && ag[rd].out[t.id] == t)) begin
        n_checked++;
        en            = 1;
        ag[rd].l2_off = 0;
        round++;
        step_no = 0;
        if (round == rounds + vrounds) done = 1;
      end
      // Victim rounds
      10: begin
        a   = round % 2;
        b   = 1 - a;
        rd  = a;
        op  = L2OP_FLUSH;
        all = 0;
        ln  = vline(0);
        t   = ag[a].line_req(COH_READ_UNIQUE, ln);
        if (t != null) step_no = 11;
      end
      11:
      if (ag[a].get_st(ln) inside {COH_E, COH_M} && !ag[a].line_busy(ln)) begin
        ag[a].store(ln);
        t = ag[b].line_req(COH_READ_UNIQUE, ln);
        if (t == null) ref_m.err("flush scenario: ReadUnique of core b not issued");
        step_no = 12;
      end
      12:
      if (ag[b].get_st(ln) inside {COH_E, COH_M} && !ag[b].line_busy(ln)) begin
        t = ag[b].line_req(COH_EVICT, ln);
        if (t == null) ref_m.err("flush scenario: Evict not issued");
        step_no = 13;
      end
      13:
      if (!ag[b].line_busy(ln)) begin
        k = 1;
        t = ag[b].line_req(COH_READ_SHARED, vline(k));
        if (t == null) ref_m.err("flush scenario: ReadShared not issued");
        step_no = 14;
      end
      14:
      if (ag[b].get_st(vline(k)) != COH_I && !ag[b].line_busy(vline(k))) begin
        k++;
        t = ag[b].line_req(COH_READ_SHARED, vline(k));
        if (t == null) ref_m.err("flush scenario: ReadShared not issued");
        if (k == Ways) step_no = 15;
      end
      15:
      if (vif.arvalid && vif.araddr[31:5] == 27'(vline(Ways))) begin
        if (!mem_has_newest(ln)) n_in_flight++;
        op_valid = 1;
        step_no  = 3;
      end
      default: ;
    endcase
  endfunction

  function void drive();
    vif.ctl_en       = en;
    vif.ctl_op_valid = op_valid;
    vif.ctl_op       = 2'(op);
    vif.ctl_op_all   = all;
    vif.ctl_op_addr  = {ln[26:0], 5'd0};
  endfunction

  function void report();
    $display("l2: flush scenario: %0d of %0d rounds, ReadOnce after each operation checked",
             n_checked, rounds + vrounds);
    $display("l2: flush scenario: %0d of %0d victim rounds flushed X while its write was in flight",
             n_in_flight, vrounds);
    if (2 * n_in_flight < vrounds)
      ref_m.err("flush scenario: too few victim write-backs in flight");
    $display("l2: flush scenario: ctl_busy_o high %0d to %0d cycles (by address), %0d to %0d %s",
             busy_min[0], busy_max[0], busy_min[1], busy_max[1], "(whole L2)");
    if (n_checked != rounds + vrounds) ref_m.err("flush scenario did not complete its rounds");
  endfunction
endclass
