// ib_l2_tag_dir: tag, line-state and directory array of one L2 bank (doc/l2.rst).
// Function: one row per set holds Ways words, each a SECDED (39,32) code word of {tag, state}
//   (state: valid, fill pending, dirty, unique, presence per core). Reads decode every way
//   (corrected tag and state, single and double error flags, syndrome); writes encode a whole
//   row. After reset the array writes every row invalid (init_busy_o) before it takes accesses.
// Latency: read data (decoded, combinational from the RAM output) the cycle after re_i; a write
//   is visible to a read issued the cycle after it (read before write in the same cycle).
// Injection: inj_arm_i flips inj_mask_i over way 0's word of the next row written, then
//   inj_done_o pulses.
module ib_l2_tag_dir
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg  = IbCfgDefault,
    localparam int unsigned Ways = Cfg.L2Ways,
    localparam int unsigned Sets = l2_sets(Cfg),
    localparam int unsigned IdxW = l2_index_w(Cfg),
    localparam int unsigned TagW = l2_tag_w(Cfg)
) (
    // Clock and reset
    input  logic                                 clk_i,        // clock
    input  logic                                 rst_ni,       // asynchronous reset, active low
    output logic                                 init_busy_o,  // rows being initialized
    // Read
    input  logic                                 re_i,         // read the row of raddr_i
    input  logic      [      IdxW-1:0]           raddr_i,      // set
    output logic      [      Ways-1:0][TagW-1:0] rtag_o,       // corrected tags
    output l2_state_t [      Ways-1:0]           rstate_o,     // corrected states
    output logic      [      Ways-1:0]           rsingle_o,    // single-bit error (corrected)
    output logic      [      Ways-1:0]           rdouble_o,    // uncorrectable error
    output logic      [      Ways-1:0][     6:0] rsyn_o,       // syndromes
    // Write (whole row)
    input  logic                                 we_i,         // write the row of waddr_i
    input  logic      [      IdxW-1:0]           waddr_i,      // set
    input  logic      [      Ways-1:0][TagW-1:0] wtag_i,       // tags
    input  l2_state_t [      Ways-1:0]           wstate_i,     // states
    // Error injection
    input  logic                                 inj_arm_i,    // flip the next row's way 0 word
    input  logic      [IbEccWordW-1:0]           inj_mask_i,   // bits flipped
    output logic                                 inj_done_o    // pulse: the flip was written
);

  localparam int unsigned StW = $bits(l2_state_t);
  localparam int unsigned RowW = Ways * L2CodeW;

  if (TagW + StW > 32) begin : g_chk_w
    $error("ib_l2_tag_dir: tag and state must fit a 32-bit word");
  end
  if (Sets < 2 || (Sets & (Sets - 1)) != 0) begin : g_chk_sets
    $error("ib_l2_tag_dir: sets per bank must be a power of two");
  end

  // ---------------------------------------------------------------------------------------------
  // Reset initialization: every row written invalid (all-zero data, a valid code word)
  // ---------------------------------------------------------------------------------------------
  logic            init_q;
  logic [IdxW-1:0] init_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q     <= 1'b1;
      init_idx_q <= '0;
    end else if (init_q) begin
      init_idx_q <= init_idx_q + IdxW'(1);
      if (init_idx_q == IdxW'(Sets - 1)) init_q <= 1'b0;
    end
  end

  assign init_busy_o = init_q;

  // ---------------------------------------------------------------------------------------------
  // Encode and write
  // ---------------------------------------------------------------------------------------------
  logic [Ways-1:0][L2CodeW-1:0] wcode;
  logic [RowW-1:0]              wrow;
  logic                         ram_we;
  logic [IdxW-1:0]              ram_waddr;
  logic                         inj_apply;

  for (genvar w = 0; w < Ways; w++) begin : g_enc
    logic [31:0] word;
    assign word = 32'({wtag_i[w], wstate_i[w]});
    ib_secded_enc u_enc (
        .data_i(word),
        .code_o(wcode[w])
    );
  end

  assign inj_apply = inj_arm_i && we_i && !init_q;

  always_comb begin
    wrow = wcode;
    if (inj_apply) wrow[L2CodeW-1:0] = wcode[0] ^ inj_mask_i;
    if (init_q) wrow = '0;
  end

  assign ram_we     = init_q || we_i;
  assign ram_waddr  = init_q ? init_idx_q : waddr_i;
  assign inj_done_o = inj_apply;

  // ---------------------------------------------------------------------------------------------
  // Array and decode
  // ---------------------------------------------------------------------------------------------
  logic [RowW-1:0] rrow;

  ib_ram_1r1w #(
      .Depth(Sets),
      .Width(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(wrow),
      .re_i   (re_i && !init_q),
      .raddr_i(raddr_i),
      .rdata_o(rrow)
  );

  for (genvar w = 0; w < Ways; w++) begin : g_dec
    logic [31:0] word;
    ib_secded_dec u_dec (
        .code_i      (rrow[w*L2CodeW+:L2CodeW]),
        .data_o      (word),
        .syndrome_o  (rsyn_o[w]),
        .single_err_o(rsingle_o[w]),
        .double_err_o(rdouble_o[w])
    );
    assign rtag_o[w]   = word[StW+:TagW];
    assign rstate_o[w] = l2_state_t'(word[StW-1:0]);
    // Bits above the tag are zero in every word written; a flip there is corrected or detected.
    logic unused_hi;
    assign unused_hi = ^word[31:StW+TagW];
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_no_access_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> !re_i && !we_i)
  else $error("ib_l2_tag_dir: access during the reset initialization");
  for (genvar w = 0; w < Ways; w++) begin : g_chk_way
    a_pend_not_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     we_i |-> !(wstate_i[w].valid && wstate_i[w].pend))
    else $error("ib_l2_tag_dir: way %0d written both valid and fill pending", w);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_tag_dir
