// ib_ls_ctrl: control of the lockstep unit: mode, compare enable, comparator self-test, sticky
//   error and status, the fatal event and the lockstep register page.
// Function: lock_o holds ls_lock_i as sampled while rst_ni is low (and in the first cycle after
//   its release). In lock mode the comparators are enabled Depth + 1 cycles after the release
//   (the delay lines then hold only values from after it); a registered mismatch of a group sets
//   ERR and the group's status bit (sticky until reset) and sends one fatal event. Self-test, at
//   the enable and on a write of LS_CTRL bit 0 by the main complex: the groups in turn get a
//   forced difference for one cycle each; a group that flags it is recorded in SEEN, one that
//   does not fails the self-test (FAIL and ERR). The forced group's flag is not a mismatch.
// Latency: registered flag (mis_q_i) to err_o and to the event pulse: one cycle. Self-test:
//   LsGroups + 1 cycles from its start to DONE.
// Handshakes: reg_valid_i[c] is a one-cycle page access of complex c answered in the same cycle
//   (reg_rsp_o[c] combinational from registers); err_valid_o is a one-cycle event.
module ib_ls_ctrl
  import ib_pkg::*;
  import ib_ls_pkg::*;
#(
    parameter int unsigned Depth     = 2,
    parameter type         reg_req_t = ib_reg_req_t,
    parameter type         reg_rsp_t = ib_reg_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,       // main complex's core reset
    // Mode
    input  logic                         ls_lock_i,    // static, sampled in reset
    output logic                         lock_o,
    output logic                         filled_o,     // delay lines full since the reset
    // Comparators
    output logic                         cmp_en_o,
    output logic          [LsGroups-1:0] force_o,      // self-test difference, this cycle
    input  logic          [LsGroups-1:0] mis_q_i,      // registered flags (last cycle)
    // Error outputs
    output logic                         err_o,        // sticky mismatch or self-test failure
    output logic                         err_valid_o,  // fatal event (one cycle)
    output ib_err_event_t                err_ev_o,
    // Register page of each complex (index 0: main)
    input  logic          [         1:0] reg_valid_i,
    input  reg_req_t      [         1:0] reg_req_i,
    output reg_rsp_t      [         1:0] reg_rsp_o
);

  localparam int unsigned GrpW = $clog2(LsGroups);
  localparam int unsigned FillW = $clog2(Depth + 2);

  if (Depth < 1 || Depth > 255) begin : g_chk_depth
    $error("ib_ls_ctrl: Depth must be 1..255");
  end
  if (LsGroups != 8) begin : g_chk_groups
    $error("ib_ls_ctrl: the status fields hold 8 groups");
  end

  // ---------------------------------------------------------------------------------------------
  // Mode: sampled while in reset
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

  assign lock_o = lock_q;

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
      en_q <= filled && lock_q;
    end
  end

  assign cmp_en_o = en_q;
  assign filled_o = filled;

  // ---------------------------------------------------------------------------------------------
  // Self-test
  // ---------------------------------------------------------------------------------------------
  logic                st_auto_q;  // the self-test of the reset release is still to run
  logic                st_busy_q;  // forcing groups
  logic [    GrpW-1:0] st_grp_q;  // group forced this cycle
  logic                st_req;  // LS_CTRL bit 0 written by the main complex
  logic                st_start;
  logic                st_last;
  logic [LsGroups-1:0] st_chk_q;  // group forced in the last cycle: its flag is checked now
  logic [LsGroups-1:0] st_seen_q;
  logic                st_done_q;
  logic                st_fail;  // the checked group did not flag its forced difference

  assign st_start = en_q && !st_busy_q && !(|st_chk_q) && (st_auto_q || st_req);
  assign st_last  = st_busy_q && (st_grp_q == GrpW'(LsGroups - 1));
  assign st_fail  = |(st_chk_q & ~mis_q_i);

  always_comb begin
    force_o = '0;
    if (st_busy_q) begin
      force_o[st_grp_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_auto_q <= 1'b1;
      st_busy_q <= 1'b0;
      st_grp_q  <= '0;
      st_chk_q  <= '0;
    end else begin
      st_chk_q <= force_o;
      if (st_start) begin
        st_auto_q <= 1'b0;
        st_busy_q <= 1'b1;
        st_grp_q  <= '0;
      end else if (st_busy_q) begin
        st_busy_q <= !st_last;
        st_grp_q  <= st_grp_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_seen_q <= '0;
      st_done_q <= 1'b0;
    end else begin
      if (st_start) begin
        st_seen_q <= '0;
      end else begin
        st_seen_q <= st_seen_q | (st_chk_q & mis_q_i);
      end
      if (st_chk_q[LsGroups-1]) begin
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

  assign real_mis = mis_q_i & ~st_chk_q;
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
    status[LsStLock]              = lock_q;
    status[LsStErr]               = err_q;
    status[LsStBusy]              = st_busy_q || (|st_chk_q);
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
        LS_INFO:   reg_rsp_o[c].rdata = {16'h0, 8'(LsGroups), 8'(Depth)};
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
  // The self-test forces one group at a time, only while comparing.
  a_force_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(force_o));
  a_force_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|force_o) |-> en_q);
  // The mode is static after reset.
  a_lock_static :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> (ls_lock_i == lock_q))
  else $error("ib_ls_ctrl: ls_lock_i changed outside reset");
`endif

endmodule : ib_ls_ctrl
