// ib_fifo: synchronous FIFO of Depth entries of type T, flop storage.
// Push side: push_valid_i/push_ready_o; push_ready_o = not full (independent of pop_ready_i).
// Pop side: pop_valid_o/pop_ready_i; pop_data_o is the oldest entry.
// Latency: FallThrough = 0: an entry pushed in cycle n can be popped from cycle n + 1 (all outputs
// come from registers). FallThrough = 1: when empty, push_data_i passes to pop_data_o in the same
// cycle (pop_valid_o follows push_valid_i combinationally) and is not stored if popped at once.
// count_o: entries held (registered). flush_i empties the FIFO and drops a push of the same cycle.
// Depth is any value >= 1: the pointers wrap by comparison with Depth - 1.
// A popped entry that is not taken stays at the output with the same data until popped or
// flushed.
module ib_fifo #(
    parameter  int unsigned Depth       = 2,
    parameter  type         T           = logic                           [31:0],
    parameter  bit          FallThrough = 1'b0,
    localparam int unsigned PtrW        = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW        = $clog2(Depth + 1)
) (
    // Clock and reset
    input  logic            clk_i,         // clock
    input  logic            rst_ni,        // asynchronous reset, active low
    input  logic            flush_i,       // drop all entries
    // Push side
    input  logic            push_valid_i,  // push_data_i is valid
    output logic            push_ready_o,  // not full
    input  T                push_data_i,   // entry to store
    // Pop side
    output logic            pop_valid_o,   // pop_data_o is valid
    input  logic            pop_ready_i,   // consumer takes pop_data_o
    output T                pop_data_o,    // oldest entry
    // Status
    output logic [CntW-1:0] count_o        // number of entries held
);

  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [CntW-1:0] Full = CntW'(Depth);

  if (Depth < 1) begin : g_depth_err
    $error("ib_fifo: Depth must be at least 1");
  end

  T                mem_q                                                                    [Depth];
  logic [PtrW-1:0] wptr_q;
  logic [PtrW-1:0] rptr_q;
  logic [CntW-1:0] count_q;
  logic            empty;
  logic            full;
  logic            push_fire;  // push handshake
  logic            pop_fire;  // pop handshake
  logic            bypass;  // fall-through: pushed and popped in the same cycle while empty
  logic            write_en;  // store push_data_i
  logic            read_en;  // remove the oldest stored entry

  assign empty        = (count_q == '0);
  assign full         = (count_q == Full);
  assign push_ready_o = !full;
  assign push_fire    = push_valid_i && push_ready_o;

  if (FallThrough) begin : g_fall_through
    assign pop_valid_o = !empty || push_valid_i;
    assign pop_data_o  = empty ? push_data_i : mem_q[rptr_q];
    assign bypass      = empty && push_fire && pop_ready_i;
  end else begin : g_registered
    assign pop_valid_o = !empty;
    assign pop_data_o  = mem_q[rptr_q];
    assign bypass      = 1'b0;
  end

  assign pop_fire = pop_valid_o && pop_ready_i;
  assign write_en = push_fire && !bypass;
  assign read_en  = pop_fire && !bypass;

  // Storage: datapath, no reset.
  always_ff @(posedge clk_i) begin
    if (write_en) begin
      mem_q[wptr_q] <= push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
    end else if (flush_i) begin
      wptr_q <= '0;
    end else if (write_en) begin
      wptr_q <= (wptr_q == LastPtr) ? '0 : wptr_q + PtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rptr_q <= '0;
    end else if (flush_i) begin
      rptr_q <= '0;
    end else if (read_en) begin
      rptr_q <= (rptr_q == LastPtr) ? '0 : rptr_q + PtrW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else if (write_en && !read_en) begin
      count_q <= count_q + CntW'(1);
    end else if (read_en && !write_en) begin
      count_q <= count_q - CntW'(1);
    end
  end

  assign count_o = count_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // Distance from the read to the write pointer, modulo Depth.
  logic [CntW:0] ptr_dist;
  assign ptr_dist = (wptr_q >= rptr_q) ? (CntW+1)'(wptr_q - rptr_q)
                                       : (CntW+1)'(Depth) + (CntW+1)'(wptr_q) - (CntW+1)'(rptr_q);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth)
  else $error("ib_fifo: count %0d above Depth %0d", count_q, Depth);
  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(wptr_q) < Depth) && (32'(rptr_q) < Depth))
  else $error("ib_fifo: pointer out of range");
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_en |-> !full)
  else $error("ib_fifo: write into a full FIFO");
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_en |-> !empty)
  else $error("ib_fifo: read from an empty FIFO");
  a_count_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   full ? (wptr_q == rptr_q) : (ptr_dist == (CntW+1)'(count_q)))
  else $error("ib_fifo: count %0d inconsistent with pointers", count_q);
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> count_q == $past(
      count_q
  ) + CntW'($past(
      write_en
  )) - CntW'($past(
      read_en
  )))
  else $error("ib_fifo: count does not follow the handshakes");
  a_pop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_o && !pop_ready_i && !flush_i |=> pop_valid_o
                   && $stable(
      pop_data_o
  ))
  else $error("ib_fifo: output entry changed before it was popped");
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {push_valid_i, pop_ready_i, flush_i}
  ))
  else $error("ib_fifo: control input unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fifo
