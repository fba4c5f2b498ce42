// ib_csr_cache: cache control CSRs mcachectl and micinval.
// Function: mcachectl holds the I-cache and D-cache enables (reset 1), starts a whole-cache
//   operation when written with a non-zero operation field (ib_cache_op_e) and reads back the
//   busy flags of both caches; micinval written with an address invalidates the I-cache line
//   holding it and reads zero. A committed FENCE.I also pulses the I-cache invalidate-all.
//   Operation codes that are not defined are ignored.
// Latency: read combinational (CSR instruction in ME); enables change at the clock edge of the
//   committed write; the operation pulses of ctl_o are registered (one cycle after the commit)
//   and last one cycle.
// Handshakes: none; the caches take a pulse in any state (a walk in progress restarts).
module ib_csr_cache
  import ib_pkg::*;
  import ib_isa_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // CSR read by the instruction in ME (address decoded here)
    input  logic          [11:0] rd_addr_i,
    output logic                 rd_hit_o,   // rd_addr_i is a cache control CSR
    output logic          [31:0] rd_data_o,
    // CSR write committed in WB
    input  logic          [11:0] wr_addr_i,
    input  logic                 we_i,
    input  logic          [31:0] wdata_i,
    // FENCE.I committed in WB
    input  logic                 fence_i_i,
    // Caches
    output ib_cache_ctl_t        ctl_o,
    input  ib_cache_sts_t        sts_i
);

  localparam int unsigned OpW = $bits(ib_cache_op_e);

  if (Cfg.CacheLineBytes != 32) begin : g_chk_line
    $error("ib_csr_cache: CacheLineBytes must be 32");
  end

  logic                ic_en_q;
  logic                dc_en_q;
  logic                wr_ctl;
  logic                wr_inval;
  ib_cache_op_e        wr_op;
  logic                ic_inval_all_d;
  logic                ic_inval_line_d;
  logic                dc_op_valid_d;
  ib_cache_op_e        dc_op_d;
  logic                ic_inval_all_q;
  logic                ic_inval_line_q;
  logic                dc_op_valid_q;
  ib_cache_op_e        dc_op_q;
  logic         [31:0] inval_addr_q;

  assign wr_ctl   = we_i && (wr_addr_i == CSR_MCACHECTL);
  assign wr_inval = we_i && (wr_addr_i == CSR_MICINVAL);
  assign wr_op    = ib_cache_op_e'(wdata_i[MCACHECTL_OP_LSB+:OpW]);

  // ---------------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    unique case (rd_addr_i)
      CSR_MCACHECTL: begin
        rd_data_o[MCACHECTL_IC_EN_BIT]   = ic_en_q;
        rd_data_o[MCACHECTL_DC_EN_BIT]   = dc_en_q;
        rd_data_o[MCACHECTL_IC_BUSY_BIT] = sts_i.ic_busy;
        rd_data_o[MCACHECTL_DC_BUSY_BIT] = sts_i.dc_busy;
      end
      CSR_MICINVAL: rd_data_o = '0;
      default:      rd_hit_o = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: operation pulses
  // ---------------------------------------------------------------------------------------------
  assign ic_inval_all_d  = fence_i_i || (wr_ctl && (wr_op == COP_IC_INVAL));
  assign ic_inval_line_d = wr_inval;
  assign dc_op_valid_d   = wr_ctl && (wr_op inside {COP_DC_CLEAN, COP_DC_INVAL, COP_DC_FLUSH});
  assign dc_op_d         = dc_op_valid_d ? wr_op : COP_NONE;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ic_en_q         <= 1'b1;
      dc_en_q         <= 1'b1;
      ic_inval_all_q  <= 1'b0;
      ic_inval_line_q <= 1'b0;
      dc_op_valid_q   <= 1'b0;
      dc_op_q         <= COP_NONE;
    end else begin
      if (wr_ctl) begin
        ic_en_q <= wdata_i[MCACHECTL_IC_EN_BIT];
        dc_en_q <= wdata_i[MCACHECTL_DC_EN_BIT];
      end
      ic_inval_all_q  <= ic_inval_all_d;
      ic_inval_line_q <= ic_inval_line_d;
      dc_op_valid_q   <= dc_op_valid_d;
      dc_op_q         <= dc_op_d;
    end
  end

  // Address of the line invalidate: datapath, loaded with its pulse.
  always_ff @(posedge clk_i) begin
    if (wr_inval) begin
      inval_addr_q <= wdata_i;
    end
  end

  always_comb begin
    ctl_o               = '0;
    ctl_o.ic_en         = ic_en_q;
    ctl_o.dc_en         = dc_en_q;
    ctl_o.ic_inval_all  = ic_inval_all_q;
    ctl_o.ic_inval_line = ic_inval_line_q;
    ctl_o.ic_inval_addr = inval_addr_q;
    ctl_o.dc_op_valid   = dc_op_valid_q;
    ctl_o.dc_op         = dc_op_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // An invalidate-all pulse follows a committed FENCE.I or mcachectl write.
  a_ic_inval_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_o.ic_inval_all |-> $past(
      fence_i_i || wr_ctl
  ));
  // A D-cache operation pulse carries a D-cache operation.
  a_dc_op_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ctl_o.dc_op_valid |-> ctl_o.dc_op inside {COP_DC_CLEAN, COP_DC_INVAL, COP_DC_FLUSH});
`endif

endmodule : ib_csr_cache
