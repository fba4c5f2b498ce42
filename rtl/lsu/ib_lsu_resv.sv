// ib_lsu_resv: LR/SC reservation of the load-store unit.
// Function: one reservation (valid bit and 32-byte granule). Replaced by a committing LR (valid
//   unless a DMA write hit its granule since its read); cleared by any SC, by a trap or return
//   (trap_clear_i) and by a DMA write into the granule. Gives the SC
//   check (valid, same granule, no DMA write into it reported in this cycle; for a DTCM SC
//   without the D-cache eviction term, which cannot hit a DTCM granule) and compares DMA
//   writes with the granules of the LR in ME and in WB. A D-cache eviction clears a
//   reservation on its line; one after a tag parity error (only the set known) clears a
//   reservation in AXI memory whose line falls in that set. The eviction pulse is registered
//   here first (it is combinational from the D-cache lookup's victim choice): the checks see an
//   eviction one cycle after the D-cache made it, and until the clear lands they count it
//   themselves, so an SC checked in any later cycle fails.
// Latency: a set or DMA clear is visible in the next cycle, an eviction clear in the second;
//   the checks are combinational from registers and the DMA write input.
// Handshakes: none.
module ib_lsu_resv
  import ib_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // An LR commits: the reservation becomes its granule, valid when set_ok_i (no DMA write into
    // the granule since its read)
    input  logic                set_i,
    input  logic                set_ok_i,
    input  logic [ResvTagW-1:0] set_tag_i,
    // Clears
    input  logic                sc_clear_i,      // an SC completed
    input  logic                trap_clear_i,    // trap, MRET, MNRET
    input  logic                dma_wr_valid_i,  // the AXI slave wrote a TCM word
    input  logic [ResvTagW-1:0] dma_tag_i,
    // SC check
    input  logic [ResvTagW-1:0] sc_tag_i,
    output logic                sc_ok_o,
    // ... the same without this cycle's DMA write, and that write hits the reservation
    output logic                sc_ok_early_o,
    output logic                sc_dma_o,
    // SC check of a DTCM SC: the same without the D-cache eviction term (the D-cache holds only
    // AXI memory lines, so an eviction never hits a DTCM granule); no path from the D-cache
    // lookup into the DTCM write of the SC
    output logic                sc_ok_tcm_o,
    // DMA writes into the granule of the uop in ME and in WB (LR tracking)
    input  logic [ResvTagW-1:0] me_tag_i,
    output logic                me_dma_hit_o,
    input  logic [ResvTagW-1:0] wb_tag_i,
    output logic                wb_dma_hit_o,
    // Status
    output logic                valid_o,
    // A line left the D-cache (eviction, maintenance): clears a reservation on its granule
    input  logic                evict_valid_i,
    input  logic [ResvTagW-1:0] evict_tag_i,
    input  logic                evict_set_i,     // only the set (index bits) of the tag is known
    // A cache-block operation on the granule of the uop in ME (me_tag_i) starts; a whole D-cache
    // operation commits (clears a reservation in AXI memory)
    input  logic                cbo_clear_i,
    input  logic                dcop_clear_i
);


  // D-cache set index bits of a granule tag (the granule is the D-cache line).
  localparam int unsigned DcIndexW = ib_dcache_pkg::dc_index_w(Cfg);

  if (ResvGranuleLog2 != ib_dcache_pkg::DcOffW || DcIndexW >= ResvTagW) begin : g_chk_granule
    $error("ib_lsu_resv: the reservation granule must be the D-cache line");
  end

  logic                valid_q;
  logic                valid_d;
  logic [ResvTagW-1:0] tag_q;
  logic                dma_hit_resv;

  // The eviction of the last cycle. An eviction in the cycle an SC is checked is not seen by the
  // check: the SC's own lookup comes later and finds the line gone (the D-cache fails an SC that
  // misses), so the D-cache lookup has no path into the SC request or the interrupt decision.
  logic                evict_valid_q;
  logic [ResvTagW-1:0] evict_tag_q;
  logic                evict_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= 1'b0;
    end else begin
      evict_valid_q <= evict_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_valid_i) begin
      evict_tag_q <= evict_tag_i;
      evict_set_q <= evict_set_i;
    end
  end

  // An eviction hits a granule: the same line, or (only the set known) a line of AXI memory in
  // the same set.
  function automatic logic evict_hit(logic [ResvTagW-1:0] t);
    if (!evict_valid_q) return 1'b0;
    if (!evict_set_q) return evict_tag_q == t;
    return (evict_tag_q[DcIndexW-1:0] == t[DcIndexW-1:0]) && ib_in_pow2(
        {t, ResvGranuleLog2'(0)}, Cfg.AxiMemBase, IbAxiMemSizeLog2
    );
  endfunction

  // The DMA write's granule against the reservation's: a balanced compare (ib_lsu_eq), the DMA
  // address being late in the cycle (it reaches the SC request).
  logic dma_eq_resv;
  logic dma_wr_resv;  // this cycle's DMA write hits the reservation's granule

  ib_lsu_eq #(
      .W(ResvTagW)
  ) u_dma_eq (
      .a_i (dma_tag_i),
      .b_i (tag_q),
      .eq_o(dma_eq_resv)
  );

  assign dma_wr_resv   = dma_wr_valid_i && dma_eq_resv;
  // A D-cache eviction of the granule counts as a DMA write into it (the line is the granule).
  assign dma_hit_resv  = dma_wr_resv || evict_hit(tag_q);
  assign me_dma_hit_o  = (dma_wr_valid_i && (dma_tag_i == me_tag_i)) || evict_hit(me_tag_i);
  assign wb_dma_hit_o  = (dma_wr_valid_i && (dma_tag_i == wb_tag_i)) || evict_hit(wb_tag_i);

  assign sc_ok_o       = valid_q && (sc_tag_i == tag_q) && !dma_hit_resv;
  assign sc_ok_early_o = valid_q && (sc_tag_i == tag_q) && !evict_hit(tag_q);
  assign sc_dma_o      = dma_wr_resv;
  assign sc_ok_tcm_o   = valid_q && (sc_tag_i == tag_q) && !dma_wr_resv;
  assign valid_o       = valid_q;

  logic maint_clear;

  assign maint_clear = (cbo_clear_i && (me_tag_i == tag_q)) || (dcop_clear_i && ib_in_pow2(
      {tag_q, ResvGranuleLog2'(0)}, Cfg.AxiMemBase, IbAxiMemSizeLog2
  ));

  // A clear in the same cycle as a set wins; a DMA write into the granule clears it.
  always_comb begin
    valid_d = valid_q;
    if (trap_clear_i || sc_clear_i || maint_clear) valid_d = 1'b0;
    else if (set_i) valid_d = set_ok_i;
    else if (dma_hit_resv) valid_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_i) tag_q <= set_tag_i;
  end

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // An LR commit and an SC completion never fall in the same cycle (both issue alone).
  a_set_xor_sc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(set_i && sc_clear_i));
  // The D-cache evicts only AXI memory lines, so the two SC checks differ only for a granule
  // there (sc_ok_tcm_o is used for DTCM SCs alone). A set-only eviction (tag parity error) has a
  // tag built from the flipped bits.
  logic evict_full;
  assign evict_full = evict_valid_i && !evict_set_i;
  a_evict_in_aximem :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_full |-> ib_in_pow2(
      {evict_tag_i, ResvGranuleLog2'(0)}, Cfg.AxiMemBase, IbAxiMemSizeLog2
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_resv
