// ib_l2_data: data array of one L2 bank (doc/l2.rst).
// Function: one word per (set, way) holds a line as eight SECDED (39,32) code words. A write
//   encodes the line (the caller may pass the code words it encoded earlier); a read decodes
//   the eight words: corrected line, per-word single and double error flags, the syndrome of the
//   first failing word.
// Latency: read data (decoded, combinational from the RAM output) the cycle after the read;
//   one access per cycle (one-port RAM).
// Injection: inj_arm_i flips inj_mask_i over word 0 of the next line written, then inj_done_o
//   pulses.
module ib_l2_data
  import ib_pkg::*;
  import ib_l2_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned Ways  = Cfg.L2Ways,
    localparam int unsigned Lines = l2_sets(Cfg) * Cfg.L2Ways,
    localparam int unsigned AddrW = $clog2(Lines)
) (
    // Clock
    input  logic                  clk_i,       // clock (no control state)
    input  logic                  rst_ni,      // asynchronous reset (assertions only)
    // Access
    input  logic                  req_i,       // access in this cycle
    input  logic                  we_i,        // write (1) or read (0)
    input  logic [     AddrW-1:0] addr_i,      // {set, way}
    input  logic [   L2LineW-1:0] wline_i,     // line written
    // Read data, the cycle after a read
    output logic [   L2LineW-1:0] rline_o,     // corrected line
    output logic [   L2Words-1:0] rsingle_o,   // word with a single-bit error
    output logic [   L2Words-1:0] rdouble_o,   // word with an uncorrectable error
    output logic [           6:0] rsyn_o,      // syndrome of the first failing word
    // Error injection
    input  logic                  inj_arm_i,   // flip the next line's word 0
    input  logic [IbEccWordW-1:0] inj_mask_i,  // bits flipped
    output logic                  inj_done_o   // pulse: the flip was written
);

  if ((Lines & (Lines - 1)) != 0) begin : g_chk_lines
    $error("ib_l2_data: lines per bank must be a power of two");
  end
  if (Ways < 2 || (Ways & (Ways - 1)) != 0) begin : g_chk_ways
    $error("ib_l2_data: L2Ways must be a power of two of at least 2");
  end

  logic [    L2Words-1:0][L2CodeW-1:0] wcode;
  logic [L2LineCodeW-1:0]              wrow;
  logic [L2LineCodeW-1:0]              rrow;
  logic                                inj_apply;

  for (genvar i = 0; i < L2Words; i++) begin : g_enc
    ib_secded_enc u_enc (
        .data_i(wline_i[32*i+:32]),
        .code_o(wcode[i])
    );
  end

  assign inj_apply  = inj_arm_i && req_i && we_i;
  assign inj_done_o = inj_apply;

  always_comb begin
    wrow = wcode;
    if (inj_apply) wrow[L2CodeW-1:0] = wcode[0] ^ inj_mask_i;
  end

  ib_ram_sp #(
      .Depth(Lines),
      .Width(L2LineCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wrow),
      .rdata_o(rrow)
  );

  logic [L2Words-1:0][6:0] syn;

  for (genvar i = 0; i < L2Words; i++) begin : g_dec
    ib_secded_dec u_dec (
        .code_i      (rrow[i*L2CodeW+:L2CodeW]),
        .data_o      (rline_o[32*i+:32]),
        .syndrome_o  (syn[i]),
        .single_err_o(rsingle_o[i]),
        .double_err_o(rdouble_o[i])
    );
  end

  // Syndrome of the lowest word with an error (zero when none).
  always_comb begin
    rsyn_o = '0;
    for (int i = L2Words - 1; i >= 0; i--) begin
      if (syn[i] != '0) rsyn_o = syn[i];
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i))
  else $error("ib_l2_data: request unknown");
  a_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("ib_l2_data: address of an access unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_l2_data
