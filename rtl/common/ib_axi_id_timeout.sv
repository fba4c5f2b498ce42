// ib_axi_id_timeout: per-ID progress timeout of the outstanding transactions of one AXI master on
// one response channel (R for reads; B for writes, with the AW/W handshakes as progress). Each ID
// has at most one transaction outstanding. A counter per ID counts cycles without progress since
// the address handshake or the last progress handshake; in the cycle it reaches limit_i with no
// handshake for the ID, expire_o pulses for one cycle (a handshake in that cycle wins: normal
// response). An expired ID is quarantined until the last handshake of its late transaction;
// progress handshakes of a quarantined ID only count towards that. limit_i = 0 disables expiry.
// force_i arms an injection: the next transaction started (in the same cycle or later) expires
// in its first cycle without progress. Start, progress and done are handshakes of the current
// cycle; expire_o is combinational from them and the registered counters; busy_o and
// quarantine_o are registered. IDs at or above IdsUsed never start (asserted) and carry no state.
module ib_axi_id_timeout
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg     = IbCfgDefault,
    parameter  int unsigned IdW     = Cfg.AxiIdWidth,
    parameter  int unsigned IdsUsed = 2 ** IdW,        // IDs 0 .. IdsUsed-1 are issued
    localparam int unsigned NumIds  = 2 ** IdW,
    localparam int unsigned CntW    = 32
) (
    // Clock and reset
    input  logic              clk_i,             // clock
    input  logic              rst_ni,            // asynchronous reset, active low
    // Handshakes of the master's transactions
    input  logic              start_valid_i,     // address handshake
    input  logic [   IdW-1:0] start_id_i,        // its ID
    input  logic              progress_valid_i,  // progress handshake (R beat; W beat or B)
    input  logic [   IdW-1:0] progress_id_i,     // its ID
    input  logic              done_valid_i,      // last handshake (R with RLAST, or B)
    input  logic [   IdW-1:0] done_id_i,         // its ID
    // Configuration and injection
    input  logic [  CntW-1:0] limit_i,           // cycles without progress before expiry
    input  logic              force_i,           // pulse: the next transaction started expires
    // Status per ID
    output logic [NumIds-1:0] expire_o,          // pulse: the ID expired this cycle
    output logic [NumIds-1:0] quarantine_o,      // expired, late transaction not finished yet
    output logic [NumIds-1:0] busy_o             // outstanding, not done, not expired
);

  if (IdW < 1 || IdW > 8) begin : g_idw_err
    $error("ib_axi_id_timeout: IdW must be 1 to 8");
  end
  if (IdsUsed < 1 || IdsUsed > NumIds) begin : g_ids_err
    $error("ib_axi_id_timeout: IdsUsed must be 1 to 2**IdW");
  end

  // Registered limit - 1: the counter compare is a plain >= against a register. A change of the
  // limit takes effect one cycle later.
  logic [CntW-1:0] limit_m1_q;
  logic            limit_en_q;
  logic            force_armed_q;
  logic            force_take;  // the start of this cycle takes the armed injection

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_m1_q <= '0;
      limit_en_q <= 1'b0;
    end else begin
      limit_m1_q <= limit_i - CntW'(1);
      limit_en_q <= (limit_i != '0);
    end
  end

  assign force_take = start_valid_i && (force_armed_q || force_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_armed_q <= 1'b0;
    end else if (force_take) begin
      force_armed_q <= 1'b0;
    end else if (force_i) begin
      force_armed_q <= 1'b1;
    end
  end

  for (genvar i = 0; i < NumIds; i++) begin : g_id
    if (i < IdsUsed) begin : g_used
      logic            busy_q;
      logic            quar_q;
      logic            forced_q;
      logic [CntW-1:0] cnt_q;
      logic            start;
      logic            progress;
      logic            done;
      logic            handshake;
      logic            expire;

      assign start = start_valid_i && (start_id_i == IdW'(i));
      assign progress = progress_valid_i && (progress_id_i == IdW'(i));
      assign done = done_valid_i && (done_id_i == IdW'(i));
      assign handshake = progress || done;
      // Expiry: outstanding, no handshake this cycle, and either the limit-th cycle without
      // progress or the first one of a forced transaction.
      assign expire = busy_q && !handshake && (forced_q || (limit_en_q && (cnt_q >= limit_m1_q)));

      // Outstanding: set by the start, cleared by the last handshake or by expiry.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          busy_q <= 1'b0;
        end else if (start) begin
          busy_q <= 1'b1;
        end else if (done || expire) begin
          busy_q <= 1'b0;
        end
      end

      // Quarantine: from expiry to the last handshake of the late transaction.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          quar_q <= 1'b0;
        end else if (expire) begin
          quar_q <= 1'b1;
        end else if (done) begin
          quar_q <= 1'b0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          forced_q <= 1'b0;
        end else if (start) begin
          forced_q <= force_take;
        end else if (!busy_q) begin
          forced_q <= 1'b0;
        end
      end

      // Cycles without progress; restarts on the start and on every handshake, saturates.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cnt_q <= '0;
        end else if (start || handshake) begin
          cnt_q <= '0;
        end else if (busy_q && (cnt_q != '1)) begin
          cnt_q <= cnt_q + CntW'(1);
        end
      end

      assign expire_o[i]     = expire;
      assign quarantine_o[i] = quar_q;
      assign busy_o[i]       = busy_q;
    end else begin : g_unused
      assign expire_o[i]     = 1'b0;
      assign quarantine_o[i] = 1'b0;
      assign busy_o[i]       = 1'b0;
    end
  end

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_start_id_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i |-> 32'(start_id_i) < IdsUsed)
  else $error("ib_axi_id_timeout: start with an ID that is not issued");
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i |-> !busy_o[start_id_i] && !quarantine_o[start_id_i])
  else $error("ib_axi_id_timeout: start of ID %0d that is outstanding or quarantined", start_id_i);
  a_expire_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (expire_o & ~busy_o) == '0)
  else $error("ib_axi_id_timeout: expiry of an ID that is not outstanding");
  a_no_expire_on_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   progress_valid_i |-> !expire_o[progress_id_i])
  else $error("ib_axi_id_timeout: expiry in the cycle of a progress handshake");
  a_no_expire_on_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> !expire_o[done_id_i])
  else $error("ib_axi_id_timeout: expiry in the cycle of the last handshake");
  a_busy_quar_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (busy_o & quarantine_o) == '0)
  else $error("ib_axi_id_timeout: an ID both outstanding and quarantined");
  a_expire_quarantines :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expire_o != '0 |=> (quarantine_o & $past(
      expire_o
  )) == $past(
      expire_o
  ))
  else $error("ib_axi_id_timeout: an expired ID is not quarantined");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {start_valid_i, progress_valid_i, done_valid_i, force_i}
  ))
  else $error("ib_axi_id_timeout: control input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_id_timeout
