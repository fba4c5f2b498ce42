// ib_periph_sva: protocol checker for the peripheral port of ib_top.
// Checks, after reset: no X on req and rvalid, nor on the request payload while req; a request
// is a single cycle and there is at most one access outstanding (a new request only in or after
// the cycle of the previous response); no response without an outstanding request; read data
// and error known with a response. Response timeout (Timeout cycles, ib_top's peripheral
// timeout): a request without a response in the Timeout cycles that follow it has timed out
// (a response in the last of them is a normal one); its late response is then legal, and until
// it comes there is no new request (ib_top answers new accesses without a bus cycle).
module ib_periph_sva #(
    parameter string       Name    = "periph",
    parameter int unsigned Timeout = 0          // response timeout in cycles (0: none)
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        req,
    input logic        we,
    input logic [31:0] addr,
    input logic [ 3:0] be,
    input logic [31:0] wdata,
    input logic        rvalid,
    input logic [31:0] rdata,
    input logic        err
);

  logic        outstanding_q;  // a request has not been answered yet
  logic        read_q;  // the outstanding request is a read
  logic [31:0] age_q;  // cycles since the outstanding request (1 in the cycle after it)
  logic        expire;  // no response in the last cycle of the timeout
  logic        late_q;  // a timed-out request's response has not come yet

  assign expire = outstanding_q && !rvalid && Timeout != 0 && age_q >= Timeout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
      read_q        <= 1'b0;
      age_q         <= '0;
      late_q        <= 1'b0;
    end else begin
      if (req) begin
        outstanding_q <= 1'b1;
        read_q        <= !we;
        age_q         <= 32'd1;
      end else if (expire || (rvalid && outstanding_q)) begin
        outstanding_q <= 1'b0;
      end else if (outstanding_q) begin
        age_q <= age_q + 32'd1;
      end
      if (expire) late_q <= 1'b1;
      else if (rvalid && late_q) late_q <= 1'b0;
    end
  end

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({req, rvalid}))
  else $error("%s: X on req or rvalid", Name);
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req |-> !$isunknown({we, addr, be}))
  else $error("%s: X on the request", Name);
  a_wdata_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req && we |-> !$isunknown(wdata))
  else $error("%s: X on write data", Name);
  a_be_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req |-> be != 4'b0000)
  else $error("%s: request without byte enables", Name);
  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req |-> !outstanding_q || rvalid)
  else $error("%s: request while another is outstanding", Name);
  a_no_spurious_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> outstanding_q || late_q)
  else $error("%s: response without an outstanding request", Name);
  a_no_req_while_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req |-> !late_q)
  else $error("%s: request while a timed-out access's response is still to come", Name);
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> !$isunknown(
      err
  ) && (!read_q || err || !$isunknown(
      rdata
  )))
  else $error("%s: X on the response", Name);

endmodule : ib_periph_sva
