// ib_lsu_sb_sva: checker bound into every ib_lsu (ib_top_bind) on its WB stage. Occupancy: the
// WB register holds a uop only in the cycle after ME advanced one into it (the header of
// ib_lsu_wb: the uop in ME in cycle t is in WB in t + 1), so after a reset, whatever its datapath
// register kept, WB is empty until the first uop arrives. Store ownership: a WB store that owns
// the youngest speculative store-buffer entry (pushed when it left ME) finds a speculative
// entry until it commits or is flushed in WB.
module ib_lsu_sb_sva #(
    parameter int unsigned N = 2  // store-buffer entries
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         load_i,      // ME advances a valid uop into WB
    input logic         wb_valid_i,  // the WB register holds a uop
    input logic         wb_owns_i,   // ... and it is a store that owns a store-buffer entry
    input logic [N-1:0] sb_spec_i    // speculative entries of the store buffer (valid, uncommitted)
);

  // load_i of the previous cycle; no reset: during a reset the load-store unit's ME is empty
  // and load_i low, so the first edge after the reset sees 0.
  logic load_q;

  always_ff @(posedge clk_i) begin
    load_q <= load_i;
  end

  a_wb_from_me :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_valid_i |-> load_q)
  else $error("ib_lsu: the WB stage holds a uop that ME did not advance into it");

  a_wb_entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_owns_i |-> (sb_spec_i != '0))
  else $error("ib_lsu: the WB store owns a store-buffer entry, but no entry is speculative");

endmodule : ib_lsu_sb_sva
