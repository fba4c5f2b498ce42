// ib_l2_flush_dir: directed scenario of the L2 unit bench (mode flush), from the l2 chapter,
// Control: a clean or flush writes the dirty data to memory, ctl_busy_o is high until the last
// operation ends, and once ctl_en_i is cleared a ReadOnce goes to the AXI master as a NoSnoop
// read. Each round: core a makes line X dirty in the L2 (ReadUnique, a store, WriteBack); the
// control port runs one operation (by address: flush or clean of X; whole L2: clean or flush,
// X in the last set of bank 1 so that it is the walk's last line); when ctl_busy_o falls,
// ctl_en_i is cleared and core b reads X by ReadOnce, whose data the agent checks against the
// reference (X's newest value). The memory slave takes AW in 10 % of the cycles, answers B 20
// to 40 cycles after a write's last W and AW, and writes memory only at the B.
// step() runs at the falling edge after the agents' sample(), drive() 1 ps after the rising edge.
class ib_l2_flush_dir;
  virtual ib_l2_axi_if vif;
  ib_l2_ref ref_m;
  ib_l2_agent ag[2];
  int unsigned rounds = 16;
  int unsigned round;
  int unsigned step_no;
  bit done;
  ib_l2_txn t;
  int unsigned ln;
  int unsigned a;
  int unsigned b;
  l2_op_e op;
  bit all;
  bit en = 1;
  bit op_valid;
  int unsigned n_checked;
  longint unsigned t_busy;  // cycle the operation was taken
  longint unsigned busy_min[2];  // cycles from the operation's handshake to ctl_busy_o low
  longint unsigned busy_max[2];  // (index 0 by address, 1 whole L2)

  function void setup(ib_l2_axi_mem mem);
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

  function void step();
    case (step_no)
      0: begin
        a   = round % 2;
        b   = 1 - a;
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
        en           = 0;
        ag[b].l2_off = 1;
        t            = ag[b].line_req(COH_READ_ONCE, ln);
        if (t == null) ref_m.err("flush scenario: ReadOnce not issued");
        else step_no = 5;
      end
      5:
      if (!(ag[b].out.exists(t.id) && ag[b].out[t.id] == t)) begin
        n_checked++;
        en           = 1;
        ag[b].l2_off = 0;
        round++;
        step_no = 0;
        if (round == rounds) done = 1;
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
             n_checked, rounds);
    $display("l2: flush scenario: ctl_busy_o high %0d to %0d cycles (by address), %0d to %0d %s",
             busy_min[0], busy_max[0], busy_min[1], busy_max[1], "(whole L2)");
    if (n_checked != rounds) ref_m.err("flush scenario did not complete its rounds");
  endfunction
endclass
