// ib_axi_id_timeout_formal: proof harness of ib_axi_id_timeout for SymbiYosys, two IDs, free
// handshakes, limit and injection. A reference written from the cell's description follows
// each ID: outstanding from its start to its last handshake or expiry; an age that restarts at
// 1 on the start and on every handshake and counts the cycles without progress (saturating
// above every legal limit); expiry in the cycle the age reaches the limit registered one cycle
// before (0: never) with no handshake of the ID, or in the first cycle without progress of a
// transaction that took an armed injection; quarantine from expiry to the late transaction's
// last handshake. Properties (one expression each; the same follow as concurrent SVA for the
// simulator): expire_o, busy_o and quarantine_o equal the reference for every ID.
module ib_axi_id_timeout_formal
  import ib_pkg::*;
(
    input logic        clk_i,             // clock
    input logic        rst_ni,            // reset (the first cycle is in reset)
    input logic        start_valid_i,     // free handshakes
    input logic        start_id_i,
    input logic        progress_valid_i,
    input logic        progress_id_i,
    input logic        done_valid_i,
    input logic        done_id_i,
    input logic [31:0] limit_i,           // free limit below AgeMax
    input logic        force_i            // free injection pulse
);

  localparam int unsigned Ids = 2;
  localparam int unsigned AgeW = 4;
  localparam logic [AgeW-1:0] AgeMax = '1;  // saturation, above every legal limit

  logic [Ids-1:0] expire;
  logic [Ids-1:0] quarantine;
  logic [Ids-1:0] busy;
  logic           started = 1'b0;  // set after the first clock edge

  ib_axi_id_timeout #(
      .IdW    (1),
      .IdsUsed(Ids)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_valid_i   (start_valid_i),
      .start_id_i      (start_id_i),
      .progress_valid_i(progress_valid_i),
      .progress_id_i   (progress_id_i),
      .done_valid_i    (done_valid_i),
      .done_id_i       (done_id_i),
      .limit_i         (limit_i),
      .force_i         (force_i),
      .expire_o        (expire),
      .quarantine_o    (quarantine),
      .busy_o          (busy)
  );

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  // Reference state
  logic [   31:0]           ref_limit_q;  // the limit in force (registered one cycle)
  logic                     ref_armed_q;  // an injection waits for the next start
  logic [Ids-1:0]           ref_busy_q;
  logic [Ids-1:0]           ref_quar_q;
  logic [Ids-1:0]           ref_forced_q;
  logic [Ids-1:0][AgeW-1:0] ref_age_q;
  logic [Ids-1:0]           ref_expire;
  logic [Ids-1:0]           st;
  logic [Ids-1:0]           hs;
  logic [Ids-1:0]           dn;
  logic                     take;

  assign take = start_valid_i && (ref_armed_q || force_i);

  always_comb begin
    for (int unsigned i = 0; i < Ids; i++) begin
      st[i] = start_valid_i && (start_id_i == 1'(i));
      dn[i] = done_valid_i && (done_id_i == 1'(i));
      hs[i] = dn[i] || (progress_valid_i && (progress_id_i == 1'(i)));
      ref_expire[i] = ref_busy_q[i] && !hs[i] && (ref_forced_q[i]
          || (ref_limit_q != '0 && 32'(ref_age_q[i]) >= ref_limit_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_limit_q  <= '0;
      ref_armed_q  <= 1'b0;
      ref_busy_q   <= '0;
      ref_quar_q   <= '0;
      ref_forced_q <= '0;
      ref_age_q    <= '0;
    end else begin
      ref_limit_q <= limit_i;
      ref_armed_q <= !take && (ref_armed_q || force_i);
      for (int unsigned i = 0; i < Ids; i++) begin
        if (st[i]) begin
          ref_busy_q[i]   <= 1'b1;
          ref_forced_q[i] <= take;
        end else if (dn[i] || ref_expire[i]) begin
          ref_busy_q[i]   <= 1'b0;
          ref_forced_q[i] <= 1'b0;
        end
        if (ref_expire[i]) ref_quar_q[i] <= 1'b1;
        else if (dn[i]) ref_quar_q[i] <= 1'b0;
        if (st[i] || hs[i]) ref_age_q[i] <= AgeW'(1);
        else if (ref_age_q[i] != AgeMax) ref_age_q[i] <= ref_age_q[i] + AgeW'(1);
      end
    end
  end

  // Legal environment: a start only for an ID neither outstanding nor quarantined, progress and
  // the last handshake only for an ID that is outstanding or quarantined, a limit below AgeMax.
  logic legal;
  assign legal = (!start_valid_i || (!ref_busy_q[start_id_i] && !ref_quar_q[start_id_i]))
      && (!progress_valid_i || ref_busy_q[progress_id_i] || ref_quar_q[progress_id_i])
      && (!done_valid_i || ref_busy_q[done_id_i] || ref_quar_q[done_id_i])
      && (limit_i < 32'(AgeMax));

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);
  a_legal :
  assume property (@(posedge clk_i) !rst_ni || legal);

  p_expire :
  assert property (@(posedge clk_i) !rst_ni || expire == ref_expire);
  p_busy :
  assert property (@(posedge clk_i) !rst_ni || busy == ref_busy_q);
  p_quarantine :
  assert property (@(posedge clk_i) !rst_ni || quarantine == ref_quar_q);

`ifndef FORMAL
  /* verilator lint_off SYNCASYNCNET */
  s_expire_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ref_expire != '0 |-> (expire & ref_expire) == ref_expire);
  s_no_early_expire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   expire != '0 |-> (expire & ~ref_expire) == '0);
  s_start_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_i |=> busy[$past(
      start_id_i
  )]);
  s_done_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i && !start_valid_i |=>
                   !busy[$past(
      done_id_i
  )] && !quarantine[$past(
      done_id_i
  )]);
  s_expire_quarantines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expire != '0 |=> (quarantine & $past(
      expire
  )) == $past(
      expire
  ) && (busy & $past(
      expire
  )) == '0);
  s_quiet_keeps_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !start_valid_i && !done_valid_i && expire == '0 |=>
                   busy == $past(
      busy
  ) && quarantine == $past(
      quarantine
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_id_timeout_formal
