// ib_gshare: Cfg.GshareEntries 2-bit saturating direction counters, flop array in rows of four
// (one counter per halfword column), reset to weakly not taken.
// Lookup: combinational read of one row (the caller forms row = block xor history and selects
// the column offset xor history[1:0]); a second read port of the same kind for a double lookup.
// Training: one counter per cycle, full index, counts up when taken and down when not taken;
// the write is seen by lookups from the next cycle.
module ib_gshare
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned IdxW = $clog2(Cfg.GshareEntries),
    localparam int unsigned RowW = IdxW - 2
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Lookup (F1)
    input  logic [RowW-1:0]      lk_row_i,
    output logic [     3:0][1:0] lk_ctr_o,    // the row's four counters, by column
    // Training
    input  logic                 tr_valid_i,
    input  logic [IdxW-1:0]      tr_idx_i,
    input  logic                 tr_taken_i,
    // Second lookup (the block after the first one, for a double lookup)
    input  logic [RowW-1:0]      lk2_row_i,
    output logic [     3:0][1:0] lk2_ctr_o
);

  localparam int unsigned Rows = Cfg.GshareEntries / 4;
  localparam logic [1:0] CtrWeakNotTaken = 2'b01;
  localparam logic [1:0] CtrStrongTaken = 2'b11;
  localparam logic [1:0] CtrStrongNotTaken = 2'b00;

  if (Cfg.GshareEntries < 8 || Cfg.GshareEntries > (1 << IbGhistW) ||
      (Cfg.GshareEntries & (Cfg.GshareEntries - 1)) != 0) begin : g_entries_err
    $error("ib_gshare: Cfg.GshareEntries must be a power of two from 8 to 2**IbGhistW");
  end

  logic [3:0][1:0] ctr_q[Rows];

  assign lk_ctr_o  = ctr_q[lk_row_i];
  assign lk2_ctr_o = ctr_q[lk2_row_i];

  // Training: read-modify-write of one counter.
  logic [RowW-1:0] tr_row;
  logic [     1:0] tr_col;
  logic [     1:0] tr_old;
  logic [     1:0] tr_new;

  assign tr_row = tr_idx_i[IdxW-1:2];
  assign tr_col = tr_idx_i[1:0];
  assign tr_old = ctr_q[tr_row][tr_col];

  always_comb begin
    tr_new = tr_old;
    if (tr_taken_i && tr_old != CtrStrongTaken) begin
      tr_new = tr_old + 2'd1;
    end else if (!tr_taken_i && tr_old != CtrStrongNotTaken) begin
      tr_new = tr_old - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < Rows; r++) begin
        ctr_q[r] <= {4{CtrWeakNotTaken}};
      end
    end else if (tr_valid_i) begin
      ctr_q[tr_row][tr_col] <= tr_new;
    end
  end

endmodule : ib_gshare
