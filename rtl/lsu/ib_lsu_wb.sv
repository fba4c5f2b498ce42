// ib_lsu_wb: WB stage of the load-store unit.
// Function: the WB register of the memory uop (loaded when ME advances), the load result
//   (ib_lsu_align: byte, halfword or word select and extension; SC: the failure flag), the
//   exception, the retirement memory fields, the store-buffer commit and flush of the WB store,
//   and the reservation set of a committing LR.
// Latency: outputs are combinational from the WB register and the core's commit inputs of the
//   same cycle; the uop in ME in cycle t is in WB in t+1.
// Handshakes: none (load_i registers the ME uop; the core commits or kills it in WB).
module ib_lsu_wb
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // ME uop, registered when ME advances (load_i)
    input  logic                         load_i,          // ME advances with a valid uop, no flush
    input  ib_lsu_kind_e                 kind_i,          // ME action
    input  ib_mem_op_e                   op_i,
    input  ib_mem_size_e                 size_i,
    input  logic                         unsigned_i,
    input  logic          [        31:0] addr_i,          // effective address
    input  logic          [         3:0] lanes_i,         // byte lanes in the 32-bit word
    input  logic          [        31:0] rdata_i,         // load word, device data or AMO old word
    input  logic          [        31:0] wdata_i,         // store data or AMO new word
    input  logic                         exc_i,           // exception found in EX or ME
    input  ib_exc_cause_e                cause_i,
    input  logic                         sc_fail_i,       // the SC failed
    input  logic                         performed_i,     // device access, AMO or SC write done
    input  logic                         sb_push_i,       // the store enters the store buffer
    input  logic                         dma_hit_i,       // a DMA write hit the granule while in ME
    // Core WB stage
    input  logic                         flush_i,
    input  logic                         wb_valid_i,
    input  logic                         wb_commit_i,
    output logic                         wb_exc_o,
    output ib_exc_cause_e                wb_exc_cause_o,
    output logic          [        31:0] wb_exc_tval_o,
    output logic          [        31:0] wb_result_o,
    output logic                         wb_noint_o,
    // Retirement memory fields
    output logic                         wb_mem_valid_o,
    output logic                         wb_mem_we_o,
    output logic          [        31:0] wb_mem_addr_o,
    output logic          [         3:0] wb_mem_be_o,
    output logic          [        31:0] wb_mem_wdata_o,
    output logic          [        31:0] wb_mem_rdata_o,
    // Store buffer: commit or free the WB store's speculative entry
    output logic                         sb_commit_o,
    output logic                         sb_flush_o,
    // Reservation: a committing LR sets it
    input  logic                         resv_dma_hit_i,  // a DMA write hits the WB granule now
    output logic                         resv_set_o,
    output logic                         resv_set_ok_o,
    output logic          [ResvTagW-1:0] resv_tag_o       // granule of the WB uop
);

  // The WB stage has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------------------------
  // WB register
  // ---------------------------------------------------------------------------------------------
  logic                 vld_q;
  logic                 sb_q;  // the WB store owns the youngest speculative entry
  ib_mem_op_e           op_q;
  ib_mem_size_e         size_q;
  logic                 unsigned_q;
  logic          [31:0] addr_q;
  logic          [ 3:0] lanes_q;
  logic          [31:0] rdata_q;
  logic          [31:0] wdata_q;
  logic                 exc_q;
  ib_exc_cause_e        cause_q;
  logic                 memv_q;  // a memory access is reported (without exception)
  logic                 we_q;  // it writes
  logic                 rd_q;  // it returns read data
  logic                 noint_q;
  logic                 sc_fail_q;
  logic                 dma_hit_q;

  // Retirement classification of the ME action.
  logic                 dev_load;
  logic                 memv_d;
  logic                 we_d;
  logic                 rd_d;
  logic                 noint_d;

  always_comb begin
    dev_load = (kind_i == LSK_DEV) && (op_i != MEM_STORE);
    memv_d   = (kind_i == LSK_READ) || (kind_i == LSK_STORE) || (kind_i == LSK_DEV)
            || (kind_i == LSK_AMO) || ((kind_i == LSK_SC) && !sc_fail_i);
    we_d     = (kind_i == LSK_STORE) || ((kind_i == LSK_DEV) && !dev_load)
            || (kind_i == LSK_AMO) || ((kind_i == LSK_SC) && !sc_fail_i);
    rd_d = (kind_i == LSK_READ) || dev_load || (kind_i == LSK_AMO);
    noint_d = performed_i && ((kind_i == LSK_DEV) || (kind_i == LSK_AMO) || (kind_i == LSK_SC));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vld_q <= 1'b0;
    end else begin
      vld_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      op_q       <= op_i;
      size_q     <= size_i;
      unsigned_q <= unsigned_i;
      addr_q     <= addr_i;
      lanes_q    <= lanes_i;
      rdata_q    <= rdata_i;
      wdata_q    <= wdata_i;
      exc_q      <= exc_i;
      cause_q    <= cause_i;
      memv_q     <= memv_d;
      we_q       <= we_d;
      rd_q       <= rd_d;
      sb_q       <= sb_push_i;
      noint_q    <= noint_d;
      sc_fail_q  <= sc_fail_i;
      dma_hit_q  <= dma_hit_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Result, exception and retirement fields
  // ---------------------------------------------------------------------------------------------
  logic [31:0] aligned;
  logic [31:0] mask;

  ib_lsu_align u_align (
      .word_i    (rdata_q),
      .offset_i  (addr_q[1:0]),
      .size_i    (size_q),
      .unsigned_i(unsigned_q),
      .result_o  (aligned)
  );

  always_comb begin
    if (op_q == MEM_SC) wb_result_o = {31'd0, sc_fail_q};
    else if (rd_q) wb_result_o = aligned;
    else wb_result_o = '0;
  end

  assign mask           = ib_lsu_bytemask(lanes_q);
  assign wb_exc_o       = vld_q && exc_q;
  assign wb_exc_cause_o = cause_q;
  assign wb_exc_tval_o  = addr_q;
  assign wb_noint_o     = vld_q && noint_q;
  assign wb_mem_valid_o = vld_q && memv_q && !exc_q;
  assign wb_mem_we_o    = wb_mem_valid_o && we_q;
  assign wb_mem_addr_o  = addr_q;
  assign wb_mem_be_o    = lanes_q;
  assign wb_mem_wdata_o = we_q ? (wdata_q & mask) : '0;
  assign wb_mem_rdata_o = rd_q ? (rdata_q & mask) : '0;
  assign resv_tag_o     = addr_q[31-:ResvTagW];

  // ---------------------------------------------------------------------------------------------
  // Store commit and reservation set
  // ---------------------------------------------------------------------------------------------
  // Speculative entries are freed by a flush, or when the WB store does not commit (an older
  // slot trapped or an interrupt was taken: everything younger is dead as well).
  assign sb_commit_o    = vld_q && sb_q && wb_valid_i && wb_commit_i;
  assign sb_flush_o     = flush_i || (vld_q && sb_q && !(wb_valid_i && wb_commit_i));

  // An LR that commits replaces the reservation; it is valid unless a DMA write hit the granule
  // since the LR's read.
  assign resv_set_o     = vld_q && (op_q == MEM_LR) && !exc_q && wb_valid_i && wb_commit_i;
  assign resv_set_ok_o  = !dma_hit_q && !resv_dma_hit_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A committing store to memory owns a store-buffer entry (device stores have performed
  // their access instead).
  a_store_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vld_q && wb_valid_i && wb_commit_i && (op_q == MEM_STORE) && !exc_q && !noint_q |-> sb_q);
  // Only a store owns an entry.
  a_entry_is_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vld_q && sb_q |-> (op_q == MEM_STORE));
  // A reported access has no exception and its lanes are set.
  a_mem_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_mem_valid_o |-> (lanes_q != '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_wb
