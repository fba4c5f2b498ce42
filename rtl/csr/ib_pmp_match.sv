// ib_pmp_match: PMP match vector of one address against every decoded entry.
// Function: per entry, in parallel: NA4 and NAPOT ((w ^ addr) & care) == 0, TOR
//   addr[i-1] <= w < addr[i] (0 for entry 0), OFF never; w = address bits 33:2 with bits 33:32
//   zero (32-bit physical addresses). One comparator level: no priority logic here.
// Latency: combinational. Handshakes: none.
module ib_pmp_match
  import ib_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned NumPmp = Cfg.PmpRegions,
    localparam int unsigned PmpW   = (NumPmp > 0) ? NumPmp : 1
) (
    input  ib_pmp_entry_t [PmpW-1:0] entry_i,  // decoded entries
    input  logic          [    31:0] addr_i,   // byte address
    output logic          [PmpW-1:0] match_o   // entry i matches
);

  if (NumPmp > PmpMaxEntries) begin : g_chk_pmp
    $error("ib_pmp_match: PmpRegions must be 0..%0d", PmpMaxEntries);
  end

  logic [31:0] w;  // address bits 33:2
  logic [ 1:0] unused_byte;  // the byte within the granule is not compared

  assign w           = {2'b00, addr_i[31:2]};
  assign unused_byte = addr_i[1:0];

  for (genvar i = 0; i < PmpW; i++) begin : g_entry
    logic tor_hit;
    logic pow2_hit;

    // TOR: the lower bound of entry 0 is address 0.
    if (i == 0) begin : g_tor0
      assign tor_hit = w < entry_i[i].addr;
    end else begin : g_tor
      assign tor_hit = (w >= entry_i[i-1].addr) && (w < entry_i[i].addr);
    end

    assign pow2_hit = ((w ^ entry_i[i].addr) & entry_i[i].care) == '0;

    always_comb begin
      unique case (entry_i[i].mode)
        PMP_TOR:            match_o[i] = tor_hit;
        PMP_NA4, PMP_NAPOT: match_o[i] = pow2_hit;
        default:            match_o[i] = 1'b0;
      endcase
      if (i >= NumPmp) match_o[i] = 1'b0;
    end
  end

endmodule : ib_pmp_match
