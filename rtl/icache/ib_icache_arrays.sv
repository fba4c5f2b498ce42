// ib_icache_arrays: tag and data RAMs of the I-cache. Per way: two copies of the tag RAM and the
// data RAM split in two halves (words 0-3 and words 4-7 of the line), each an ib_ram_sp.
// Tag entry: [TagW-1:0] tag, [TagW] valid, [TagW+1] even parity over valid and tag. Data entry:
// the whole 32-byte line, word k in [32k+31:32k], its even parity in bit 256 + k (each half RAM
// holds its four words and their parity bits).
// One action per cycle, chosen by the unit: a read of every way (both tag copies, and data when
// data_rd_i) at index_i, or a write of the ways in tag_we_i (both copies; entry built from
// wr_tag_i and wr_valid_i) and data_we_i (both halves; from wr_line_i) at index_i. With nxt_i a
// read takes the second tag copy and the lower data half at set index_i + 1 (the next line), so
// that the last block of a line and the first block of the next line are read in one cycle.
// Parity is generated here; tag_flip_i inverts the parity bit of the tag entries written.
// Latency: read data on the outputs the cycle after the read, held until the next read (the RAM
// wrappers' contract).
module ib_icache_arrays
  import ib_pkg::*;
  import ib_icache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg     = IbCfgDefault,
    localparam int unsigned Ways    = Cfg.IcacheWays,
    localparam int unsigned Sets    = ic_sets(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned IndexW  = ic_index_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned TagW    = ic_tag_w(Cfg.IcacheBytes, Cfg.IcacheWays),
    localparam int unsigned TagEntW = TagW + 2
) (
    // Clock
    input logic clk_i,  // clock (the RAMs hold no control state)
    // Access of this cycle
    input logic rd_i,  // read every way's tag entries
    input logic data_rd_i,  // with rd_i: read every way's data too
    input logic nxt_i,  // with rd_i: second tag copy and lower data half at index_i + 1
    input logic [Ways-1:0] tag_we_i,  // write the tag entries of these ways
    input logic [Ways-1:0] data_we_i,  // write the data entries of these ways
    input logic [IndexW-1:0] index_i,  // set
    input logic [TagW-1:0] wr_tag_i,  // tag written
    input logic wr_valid_i,  // valid bit written
    input logic [IcLineW-1:0] wr_line_i,  // line written
    // Read data (cycle after the read)
    output logic [Ways-1:0][TagEntW-1:0] tag_rdata_o,  // raw tag entries, first copy
    output logic [Ways-1:0][TagEntW-1:0] tag2_rdata_o,  // second copy (next set after nxt_i)
    output logic [Ways-1:0][IcDataEntW-1:0] data_rdata_o,  // data entries (see nxt_i)
    // Error injection
    input logic tag_flip_i  // with tag_we_i: write the tag parity bit inverted
);

  localparam int unsigned HalfW = IcLineW / 2;  // data bits of a half line
  localparam int unsigned HalfWords = IcWords / 2;
  localparam int unsigned HalfEntW = HalfW + HalfWords;  // half RAM entry: words and parity

  if (Sets < 2) begin : g_sets_err
    $error("ib_icache_arrays: fewer than two sets");
  end

  // Entries written: parity generated from the write data.
  logic [TagEntW-1:0] tag_wentry;
  logic               tag_wpar;
  logic [IcWords-1:0] data_wpar;
  logic [ IndexW-1:0] index_nxt;  // next set (wraps at the last one)
  logic [ IndexW-1:0] index_lo;  // set of the second tag copy and the lower data half

  ib_parity #(
      .Width(TagW + 1)
  ) u_tag_wpar (
      .data_i  ({wr_valid_i, wr_tag_i}),
      .parity_o(tag_wpar)
  );

  for (genvar k = 0; k < IcWords; k++) begin : g_wpar
    ib_parity #(
        .Width(32)
    ) u_par (
        .data_i  (wr_line_i[32*k+:32]),
        .parity_o(data_wpar[k])
    );
  end

  assign tag_wentry = {tag_wpar ^ tag_flip_i, wr_valid_i, wr_tag_i};
  assign index_nxt  = index_i + IndexW'(1);
  assign index_lo   = (rd_i && nxt_i) ? index_nxt : index_i;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic                tag_req;
    logic                data_req;
    logic [HalfEntW-1:0] lo_wentry;
    logic [HalfEntW-1:0] hi_wentry;
    logic [HalfEntW-1:0] lo_rentry;
    logic [HalfEntW-1:0] hi_rentry;

    assign tag_req   = rd_i || tag_we_i[w];
    assign data_req  = (rd_i && data_rd_i) || data_we_i[w];
    assign lo_wentry = {data_wpar[HalfWords-1:0], wr_line_i[HalfW-1:0]};
    assign hi_wentry = {data_wpar[IcWords-1:HalfWords], wr_line_i[IcLineW-1:HalfW]};

    ib_ram_sp #(
        .Depth(Sets),
        .Width(TagEntW)
    ) u_tag (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (tag_we_i[w]),
        .addr_i (index_i),
        .wdata_i(tag_wentry),
        .rdata_o(tag_rdata_o[w])
    );

    ib_ram_sp #(
        .Depth(Sets),
        .Width(TagEntW)
    ) u_tag2 (
        .clk_i  (clk_i),
        .req_i  (tag_req),
        .we_i   (tag_we_i[w]),
        .addr_i (index_lo),
        .wdata_i(tag_wentry),
        .rdata_o(tag2_rdata_o[w])
    );

    ib_ram_sp #(
        .Depth(Sets),
        .Width(HalfEntW)
    ) u_data_lo (
        .clk_i  (clk_i),
        .req_i  (data_req),
        .we_i   (data_we_i[w]),
        .addr_i (index_lo),
        .wdata_i(lo_wentry),
        .rdata_o(lo_rentry)
    );

    ib_ram_sp #(
        .Depth(Sets),
        .Width(HalfEntW)
    ) u_data_hi (
        .clk_i  (clk_i),
        .req_i  (data_req),
        .we_i   (data_we_i[w]),
        .addr_i (index_i),
        .wdata_i(hi_wentry),
        .rdata_o(hi_rentry)
    );

    // Back into the entry layout: words 0-3, words 4-7, parity of words 0-3, of words 4-7.
    assign data_rdata_o[w] = {
      hi_rentry[HalfEntW-1:HalfW],
      lo_rentry[HalfEntW-1:HalfW],
      hi_rentry[HalfW-1:0],
      lo_rentry[HalfW-1:0]
    };
  end

`ifndef SYNTHESIS
  a_one_action :
  assert property (@(posedge clk_i) !(rd_i && ((tag_we_i != '0) || (data_we_i != '0))))
  else $error("ib_icache_arrays: read and write in one cycle");
  a_data_with_tag :
  assert property (@(posedge clk_i) (data_we_i & ~tag_we_i) == '0)
  else $error("ib_icache_arrays: data written without its tag");
  a_flip_with_write :
  assert property (@(posedge clk_i) tag_flip_i |-> (tag_we_i != '0))
  else $error("ib_icache_arrays: parity flip without a tag write");
  a_nxt_with_read :
  assert property (@(posedge clk_i) nxt_i |-> rd_i && data_rd_i)
  else $error("ib_icache_arrays: next-set read without a data read");
  a_ctrl_known :
  assert property (@(posedge clk_i) !$isunknown({rd_i, nxt_i, tag_we_i, data_we_i, tag_flip_i}))
  else $error("ib_icache_arrays: control unknown");
`endif

endmodule : ib_icache_arrays
