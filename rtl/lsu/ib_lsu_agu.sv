// ib_lsu_agu: EX-stage address generation of the load-store unit.
// Function: effective address rs1 + imm (one adder), and beside it the D-cache row address (set
//   index and row) from a narrow add of the low bits only (ahead of the full sum, for the
//   D-cache RAM address); region of the base register (selects the read port in EX, in parallel
//   with the adder), and for the request valids the base register's hits in the ITCM, DTCM and
//   AXI memory windows alone (balanced trees, ib_lsu_eq); region of the address, alignment
//   check, exception cause and ME action (registered by the caller into ME).
// Latency: combinational.
// Handshakes: none (combinational).
module ib_lsu_agu
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg           = IbCfgDefault,
    parameter type     dc_row_addr_t = ib_dcache_pkg::dc_row_addr_t
) (
    // Memory uop fields
    input  ib_mem_op_e           op_i,
    input  ib_mem_size_e         size_i,
    input  logic          [31:0] imm_i,
    // Base register (forwarded)
    input  logic          [31:0] rs1_i,
    // Address and its decode
    output logic          [31:0] addr_o,
    output logic          [31:0] req_addr_o,     // the same from an adder of its own (requests)
    output dc_row_addr_t         dc_row_addr_o,  // addr_o bits from 3 to the set index
    output ib_region_e           base_region_o,  // region of rs1: read port choice in EX
    output logic                 base_itcm_o,    // rs1 in the ITCM (base_region_o ITCM)
    output logic                 base_dtcm_o,    // ... in the DTCM
    output logic                 base_axim_o,    // ... in AXI memory
    output ib_region_e           region_o,       // region of the address
    output ib_mem_size_e         size_o,         // access size (word for LR, SC, AMO)
    output logic          [ 3:0] lanes_o,        // byte lanes in the 32-bit word
    // Exception and ME action
    output logic                 exc_o,
    output ib_exc_cause_e        exc_cause_o,
    output ib_lsu_kind_e         kind_o
);

  // Elaboration checks of the fields used (through ib_region).
  if ((Cfg.ItcmBytes & (Cfg.ItcmBytes - 1)) != 0 || Cfg.ItcmBytes == 0) begin : g_chk_itcm
    $error("ib_lsu_agu: ItcmBytes must be a power of two");
  end
  if ((Cfg.DtcmBytes & (Cfg.DtcmBytes - 1)) != 0 || Cfg.DtcmBytes == 0) begin : g_chk_dtcm
    $error("ib_lsu_agu: DtcmBytes must be a power of two");
  end
  if ((Cfg.ItcmBase & (Cfg.ItcmBytes - 1)) != 0 || (Cfg.DtcmBase & (Cfg.DtcmBytes - 1)) != 0)
  begin : g_chk_tcm_base
    $error("ib_lsu_agu: TCM bases must be aligned to their sizes");
  end

  // The windows do not overlap, so the hit of one window alone is its region in ib_region's
  // priority order (base_itcm_o, base_dtcm_o and base_axim_o stand for base_region_o).
  function automatic logic ib_overlap(logic [31:0] base_a, int unsigned log2_a, logic [31:0] base_b,
                                      int unsigned log2_b);
    int unsigned log2_max = (log2_a > log2_b) ? log2_a : log2_b;
    return ib_in_pow2(base_a, base_b, log2_max);
  endfunction

  localparam int unsigned ItcmLog2 = $clog2(Cfg.ItcmBytes);
  localparam int unsigned DtcmLog2 = $clog2(Cfg.DtcmBytes);

  if (ib_overlap(
          Cfg.ItcmBase, ItcmLog2, Cfg.DtcmBase, DtcmLog2
      ) || ib_overlap(
          Cfg.AxiMemBase, IbAxiMemSizeLog2, Cfg.ItcmBase, ItcmLog2
      ) || ib_overlap(
          Cfg.AxiMemBase, IbAxiMemSizeLog2, Cfg.DtcmBase, DtcmLog2
      ) || ib_overlap(
          Cfg.AxiMemBase, IbAxiMemSizeLog2, Cfg.LocalBase, IbLocalSizeLog2
      ) || ib_overlap(
          Cfg.AxiMemBase, IbAxiMemSizeLog2, Cfg.PeriphBase, IbPeriphSizeLog2
      ) || ib_overlap(
          Cfg.AxiMemBase, IbAxiMemSizeLog2, Cfg.AxiDevBase, IbAxiDevSizeLog2
      )) begin : g_chk_overlap
    $error("ib_lsu_agu: the TCM and AXI memory windows must not overlap another region");
  end

  // The D-cache row address: address bits from the 64-bit row (DcRowLsb) to the set index.
  localparam int unsigned DcRowLsb = ib_dcache_pkg::DcRowLsb;
  localparam int unsigned DcLowW = DcRowLsb + $bits(dc_row_addr_t);

  logic misaligned;
  logic is_dev_region;
  logic is_mem_region;
  logic is_atomic_region;

  // The address add: a carry tree whose levels synthesis keeps (ib_lsu_add).
  ib_lsu_add #(
      .W(32)
  ) u_add (
      .a_i  (rs1_i),
      .b_i  (imm_i),
      .sum_o(addr_o)
  );

  // The same sum of the low bits alone: its carry chain ends at the set index, so the D-cache
  // RAM address does not wait for the full adder. The byte offset in the row only carries.
  logic [DcLowW-1:0] low_sum;
  logic              unused_low_sum;

  // A copy of the add for the request addresses alone (their loads only: the multiplexers in
  // front of the TCM and D-cache request ports).
  ib_lsu_add #(
      .W(32)
  ) u_add_req (
      .a_i  (rs1_i),
      .b_i  (imm_i),
      .sum_o(req_addr_o)
  );

  ib_lsu_add #(
      .W(DcLowW)
  ) u_add_low (
      .a_i  (rs1_i[DcLowW-1:0]),
      .b_i  (imm_i[DcLowW-1:0]),
      .sum_o(low_sum)
  );

  assign dc_row_addr_o  = low_sum[DcLowW-1:DcRowLsb];
  assign unused_low_sum = ^low_sum[DcRowLsb-1:0];
  assign base_region_o  = ib_region(Cfg, rs1_i);

  ib_lsu_eq #(
      .W(32 - ItcmLog2)
  ) u_hit_itcm (
      .a_i (rs1_i[31:ItcmLog2]),
      .b_i (Cfg.ItcmBase[31:ItcmLog2]),
      .eq_o(base_itcm_o)
  );

  ib_lsu_eq #(
      .W(32 - DtcmLog2)
  ) u_hit_dtcm (
      .a_i (rs1_i[31:DtcmLog2]),
      .b_i (Cfg.DtcmBase[31:DtcmLog2]),
      .eq_o(base_dtcm_o)
  );

  ib_lsu_eq #(
      .W(32 - IbAxiMemSizeLog2)
  ) u_hit_axim (
      .a_i (rs1_i[31:IbAxiMemSizeLog2]),
      .b_i (Cfg.AxiMemBase[31:IbAxiMemSizeLog2]),
      .eq_o(base_axim_o)
  );
  assign region_o = ib_region(Cfg, addr_o);

  // LR, SC and AMOs are word accesses (RV32A has only the .W forms).
  always_comb begin
    size_o = size_i;
    if (op_i == MEM_LR || op_i == MEM_SC || op_i == MEM_AMO) size_o = SIZE_W;
  end

  assign lanes_o = ib_lsu_lanes(size_o, addr_o[1:0]);
  assign misaligned = ib_lsu_misaligned(size_o, addr_o[1:0]);

  assign is_mem_region = (region_o == REGION_ITCM) || (region_o == REGION_DTCM)
                      || (region_o == REGION_AXIMEM);
  // LR, SC and AMOs: DTCM (locked bank) and cacheable AXI memory (in the D-cache).
  assign is_atomic_region = (region_o == REGION_DTCM) || (region_o == REGION_AXIMEM);
  assign is_dev_region = (region_o == REGION_LOCAL) || (region_o == REGION_PERIPH)
                      || (region_o == REGION_AXIDEV);

  // Exception and ME action. A misaligned address takes priority over an access fault.
  always_comb begin
    exc_o       = 1'b0;
    exc_cause_o = EXC_LOAD_ACCESS;
    kind_o      = LSK_NONE;
    unique case (op_i)
      MEM_LOAD: begin
        if (misaligned) begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_LOAD_MISALIGNED;
        end else if (is_mem_region) begin
          kind_o = LSK_READ;
        end else if (is_dev_region) begin
          kind_o = LSK_DEV;
        end else begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_LOAD_ACCESS;
        end
      end
      MEM_STORE: begin
        if (misaligned) begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_STORE_MISALIGNED;
        end else if (is_mem_region) begin
          // Stores to the TCMs and to AXI memory go through the store buffer; the drain
          // routes them to the TCMs or the D-cache.
          kind_o = LSK_STORE;
        end else if (is_dev_region) begin
          kind_o = LSK_DEV;
        end else begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_STORE_ACCESS;
        end
      end
      MEM_LR: begin
        if (misaligned) begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_LOAD_MISALIGNED;
        end else if (is_atomic_region) begin
          kind_o = LSK_READ;
        end else begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_LOAD_ACCESS;
        end
      end
      MEM_SC, MEM_AMO: begin
        if (misaligned) begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_STORE_MISALIGNED;
        end else if (is_atomic_region) begin
          kind_o = (op_i == MEM_SC) ? LSK_SC : LSK_AMO;
        end else begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_STORE_ACCESS;
        end
      end
      MEM_FENCE, MEM_FENCE_I: kind_o = LSK_FENCE;
      MEM_CBO_CLEAN, MEM_CBO_FLUSH, MEM_CBO_INVAL: begin
        // A D-cache operation on AXI memory; a no-operation on every other mapped region (no
        // other region holds cached data).
        if (region_o == REGION_NONE) begin
          exc_o       = 1'b1;
          exc_cause_o = EXC_STORE_ACCESS;
        end else if (region_o == REGION_AXIMEM) begin
          kind_o = LSK_DCOP;
        end
      end
      default:                kind_o = LSK_NONE;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    logic lanes_legal;
    logic access;
    // Naturally aligned lanes: one byte, the lower or upper halfword, or the whole word.
    lanes_legal = lanes_o inside {4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100, 4'b1111};
    access      = kind_o inside {LSK_READ, LSK_STORE, LSK_DEV, LSK_AMO, LSK_SC};
    if (!$isunknown({op_i, size_i, imm_i, rs1_i})) begin
      a_lanes_legal :
      assert (!access || lanes_legal)
      else $error("ib_lsu_agu: access with byte lanes %b", lanes_o);
      a_exc_no_action :
      assert (!exc_o || (kind_o == LSK_NONE))
      else $error("ib_lsu_agu: exception with an ME action");
      a_exc_cause :
      assert (!exc_o || (exc_cause_o inside {EXC_LOAD_MISALIGNED, EXC_LOAD_ACCESS,
                                             EXC_STORE_MISALIGNED, EXC_STORE_ACCESS}))
      else $error("ib_lsu_agu: exception cause %0d", exc_cause_o);
      a_atomic_region :
      assert (!(kind_o inside {LSK_AMO, LSK_SC}) || (is_atomic_region && size_o == SIZE_W))
      else $error("ib_lsu_agu: AMO or SC outside DTCM and AXI memory or not a word");
      a_action_mapped :
      assert (!access || (region_o != REGION_NONE))
      else $error("ib_lsu_agu: access to an unmapped address");
      a_base_hits :
      assert ((base_itcm_o == (base_region_o == REGION_ITCM))
              && (base_dtcm_o == (base_region_o == REGION_DTCM))
              && (base_axim_o == (base_region_o == REGION_AXIMEM)))
      else $error("ib_lsu_agu: window hits differ from the base region %0d", base_region_o);
      a_req_addr :
      assert (req_addr_o == addr_o)
      else $error("ib_lsu_agu: request address differs from the address");
      a_row_addr :
      assert (dc_row_addr_o == addr_o[DcLowW-1:DcRowLsb])
      else $error("ib_lsu_agu: D-cache row address differs from the address");
    end
  end
`endif

endmodule : ib_lsu_agu
