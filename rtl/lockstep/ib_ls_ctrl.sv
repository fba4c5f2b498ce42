// ib_ls_ctrl: control of the lockstep unit: mode, compare enable, comparator self-test, sticky
//   error and status, the fatal event and the lockstep register page.
// Function: lock_o is ls_lock_i while rst_ni is low (combinational: known from the assertion of
//   the reset, without a clock) and, after the release, the value registered in the reset's
//   last cycle. In lock mode the comparators are enabled Depth + 1 cycles after the release
//   (the delay lines then hold only values from after it); a registered mismatch of a group sets
//   ERR and the group's status bit (sticky until reset) and sends one fatal event. Self-test, at
//   the enable and on a write of LS_CTRL bit 0 by the main complex: in cycle b (0 .. CmpW - 1)
//   bit b of every group at least b + 1 bits wide is forced, all groups in parallel; a group
//   that flags each of its forced cycles is recorded in SEEN, one that misses one fails the
//   self-test (FAIL and ERR). A forced group's flag is not a mismatch: its real comparison in
//   that cycle is its second flag (every bit but the forced one, rest_q_i); the groups
//   narrower than b + 1 bits compare as usual in cycle b.
// Latency: lock_o combinational from ls_lock_i in reset; registered flag (mis_q_i) to err_o and
//   to the event pulse: one cycle. Self-test: CmpW + 1 cycles from its first forced cycle to
//   its last check (DONE one cycle later).
// Handshakes: reg_valid_i[c] is a one-cycle page access of complex c answered in the same cycle
//   (reg_rsp_o[c] combinational from registers); err_valid_o is a one-cycle event.
module ib_ls_ctrl
  import ib_pkg::*;
  import ib_ls_pkg::*;
#(
    parameter int unsigned Depth = 2,
    parameter int unsigned CmpW = LsCmpW,  // widest group
    parameter logic [LsGroups-1:0][LsGwW-1:0] GroupW = LsGroupW,  // group widths
    parameter type reg_req_t = ib_reg_req_t,
    parameter type reg_rsp_t = ib_reg_rsp_t,
    localparam int unsigned BitW = (CmpW > 1) ? $clog2(CmpW) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,       // main complex's core reset
    // Mode
    input  logic                         ls_lock_i,    // static, sampled in reset
    output logic                         lock_o,
    // Comparators
    output logic                         cmp_en_o,
    output logic          [LsGroups-1:0] force_o,      // self-test difference, this cycle
    output logic          [    BitW-1:0] force_bit_o,  // its bit position
    input  logic          [LsGroups-1:0] mis_q_i,      // registered flags (last cycle)
    input  logic          [LsGroups-1:0] rest_q_i,     // the same without the forced bit
    // Error outputs
    output logic                         err_o,        // sticky mismatch or self-test failure
    output logic                         err_valid_o,  // fatal event (one cycle)
    output ib_err_event_t                err_ev_o,
    // Register page of each complex (index 0: main)
    input  logic          [         1:0] reg_valid_i,
    input  reg_req_t      [         1:0] reg_req_i,
    output reg_rsp_t      [         1:0] reg_rsp_o
);

  localparam int unsigned FillW = $clog2(Depth + 2);

  if (Depth < 1 || Depth > 255) begin : g_chk_depth
    $error("ib_ls_ctrl: Depth must be 1..255");
  end
  if (LsGroups != 8) begin : g_chk_groups
    $error("ib_ls_ctrl: the status fields hold 8 groups");
  end
  if (CmpW < 1 || CmpW > 65535 || BitW > LsGwW) begin : g_chk_cmp_w
    $error("ib_ls_ctrl: CmpW must be 1..65535");
  end
  for (genvar g = 0; g < LsGroups; g++) begin : g_chk_group_w
    if (GroupW[g] < 1 || 32'(GroupW[g]) > CmpW) begin : g_chk
      $error("ib_ls_ctrl: a group width must be 1..CmpW");
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Mode: the strap itself while in reset, the value registered in the reset afterwards
  // ---------------------------------------------------------------------------------------------
  logic run_q;  // out of reset for a cycle or more
  logic lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Datapath: loaded in every cycle of the reset, held afterwards.
  always_ff @(posedge clk_i) begin
    if (!run_q) begin
      lock_q <= ls_lock_i;
    end
  end

  // lock_q is loaded in every cycle of the reset (the synchronized reset lasts two or more
  // clock edges after the release of the port), so it is known when run_q rises; before that,
  // and whenever rst_ni is low (also before run_q has seen its reset at power-up), the strap
  // gives the mode, so the checker complex's reset and port set 1's outputs are known from the
  // assertion of the reset on, before the first clock edge.
  assign lock_o = (rst_ni && run_q) ? lock_q : ls_lock_i;

  // ---------------------------------------------------------------------------------------------
  // Compare enable
  // ---------------------------------------------------------------------------------------------
  logic [FillW-1:0] fill_q;
  logic             filled;
  logic             en_q;

  assign filled = (fill_q == FillW'(Depth + 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      en_q   <= 1'b0;
    end else begin
      if (!filled) begin
        fill_q <= fill_q + 1'b1;
      end
      en_q <= filled && lock_o;
    end
  end

  assign cmp_en_o = en_q;

  // ---------------------------------------------------------------------------------------------
  // Self-test: bit position b forced in every group wider than b, b = 0 .. CmpW - 1
  // ---------------------------------------------------------------------------------------------
  logic                st_auto_q;  // the self-test of the reset release is still to run
  logic                st_busy_q;  // forcing
  logic [    BitW-1:0] st_bit_q;  // bit position forced this cycle
  logic                st_req;  // LS_CTRL bit 0 written by the main complex
  logic                st_start;
  logic                st_last;
  logic [LsGroups-1:0] st_chk_q;  // groups forced in the last cycle: their flags are checked now
  logic                st_chk_busy_q;  // a forced cycle was the last cycle
  logic                st_chk_first_q;  // ... and it was bit position 0
  logic                st_chk_last_q;  // ... and it was the last bit position
  logic [LsGroups-1:0] st_seen_q;
  logic                st_done_q;
  logic                st_fail;  // a checked group did not flag its forced difference

  assign st_start = en_q && !st_busy_q && !st_chk_busy_q && (st_auto_q || st_req);
  assign st_last  = st_busy_q && (st_bit_q == BitW'(CmpW - 1));
  assign st_fail  = |(st_chk_q & ~mis_q_i);

  always_comb begin
    for (int unsigned g = 0; g < LsGroups; g++) begin
      force_o[g] = st_busy_q && (LsGwW'(st_bit_q) < GroupW[g]);
    end
  end

  assign force_bit_o = st_bit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_auto_q <= 1'b1;
      st_busy_q <= 1'b0;
      st_bit_q  <= '0;
    end else begin
      if (st_start) begin
        st_auto_q <= 1'b0;
        st_busy_q <= 1'b1;
        st_bit_q  <= '0;
      end else if (st_busy_q) begin
        st_busy_q <= !st_last;
        st_bit_q  <= st_last ? '0 : st_bit_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_chk_q       <= '0;
      st_chk_busy_q  <= 1'b0;
      st_chk_first_q <= 1'b0;
      st_chk_last_q  <= 1'b0;
    end else begin
      st_chk_q       <= force_o;
      st_chk_busy_q  <= st_busy_q;
      st_chk_first_q <= st_busy_q && (st_bit_q == '0);
      st_chk_last_q  <= st_last;
    end
  end

  // SEEN: a group is seen when it flagged every one of its forced cycles; it is cleared at the
  // start and set by its check of bit 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_seen_q <= '0;
      st_done_q <= 1'b0;
    end else begin
      if (st_start) begin
        st_seen_q <= '0;
      end else begin
        for (int unsigned g = 0; g < LsGroups; g++) begin
          if (st_chk_q[g]) begin
            st_seen_q[g] <= mis_q_i[g] && (st_chk_first_q || st_seen_q[g]);
          end
        end
      end
      if (st_chk_last_q) begin
        st_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Mismatch, sticky status, fatal event
  // ---------------------------------------------------------------------------------------------
  logic [LsGroups-1:0] real_mis;  // flags that are not the self-test's forced difference
  logic                err_set;
  logic                err_q;
  logic [LsGroups-1:0] grp_q;
  logic                fail_q;
  logic                ev_valid_q;
  logic [LsGroups-1:0] ev_grp_q;
  logic                ev_fail_q;

  // A group forced in the last cycle compares for real through its second tree (every bit but
  // the forced one); the others through their flag.
  assign real_mis = (mis_q_i & ~st_chk_q) | (rest_q_i & st_chk_q);
  assign err_set  = (|real_mis) || st_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q      <= 1'b0;
      grp_q      <= '0;
      fail_q     <= 1'b0;
      ev_valid_q <= 1'b0;
      ev_grp_q   <= '0;
      ev_fail_q  <= 1'b0;
    end else begin
      err_q      <= err_q || err_set;
      grp_q      <= grp_q | real_mis;
      fail_q     <= fail_q || st_fail;
      ev_valid_q <= err_set && !err_q;
      if (err_set && !err_q) begin
        ev_grp_q  <= real_mis;
        ev_fail_q <= st_fail;
      end
    end
  end

  assign err_o       = err_q;
  assign err_valid_o = ev_valid_q;

  always_comb begin
    err_ev_o                    = '0;
    err_ev_o.src                = ESRC_LOCKSTEP;
    err_ev_o.kind               = EKIND_LOCKSTEP;
    err_ev_o.cls                = ECLS_FATAL;
    err_ev_o.requester          = EREQ_CORE_A;
    err_ev_o.addr[LsGroups-1:0] = ev_grp_q;
    err_ev_o.addr[LsEvStFail]   = ev_fail_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Register page
  // ---------------------------------------------------------------------------------------------
  logic [31:0] status;

  always_comb begin
    status                        = '0;
    status[LsStLock]              = lock_o;
    status[LsStErr]               = err_q;
    status[LsStBusy]              = st_busy_q || st_chk_busy_q;
    status[LsStDone]              = st_done_q;
    status[LsStFail]              = fail_q;
    status[LsStErrGrp+:LsGroups]  = grp_q;
    status[LsStSeenGrp+:LsGroups] = st_seen_q;
  end

  // Complex 1's accesses only read.
  logic unused_valid;
  assign unused_valid = reg_valid_i[1];

  assign st_req = reg_valid_i[0] && reg_req_i[0].we && (reg_req_i[0].offset == LS_CTRL)
               && reg_req_i[0].be[0] && reg_req_i[0].wdata[0];

  for (genvar c = 0; c < 2; c++) begin : g_page
    always_comb begin
      reg_rsp_o[c] = '0;
      unique case (reg_req_i[c].offset)
        LS_STATUS: reg_rsp_o[c].rdata = status;
        LS_CTRL:   reg_rsp_o[c].rdata = '0;
        LS_INFO:   reg_rsp_o[c].rdata = {16'(CmpW + 1), 8'(LsGroups), 8'(Depth)};
        default:   reg_rsp_o[c].err = 1'b1;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Once set, the error stays until reset.
  a_err_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_q |=> err_q);
  // One event per reset.
  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_valid_o |=> !err_valid_o);
  // The self-test forces only while comparing, and a bit position inside each forced group.
  a_force_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|force_o) |-> en_q);
  // The mode is static after reset.
  // A self-test ends with its last check; DONE follows.
  a_st_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_chk_last_q |=> st_done_q);
  a_lock_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> (ls_lock_i == lock_q))
  else $error("ib_ls_ctrl: ls_lock_i changed outside reset");
`endif

endmodule : ib_ls_ctrl
