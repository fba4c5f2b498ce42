// ib_iq: instruction queue of Cfg.IqEntries fetched instructions between the realignment
// buffer and decode, oldest at position 0, with bypass.
// Decode sees the first two of (queue entries, then the instructions extracted in this cycle):
// with an empty queue the extracted ones pass straight through. de_take_i (thermometer, subset
// of fe_valid_o) removes the first one or two. Circular buffer: extracted instructions are
// written at the tail, de_take_i only moves the head. room_o (registered state only) limits
// extraction, so the queue never overflows.
// flush_i (any redirect input) empties the queue and hides fe_valid_o in the same cycle.
// The next-cycle room outputs come in one set per number of instructions decode takes in this
// cycle (FeTakeCases), from registers and this cycle's extraction only, so that fetch selects
// with the late de_take_i instead of computing behind it; the room of the cycle after next
// comes for each number of instructions extracted next cycle, which fetch selects.
module ib_iq
  import ib_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    // From the realignment buffer
    input  logic       [1:0] ext_valid_i,               // thermometer
    input  ib_finstr_t [1:0] ext_instr_i,
    output logic       [1:0] room_o,                    // free entries, at most 2
    // Next cycle, for each number t of instructions decode takes in this cycle (combinational
    // from this cycle's extraction and flush): free entries, and whether two are free in the
    // cycle after it when k instructions (bit k, 0 to 2) are extracted next cycle
    output logic       [1:0] nx_room_o  [FeTakeCases],
    output logic       [2:0] nx_room2_o [FeTakeCases],
    // To decode
    output logic       [1:0] fe_valid_o,
    output ib_finstr_t [1:0] fe_instr_o,
    input  logic       [1:0] de_take_i
);

  localparam int unsigned Depth = Cfg.IqEntries;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(Depth);
  localparam logic [CntW-1:0] Full = CntW'(Depth);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  if (Depth < 2 || Depth > 15) begin : g_depth_err
    $error("ib_iq: Cfg.IqEntries must be from 2 to 15");
  end

  // Circular buffer: the extracted instructions are always written at the tail, and decode's
  // take only moves the head, so the late de_take_i steers no data multiplexer.
  ib_finstr_t            q_q                        [Depth];
  logic       [PtrW-1:0] head_q;  // oldest entry
  logic       [PtrW-1:0] head1_q;  // head + 1
  logic       [PtrW-1:0] tail_q;  // next free entry
  logic       [PtrW-1:0] tail1_q;  // tail + 1
  logic       [CntW-1:0] cnt_q;
  logic       [CntW-1:0] cnt_d;
  logic       [     1:0] n_ext;
  logic       [     1:0] n_take;

  assign n_ext  = {1'b0, ext_valid_i[0]} + {1'b0, ext_valid_i[1]};
  assign n_take = {1'b0, de_take_i[0]} + {1'b0, de_take_i[1]};

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] p);
    return (p == LastPtr) ? '0 : p + PtrW'(1);
  endfunction

  // Free entries of a count, at most 2.
  function automatic logic [1:0] room_of(logic [CntW-1:0] cnt);
    if (cnt <= Full - CntW'(2)) return 2'd2;
    if (cnt == Full - CntW'(1)) return 2'd1;
    return 2'd0;
  endfunction

  assign room_o = room_of(cnt_q);

  // Next cycle's room for each take count t (the count of next cycle if decode takes t now),
  // and two entries free in the cycle after it even if decode takes nothing then (next cycle's
  // fill and its extraction of k instructions). The take count t is at most the queue's entries
  // plus this cycle's extraction; the other cases are not selected.
  for (genvar t = 0; t < FeTakeCases; t++) begin : g_nx
    logic [CntW-1:0] cnt_nx;

    assign cnt_nx       = flush_i ? '0 : cnt_q + CntW'(n_ext) - CntW'(t);

    assign nx_room_o[t] = room_of(cnt_nx);

    for (genvar k = 0; k < 3; k++) begin : g_k
      assign nx_room2_o[t][k] = ({1'b0, cnt_nx} + (CntW + 1)'(k)) <= {1'b0, Full - CntW'(2)};
    end
  end

  // -----------------------------------------------------------------------------------------
  // Decode view
  // -----------------------------------------------------------------------------------------
  always_comb begin
    fe_valid_o[0] = !flush_i && ((cnt_q != '0) || ext_valid_i[0]);
    fe_valid_o[1] = !flush_i && ((cnt_q >= CntW'(2)) || ((cnt_q == CntW'(1)) && ext_valid_i[0]) ||
                                 ext_valid_i[1]);
  end

  always_comb begin
    fe_instr_o[0] = (cnt_q != '0) ? q_q[head_q] : ext_instr_i[0];
    if (cnt_q >= CntW'(2)) begin
      fe_instr_o[1] = q_q[head1_q];
    end else if (cnt_q == CntW'(1)) begin
      fe_instr_o[1] = ext_instr_i[0];
    end else begin
      fe_instr_o[1] = ext_instr_i[1];
    end
  end

  // -----------------------------------------------------------------------------------------
  // Next state
  // -----------------------------------------------------------------------------------------
  logic [PtrW-1:0] head_d;
  logic [PtrW-1:0] tail_d;

  always_comb begin
    head_d = head_q;
    if (n_take == 2'd2) begin
      head_d = ptr_inc(head1_q);
    end else if (n_take == 2'd1) begin
      head_d = head1_q;
    end
  end

  always_comb begin
    tail_d = tail_q;
    if (n_ext == 2'd2) begin
      tail_d = ptr_inc(tail1_q);
    end else if (n_ext == 2'd1) begin
      tail_d = tail1_q;
    end
  end

  always_comb begin
    if (flush_i) begin
      cnt_d = '0;
    end else begin
      cnt_d = cnt_q + CntW'(n_ext) - CntW'(n_take);
    end
  end

  // Entries: datapath (no reset). An instruction taken in the cycle it is extracted is written
  // too; the head moves past it.
  always_ff @(posedge clk_i) begin
    if (ext_valid_i[0]) begin
      q_q[tail_q] <= ext_instr_i[0];
    end
    if (ext_valid_i[1]) begin
      q_q[tail1_q] <= ext_instr_i[1];
    end
  end

  // On a flush both pointers return to entry 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q   <= '0;
      head_q  <= '0;
      head1_q <= PtrW'(1);
      tail_q  <= '0;
      tail1_q <= PtrW'(1);
    end else if (flush_i) begin
      cnt_q   <= '0;
      head_q  <= '0;
      head1_q <= PtrW'(1);
      tail_q  <= '0;
      tail1_q <= PtrW'(1);
    end else begin
      cnt_q   <= cnt_d;
      head_q  <= head_d;
      head1_q <= ptr_inc(head_d);
      tail_q  <= tail_d;
      tail1_q <= ptr_inc(tail_d);
    end
  end

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_fe_valid_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_valid_o[1] |-> fe_valid_o[0]);
  a_take_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_take_i[1] |-> de_take_i[0]);
  a_take_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (de_take_i & ~fe_valid_o) == 2'b00);
  a_ext_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ext_valid_i[1] |-> ext_valid_i[0]);
  a_ext_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) n_ext <= room_o);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q <= Full);
  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(head_q) < Depth) && (32'(tail_q) < Depth));
  // The tail is the head plus the fill, modulo Depth.
  a_ptr_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(tail_q) + Depth - 32'(head_q)) % Depth == 32'(cnt_q) % Depth);
  a_flush_hides :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> fe_valid_o == 2'b00);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_iq
