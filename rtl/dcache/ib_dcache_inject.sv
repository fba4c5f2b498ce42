// ib_dcache_inject: error injection into the D-cache's RAM writes (fault collector registers).
// Function: while data_arm_i is high, the next cycle that writes a data RAM inverts mask_i over
//   the lowest-numbered half it writes (one 39-bit SECDED word: a store, SC, AMO or scrub word,
//   or word 0 of the first row of a fill); while tag_arm_i is high, the next tag write gets an
//   inverted parity bit. Each arm is used once: it flips nothing more until it falls and rises
//   again.
// Latency: combinational on the write data; data_done_o / tag_done_o one cycle after the write
//   that took the flip.
// Handshakes: arm level until the done pulse (the fault collector clears it on done).
module ib_dcache_inject
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned Ways  = Cfg.DcacheWays,
    localparam int unsigned TagEW = dc_tag_w(Cfg) + 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Injection registers
    input  logic                               data_arm_i,
    input  logic [IbEccWordW-1:0]              mask_i,        // bits inverted (check 38:32)
    input  logic                               tag_arm_i,
    output logic                               data_done_o,
    output logic                               tag_done_o,
    // Data RAM write (every way, both halves share the write data of their half)
    input  logic [      Ways-1:0][        1:0] data_we_i,
    input  logic [           1:0][DcCodeW-1:0] data_wdata_i,
    output logic [           1:0][DcCodeW-1:0] data_wdata_o,
    // Tag RAM write (bit TagEW-1 is the parity)
    input  logic [      Ways-1:0]              tag_we_i,
    input  logic [     TagEW-1:0]              tag_wdata_i,
    output logic [     TagEW-1:0]              tag_wdata_o
);

  if (IbEccWordW != DcCodeW) begin : g_chk_word
    $error("ib_dcache_inject: the injection mask must be one D-cache code word wide");
  end

  logic [1:0] half_we;  // a half of the row is written in some way
  logic [1:0] data_apply;
  logic       tag_apply;
  logic       data_used_q;
  logic       tag_used_q;
  logic       data_done_q;
  logic       tag_done_q;

  always_comb begin
    half_we = '0;
    for (int unsigned w = 0; w < Ways; w++) half_we |= data_we_i[w];
  end

  assign data_apply[0] = data_arm_i && !data_used_q && half_we[0];
  assign data_apply[1] = data_arm_i && !data_used_q && half_we[1] && !half_we[0];
  assign tag_apply     = tag_arm_i && !tag_used_q && (tag_we_i != '0);

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      data_wdata_o[h] = data_wdata_i[h] ^ (data_apply[h] ? mask_i : '0);
    end
    tag_wdata_o = tag_wdata_i ^ {tag_apply, {(TagEW - 1) {1'b0}}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_used_q <= 1'b0;
      tag_used_q  <= 1'b0;
      data_done_q <= 1'b0;
      tag_done_q  <= 1'b0;
    end else begin
      data_used_q <= data_arm_i && (data_used_q || (data_apply != '0));
      tag_used_q  <= tag_arm_i && (tag_used_q || tag_apply);
      data_done_q <= (data_apply != '0);
      tag_done_q  <= tag_apply;
    end
  end

  assign data_done_o = data_done_q;
  assign tag_done_o  = tag_done_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // One way is written per cycle, so a flipped half lands in one word.
  logic [Ways-1:0] way_we;
  for (genvar w = 0; w < Ways; w++) begin : g_way_we
    assign way_we[w] = (data_we_i[w] != '0);
  end
  a_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(way_we));
  a_data_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_done_q |-> data_used_q);
  a_tag_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_done_q |-> tag_used_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_inject
