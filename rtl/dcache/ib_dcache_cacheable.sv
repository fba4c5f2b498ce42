// ib_dcache_cacheable: cacheability of the lookup in stage L1 of the D-cache.
// Function: the cache enable of the lookup in L1 (ib_dcache_lookup dc_en_i): the CSR's enable,
//   the memory attribute regions for reads, stores, AMOs and SCs (matched on the registered L1
//   address), an AMO or SC whose refill or upgrade of the same line failed, and the drained
//   stores that stay non-cacheable after the cache was disabled (written to memory) until no
//   store older than the enable is left.
// Latency: the enable is combinational from registers (the L1 registers, the held AMO's failed
//   line, its own state flops) and dc_en_i; the non-cacheable store state is registered.
// Handshakes: none (flags of ib_dcache_ctrl's lookup pipeline).
module ib_dcache_cacheable
  import ib_pkg::*;
  import ib_dcache_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      dc_en_i,
    input  ib_pma_t                   pma_i,           // memory attribute regions
    // The lookup in L1
    input  dc_lk_kind_e               l1_kind_i,
    input  dcs_op_e                   l1_seq_op_i,     // a sequenced lookup's operation
    input  logic        [       31:0] l1_addr_i,
    // The held AMO or SC whose refill or upgrade failed (ib_dcache_held) and its line
    input  logic                      sq_ferr_i,
    input  logic        [DcLineW-1:0] sq_ferr_line_i,
    // Drained stores: a drain request, a store in L1 or waiting for its replay
    input  logic                      st_valid_i,
    input  logic                      stores_held_i,
    // Cacheability
    output logic                      l1_dc_en_o,      // the lookup in L1 is cacheable
    output logic                      st_nc_o          // drained stores are non-cacheable
);

  // Cacheability of the lookup in L1: the cache enable and, for reads, stores, AMOs and SCs,
  // the memory attribute regions, matched on the registered L1 address (registers only, beside
  // the tag compare). Cache-block operations, walks and copies act on the lines whatever the
  // regions say.
  logic l1_pma_kind;

  assign l1_pma_kind = (l1_kind_i == LK_READ) || (l1_kind_i == LK_STORE)
                    || ((l1_kind_i == LK_SEQ) && ((l1_seq_op_i == DCS_AMO)
                                                  || (l1_seq_op_i == DCS_SC)));
  // An AMO of the line whose refill (started by the AMO's earlier lookup) failed is looked up as
  // with the cache disabled: it faults at once, without another refill. So is an SC whose
  // upgrade failed or lost the line to a snoop (the reservation's line left): it fails.
  logic l1_amo_ferr;

  assign l1_amo_ferr = sq_ferr_i && (l1_kind_i == LK_SEQ)
                    && ((l1_seq_op_i == DCS_AMO) || (l1_seq_op_i == DCS_SC))
                    && (l1_addr_i[31:DcOffW] == sq_ferr_line_i);
  // A store committed while the cache was disabled is written to memory: the enable takes effect
  // for drained stores only once no store older than it is left in the store buffer or the
  // cache. The mcachectl write commits alone, after every older store, and a committed store
  // requests the drain from the next cycle, so the older stores are those requested or held in
  // the last disabled cycle (st_pend_q) and those behind them without a gap. From a cycle with
  // dc_en_i low, drained stores stay non-cacheable (st_nc_q) while such stores are left: past
  // the first enabled cycle only if a store was pending in the last disabled one, then until a
  // cycle with no drain request and no store in L1 or waiting for its replay. Younger stores
  // drained before that are non-cacheable too (memory and a cached line of theirs take them).
  logic st_nc_q;
  logic st_pend_q;  // a drain request or a held store in the cycle before
  logic st_dis_q;  // the cache was disabled in the cycle before
  logic st_nc_keep;

  assign st_nc_keep = (st_valid_i || stores_held_i) && !(st_dis_q && !st_pend_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_nc_q   <= 1'b0;
      st_pend_q <= 1'b0;
      st_dis_q  <= 1'b0;
    end else begin
      st_nc_q   <= !dc_en_i || (st_nc_q && st_nc_keep);
      st_pend_q <= st_valid_i || stores_held_i;
      st_dis_q  <= !dc_en_i;
    end
  end

  // Looked up as with the cache disabled: the AMO or SC above, or such a store.
  logic l1_uc_only;

  assign l1_uc_only = l1_amo_ferr || ((l1_kind_i == LK_STORE) && st_nc_q);
  assign l1_dc_en_o = dc_en_i && !(l1_pma_kind && ib_pma_hit(pma_i, l1_addr_i)) && !l1_uc_only;
  assign st_nc_o    = st_nc_q;

endmodule : ib_dcache_cacheable
