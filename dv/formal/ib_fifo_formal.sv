// ib_fifo_formal: proof harness of ib_fifo for SymbiYosys. Inputs are free; the first cycle is
// in reset. A reference count follows the handshakes. Properties (one expression each, the
// forms that the proof flow accepts; the same properties are concurrent SVA in ib_fifo):
//   no overflow: a push is never accepted with Depth entries held, the reference count never
//   exceeds Depth; no underflow: pop_valid_o only with entries held (or a fall-through push);
//   count consistent: count_o equals the reference count, push_ready_o = (count_o < Depth).
module ib_fifo_formal #(
    parameter int unsigned Depth       = 3,
    parameter bit          FallThrough = 1'b0
) (
    input logic       clk_i,         // clock
    input logic       rst_ni,        // reset
    input logic       flush_i,       // free input
    input logic       push_valid_i,  // free input
    input logic [3:0] push_data_i,   // free input
    input logic       pop_ready_i    // free input
);

  localparam int unsigned CntW = $clog2(Depth + 1);

  logic            push_ready;
  logic            pop_valid;
  logic [     3:0] pop_data;
  logic [CntW-1:0] count;
  logic [  CntW:0] ref_count;
  logic            started = 1'b0;  // set after the first clock edge

  ib_fifo #(
      .Depth      (Depth),
      .T          (logic [3:0]),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  logic push_fire;
  logic pop_fire;
  assign push_fire = push_valid_i && push_ready;
  assign pop_fire  = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count <= '0;
    end else if (flush_i) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + (CntW + 1)'(push_fire) - (CntW + 1)'(pop_fire);
    end
  end

  logic unused_data;
  assign unused_data = ^pop_data;

  a_reset_first :
  assume property (@(posedge clk_i) started || !rst_ni);

  a_no_overflow_push :
  assert property (@(posedge clk_i) !rst_ni || !(push_fire && 32'(count) == Depth));
  a_no_overflow_count :
  assert property (@(posedge clk_i) !rst_ni || 32'(ref_count) <= Depth);
  a_no_underflow :
  assert property (@(posedge clk_i) !rst_ni || !pop_valid || count != '0
                   || (FallThrough && push_valid_i));
  a_count_consistent :
  assert property (@(posedge clk_i) !rst_ni || (CntW + 1)'(count) == ref_count);
  a_ready_consistent :
  assert property (@(posedge clk_i) !rst_ni || push_ready == (32'(count) < Depth));

endmodule : ib_fifo_formal
