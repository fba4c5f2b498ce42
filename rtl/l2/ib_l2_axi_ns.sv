// ib_l2_axi_ns: the NoSnoop state of one core in the L2's AXI master (doc/l2.rst): its read
// and its write outstanding, and their answers toward the core's response channel.
// Function: a read started on AR owes len + 1 beats to the core; the R beats of the core's ID
//   pass through with the L1's ID, and after an expiry the missing beats are made up with
//   SLVERR. A write started on AW is outstanding until its completion (from B, or SLVERR after
//   an expiry) has been delivered; the completion waits while a read answer is under way, so
//   that one transaction's beats are not interleaved with another's.
// Latency: an R beat reaches the response in its cycle; a completion the cycle after its B.
// Handshakes: rsp valid/ready: an answer offered stays offered until taken (R is held by the
//   AXI master while the core's channel does not take its beat).
module ib_l2_axi_ns
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
(
    // Clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Starts: the read and the write of the head of the core's queue
    input  logic                    rd_start_i,   // AR granted to the core's read
    input  logic                    wr_start_i,   // AW granted to the core's write
    input  logic     [         7:0] len_i,        // the head's length (beats - 1)
    input  logic     [L2ReqIdW-1:0] id_i,         // the head's L1 ID
    // AXI answers of the core's ID
    input  logic                    r_valid_i,    // an R beat of the core's read
    input  logic     [        63:0] r_data_i,
    input  logic                    r_last_i,
    input  logic     [         1:0] r_resp_i,
    input  logic                    rd_expire_i,  // the read's ID expired
    input  logic                    b_valid_i,    // the B of the core's write
    input  logic     [         1:0] b_resp_i,
    input  logic                    wr_expire_i,  // the write's ID expired
    // Outstanding accesses
    output logic                    rd_out_o,     // read answer not fully delivered
    output logic                    wr_out_o,     // write completion not delivered
    // Answers toward the core's response channel
    output logic                    rsp_valid_o,
    output l2_beat_t                rsp_o,
    input  logic                    rsp_ready_i
);

  logic                     nsr_out_q;  // read outstanding (answer not fully delivered)
  logic                     nsr_exp_q;  // read expired: remaining beats are made up
  logic      [         8:0] nsr_left_q;  // beats still owed to the core
  logic      [L2ReqIdW-1:0] nsr_id_q;
  logic                     nsr_mid_q;  // some beats of the read answer delivered
  logic                     nsw_out_q;  // write outstanding
  logic                     nsw_cmp_q;  // completion owed to the core
  coh_resp_e                nsw_resp_q;
  logic      [L2ReqIdW-1:0] nsw_id_q;
  logic                     beat_out;  // a read beat delivered to the core
  logic                     cmp_out;  // the write completion delivered

  // Answer toward the core: a read beat (from R, or made up after an expiry), else the write
  // completion when no read answer is under way.
  always_comb begin
    rsp_valid_o = 1'b0;
    rsp_o       = '0;
    if (r_valid_i) begin
      rsp_valid_o = 1'b1;
      rsp_o.kind  = COH_RSP_DATA;
      rsp_o.id    = nsr_id_q;
      rsp_o.data  = r_data_i;
      rsp_o.last  = r_last_i;
      rsp_o.resp  = coh_resp_e'(r_resp_i);
    end else if (nsr_exp_q) begin
      rsp_valid_o = 1'b1;
      rsp_o.kind  = COH_RSP_DATA;
      rsp_o.id    = nsr_id_q;
      rsp_o.last  = (nsr_left_q == 9'd1);
      rsp_o.resp  = COH_SLVERR;
    end else if (nsw_cmp_q && !nsr_mid_q) begin
      rsp_valid_o = 1'b1;
      rsp_o.kind  = COH_RSP_COMP;
      rsp_o.id    = nsw_id_q;
      rsp_o.last  = 1'b1;
      rsp_o.resp  = nsw_resp_q;
    end
  end

  assign beat_out = rsp_valid_o && rsp_ready_i && (rsp_o.kind == COH_RSP_DATA);
  assign cmp_out  = rsp_valid_o && rsp_ready_i && (rsp_o.kind == COH_RSP_COMP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nsr_out_q  <= 1'b0;
      nsr_exp_q  <= 1'b0;
      nsr_left_q <= '0;
      nsr_mid_q  <= 1'b0;
      nsw_out_q  <= 1'b0;
      nsw_cmp_q  <= 1'b0;
      nsw_resp_q <= COH_OKAY;
    end else begin
      if (rd_start_i) begin
        nsr_out_q  <= 1'b1;
        nsr_left_q <= 9'(len_i) + 9'd1;
      end else if (beat_out) begin
        nsr_left_q <= nsr_left_q - 9'd1;
        nsr_mid_q  <= !rsp_o.last;
        if (nsr_left_q == 9'd1) begin
          nsr_out_q <= 1'b0;
          nsr_exp_q <= 1'b0;
        end
      end
      if (rd_expire_i) nsr_exp_q <= 1'b1;
      if (wr_start_i) nsw_out_q <= 1'b1;
      else if (cmp_out) nsw_out_q <= 1'b0;
      if (b_valid_i || wr_expire_i) begin
        nsw_cmp_q  <= 1'b1;
        nsw_resp_q <= wr_expire_i ? COH_SLVERR : coh_resp_e'(b_resp_i);
      end else if (cmp_out) begin
        nsw_cmp_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_start_i) nsr_id_q <= id_i;
    if (wr_start_i) nsw_id_q <= id_i;
  end

  assign rd_out_o = nsr_out_q;
  assign wr_out_o = nsw_out_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_rsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o)
  else $error("ib_l2_axi_ns: NoSnoop answer withdrawn");
  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_start_i && wr_start_i))
  else $error("ib_l2_axi_ns: a read and a write of one core started in one cycle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_axi_ns
