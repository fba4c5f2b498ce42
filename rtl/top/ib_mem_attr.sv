// ib_mem_attr: memory attribute page of the core-local register block (LPAGE_MEM).
// Function: Cfg.PmaRegions memory attribute regions (base, size, enable) marking blocks of AXI
//   memory non-cacheable, the retry limit of the data master's exclusive AMOs and the count of
//   its exclusive writes answered OKAY. A write of a region's configuration also loads its
//   compare mask (address bits from max(SIZE, 12) up), so the caches match a registered address
//   against registers only (ib_pkg::ib_pma_hit). Fields read back as written; the register map
//   chapter of the specification lists offsets, fields, reset values and the illegal values.
// Handshakes: page port of ib_local_regs: reg_valid_i one-cycle access, reg_rsp_o combinational
//   from registers in the same cycle (err for an unmapped offset); writes at the clock edge.
//   excl_fail_i: one pulse per failed exclusive write.
// Latency: a written value drives its output from the next cycle.
module ib_mem_attr
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic              clk_i,         // clock
    input  logic              rst_ni,        // asynchronous reset, active low
    // Page port
    input  logic              reg_valid_i,   // access this cycle
    input  ib_reg_req_t       reg_req_i,     // offset, we, be, wdata
    output ib_reg_rsp_t       reg_rsp_o,     // rdata, err (same cycle)
    // Attribute regions toward the I-cache and the D-cache (registers)
    output ib_pma_t           pma_o,
    // Exclusive accesses of the data master
    output logic        [7:0] excl_retry_o,  // EXCL_RETRY.LIMIT
    input  logic              excl_fail_i    // an exclusive write answered OKAY
);

  localparam int unsigned Regions = Cfg.PmaRegions;

  // Register offsets in the page (bytes).
  localparam logic [11:0] RegInfo = 12'h000;
  localparam logic [11:0] RegRetry = 12'h004;
  localparam logic [11:0] RegFails = 12'h008;
  localparam logic [11:0] RegPmaBase = 12'h100;  // region n: base at + 8n, configuration + 8n + 4
  localparam logic [7:0] RetryReset = 8'd15;

  // Configuration fields.
  localparam int unsigned CfgEn = 0;
  localparam int unsigned CfgSizeLsb = 8;
  localparam int unsigned CfgSizeW = 5;
  localparam logic [31:0] CfgMask = 32'h0000_1F01;
  localparam logic [31:0] BaseMask = 32'hFFFF_F000;

  if (Regions < 1 || Regions > IbPmaMax) begin : g_chk_regions
    $error("ib_mem_attr: PmaRegions %0d must be 1 to %0d", Regions, IbPmaMax);
  end
  if (Cfg.ExclMonitors > 255) begin : g_chk_mon
    $error("ib_mem_attr: ExclMonitors does not fit MEM_INFO.MONITORS");
  end

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  logic [       31:0] wmask;  // byte enables as a bit mask
  logic               wr;  // a write access this cycle
  logic               hit_info;
  logic               hit_retry;
  logic               hit_fails;
  logic [Regions-1:0] hit_base;
  logic [Regions-1:0] hit_cfg;

  assign wr        = reg_valid_i && reg_req_i.we;
  assign hit_info  = (reg_req_i.offset == RegInfo);
  assign hit_retry = (reg_req_i.offset == RegRetry);
  assign hit_fails = (reg_req_i.offset == RegFails);

  always_comb begin
    for (int unsigned n = 0; n < Regions; n++) begin
      hit_base[n] = (reg_req_i.offset == RegPmaBase + 12'(8 * n));
      hit_cfg[n]  = (reg_req_i.offset == RegPmaBase + 12'(8 * n + 4));
    end
    for (int unsigned b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.be[b]}};
    end
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] m);
    return (old & ~m) | (wdata & m);
  endfunction

  // Compare mask of a SIZE field: address bits [31:12] at or above max(SIZE, 12) are compared.
  function automatic logic [IbPmaW-1:0] size_mask(logic [CfgSizeW-1:0] size);
    logic [IbPmaW-1:0] m;
    for (int unsigned i = 0; i < IbPmaW; i++) begin
      m[i] = (32'(size) <= i + IbPmaLsb);
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic [        7:0]             retry_q;
  logic [       31:0]             fails_q;
  logic [Regions-1:0][      31:0] base_q;  // as written (BaseMask bits)
  logic [Regions-1:0][      31:0] cfg_q;  // as written (CfgMask bits)
  logic [Regions-1:0][IbPmaW-1:0] mask_q;  // compare mask of the written SIZE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q <= RetryReset;
    end else if (wr && hit_retry) begin
      retry_q <= 8'(merge(32'(retry_q), reg_req_i.wdata, wmask));
    end
  end

  // A write sets the counter; a failure counted in the same cycle is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fails_q <= '0;
    end else if (wr && hit_fails) begin
      fails_q <= merge(fails_q, reg_req_i.wdata, wmask);
    end else if (excl_fail_i) begin
      fails_q <= fails_q + 32'd1;
    end
  end

  for (genvar n = 0; n < Regions; n++) begin : g_region
    logic [31:0] cfg_d;
    assign cfg_d = merge(cfg_q[n], reg_req_i.wdata, wmask) & CfgMask;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q[n] <= '0;
        cfg_q[n]  <= '0;
        mask_q[n] <= size_mask('0);
      end else begin
        if (wr && hit_base[n]) base_q[n] <= merge(base_q[n], reg_req_i.wdata, wmask) & BaseMask;
        if (wr && hit_cfg[n]) begin
          cfg_q[n]  <= cfg_d;
          mask_q[n] <= size_mask(cfg_d[CfgSizeLsb+:CfgSizeW]);
        end
      end
    end
  end

  always_comb begin
    pma_o = '0;
    for (int unsigned n = 0; n < Regions; n++) begin
      pma_o.en[n]   = cfg_q[n][CfgEn];
      pma_o.base[n] = base_q[n][31:IbPmaLsb];
      pma_o.mask[n] = mask_q[n];
    end
  end

  assign excl_retry_o = retry_q;

  // ---------------------------------------------------------------------------------------------
  // Read (combinational from the registers)
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    reg_rsp_o     = '0;
    reg_rsp_o.err = 1'b1;
    if (hit_info) begin
      reg_rsp_o.rdata = {16'h0, 8'(Cfg.ExclMonitors), 8'(Regions)};
      reg_rsp_o.err   = 1'b0;
    end
    if (hit_retry) begin
      reg_rsp_o.rdata = 32'(retry_q);
      reg_rsp_o.err   = 1'b0;
    end
    if (hit_fails) begin
      reg_rsp_o.rdata = fails_q;
      reg_rsp_o.err   = 1'b0;
    end
    for (int unsigned n = 0; n < Regions; n++) begin
      if (hit_base[n]) begin
        reg_rsp_o.rdata = base_q[n];
        reg_rsp_o.err   = 1'b0;
      end
      if (hit_cfg[n]) begin
        reg_rsp_o.rdata = cfg_q[n];
        reg_rsp_o.err   = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_decode_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {hit_info, hit_retry, hit_fails, hit_base, hit_cfg}
  ))
  else $error("ib_mem_attr: offset decodes to more than one register");
  for (genvar n = 0; n < Regions; n++) begin : g_sva_mask
    // The compare mask always belongs to the stored SIZE (reset: SIZE 0 acts as 12).
    a_mask_of_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mask_q[n] == size_mask(
        cfg_q[n][CfgSizeLsb+:CfgSizeW]
    ))
    else $error("ib_mem_attr: region %0d compare mask differs from its SIZE", n);
  end
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(reg_valid_i))
  else $error("ib_mem_attr: reg_valid_i unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_mem_attr
