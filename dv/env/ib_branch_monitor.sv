// ib_branch_monitor: conditional branches on the retirement port inside measured windows, for
// the branch microbenchmarks. A window (a run) opens with the retirement of the instruction at
// start_pc and closes with that of the instruction at stop_pc. For each conditional branch
// retired in a run it keeps its pc, slot, direction, halfword offset of its successor in the
// 8-byte fetch block, its retirement cycle, the cycle of the next retirement (the successor:
// the fall-through or the target) and the cycle of the next conditional branch's retirement.
// A mispredict redirects fetch from EX, so the successor retires at least five cycles after the
// branch (target in F1 the cycle after EX, in EX four cycles later); a predicted branch's
// successor retires with it or within two cycles (at most one bubble). gap() >= MispredictGap
// classifies the mispredicts without the core's counter. The runs also count the instructions
// retired and the taken branches per pc. With returns set, returns (JALR x0, 0(ra) and
// C.JR ra) are recorded as well (is_ret), their mispredicts classified the same way.
class ib_branch_monitor;

  localparam int unsigned MispredictGap = 4;

  typedef struct {
    int unsigned     run;
    bit [31:0]       pc;
    int              slot;
    bit              taken;
    bit              is_ret;         // a return (returns only)
    bit [2:0]        succ_off;       // byte offset of the successor in its fetch block
    longint unsigned cycle;
    longint unsigned next_cycle;     // retirement of the successor
    longint unsigned next_br_cycle;  // retirement of the next conditional branch (0: none)
  } br_t;

  virtual ib_probe_if        vif;
  bit                 [31:0] start_pc;
  bit                 [31:0] stop_pc;
  bit                        returns;
  br_t                       br       [$];
  longint unsigned           n_insn   [$];  // per run
  longint unsigned           t_start  [$];
  longint unsigned           t_stop   [$];

  local bit                  active;
  local int                  pend_next                 = -1;  // branch waiting for its successor
  local int                  pend_br                   = -1;  // branch waiting for the next branch

  function new(virtual ib_probe_if vif);
    this.vif = vif;
  endfunction

  function int unsigned runs();
    return n_insn.size();
  endfunction

  function longint unsigned gap(int i);
    return br[i].next_cycle - br[i].cycle;
  endfunction

  function bit mispredicted(int i);
    return gap(i) >= MispredictGap;
  endfunction

  // Cycles from the branch to the next conditional branch (0 when none followed in the run).
  function longint unsigned span(int i);
    return (br[i].next_br_cycle == 0) ? 0 : br[i].next_br_cycle - br[i].cycle;
  endfunction

  // JALR x0, 0(ra) or C.JR ra.
  static function bit is_return(bit [31:0] insn);
    if (insn[1:0] != 2'b11) return insn[15:0] == 16'h8082;
    return insn == 32'h0000_8067;
  endfunction

  local function void record(int s, ib_pkg::ib_retire_t r, longint unsigned c);
    ib_insn_info d;
    if (active && pend_next >= 0) begin
      br[pend_next].next_cycle = c;
      br[pend_next].succ_off   = 3'(r.pc);
      pend_next                = -1;
    end
    if (r.pc == start_pc && !active) begin
      active = 1'b1;
      n_insn.push_back(0);
      t_start.push_back(c);
      pend_br = -1;
    end
    if (!active) return;
    if (r.kind == ib_pkg::RET_INSN) n_insn[n_insn.size()-1]++;
    if (r.pc == stop_pc) begin
      active = 1'b0;
      t_stop.push_back(c);
      return;
    end
    if (r.kind != ib_pkg::RET_INSN) return;
    d = ib_insn_info::decode(r.insn);
    if (d.cls != ib_insn_info::CL_BR && !(returns && is_return(r.insn))) return;
    begin
      br_t b;
      b.run           = n_insn.size() - 1;
      b.pc            = r.pc;
      b.slot          = s;
      b.taken         = r.next_pc != r.pc + (d.rvc ? 32'd2 : 32'd4);
      b.is_ret        = d.cls != ib_insn_info::CL_BR;
      b.succ_off      = '0;
      b.cycle         = c;
      b.next_cycle    = 0;
      b.next_br_cycle = 0;
      if (pend_br >= 0) br[pend_br].next_br_cycle = c;
      br.push_back(b);
      pend_next = br.size() - 1;
      pend_br   = br.size() - 1;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        active    = 1'b0;
        pend_next = -1;
        pend_br   = -1;
        continue;
      end
      for (int s = 0; s < 2; s++) begin
        if (vif.retire[s].kind != ib_pkg::RET_NONE) record(s, vif.retire[s], vif.cycle);
      end
    end
  endtask

endclass : ib_branch_monitor
