// ib_axi_excl_mon: exclusive access monitors of the TCM slave port (AXI4 exclusive accesses).
// Function: Cfg.ExclMonitors monitors; AXI ID i uses monitor i mod ExclMonitors (the ID's low
//   bits), which holds the full ID, the 32-byte granule and a size class (64- or 128-byte
//   region for a larger exclusive). A legal exclusive read sets its ID's monitor (set_*), taking
//   it from any other ID mapped onto it; chk_ok_o tells whether an exclusive write of chk_id_i
//   to the region finds its monitor holding and no core write to the region was granted in the
//   last cycle. Every write beat of the slave granted to a TCM (clr_*) and every core write into
//   either TCM (core_wr_*) clears the monitors whose region covers its 64-bit word; a set wins
//   over a clear in the same cycle. Reset clears all monitors.
// Latency: set and clear take effect in the next cycle; core writes are registered first and
//   clear one cycle later, and chk_ok_o sees the registered ones at once, so a check in cycle t
//   sees every write granted before t.
// Combinational: chk_ok_o from chk_* and registers (no other input).
module ib_axi_excl_mon
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter int unsigned NumClr = 2,  // slave write clear ports
    parameter int unsigned NumCwr = 3,  // core write ports (data ITCM, data DTCM, drain)
    localparam int unsigned IdW = Cfg.AxiIdWidth,
    localparam int unsigned NumMon = Cfg.ExclMonitors
) (
    // Clock and reset
    input  logic                    clk_i,            // clock
    input  logic                    rst_ni,           // asynchronous reset, active low
    // Set by a legal exclusive read
    input  logic                    set_valid_i,      // set the monitor of set_id_i
    input  logic [   IdW-1:0]       set_id_i,         // AXI ID
    input  logic [      31:5]       set_addr_i,       // first granule of the region
    input  logic [       1:0]       set_xmask_i,      // region bits 6:5 ignored (64/128 bytes)
    // Check of an exclusive write (combinational)
    input  logic [   IdW-1:0]       chk_id_i,         // AXI ID
    input  logic [      31:5]       chk_addr_i,       // first granule of the region
    input  logic [       1:0]       chk_xmask_i,      // size class of the region
    output logic                    chk_ok_o,         // the ID's monitor holds this region
    // Slave write beats (from registers)
    input  logic [NumClr-1:0]       clr_valid_i,      // a write beat to the word below
    input  logic [NumClr-1:0][31:5] clr_addr_i,       // its granule
    // Core writes into the TCMs (granted in this cycle; registered here)
    input  logic [NumCwr-1:0]       core_wr_valid_i,  // a core write was granted
    input  logic [NumCwr-1:0][31:5] core_wr_addr_i    // its granule
);

  localparam int unsigned IdxW = (NumMon > 1) ? $clog2(NumMon) : 1;

  // Elaboration checks of the fields used.
  if (NumMon < 1 || (NumMon & (NumMon - 1)) != 0) begin : g_num_err
    $error("ib_axi_excl_mon: ExclMonitors %0d must be a power of two", NumMon);
  end
  if (NumMon > (1 << IdW)) begin : g_num_id_err
    $error("ib_axi_excl_mon: more monitors than AXI IDs");
  end

  // Monitor index of an ID: its low bits (the full ID is compared with the stored one).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IdxW-1:0] mon_idx(logic [IdW-1:0] id);
    if (NumMon > 1) return IdxW'(id);
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Registered core writes
  // ---------------------------------------------------------------------------------------------
  logic [NumCwr-1:0]       cwr_valid_q;
  logic [NumCwr-1:0][31:5] cwr_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cwr_valid_q <= '0;
    end else begin
      cwr_valid_q <= core_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < NumCwr; k++) begin
      if (core_wr_valid_i[k]) begin
        cwr_addr_q[k] <= core_wr_addr_i[k];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------------------------
  logic [NumMon-1:0]          valid_q;
  logic [NumMon-1:0][IdW-1:0] id_q;
  logic [NumMon-1:0][   31:5] gran_q;
  logic [NumMon-1:0][    1:0] xmask_q;
  logic [NumMon-1:0]          set;  // set in this cycle
  logic [NumMon-1:0]          clr;  // a write covers the region

  // The region of a monitor covers granule a.
  function automatic logic covers(logic [31:5] gran, logic [1:0] xmask, logic [31:5] a);
    return (gran[31:7] == a[31:7]) && (((gran[6:5] ^ a[6:5]) & ~xmask) == 2'b00);
  endfunction

  always_comb begin
    for (int unsigned m = 0; m < NumMon; m++) begin
      set[m] = set_valid_i && (mon_idx(set_id_i) == IdxW'(m));
      clr[m] = 1'b0;
      for (int unsigned k = 0; k < NumClr; k++) begin
        clr[m] = clr[m] || (clr_valid_i[k] && covers(gran_q[m], xmask_q[m], clr_addr_i[k]));
      end
      for (int unsigned k = 0; k < NumCwr; k++) begin
        clr[m] = clr[m] || (cwr_valid_q[k] && covers(gran_q[m], xmask_q[m], cwr_addr_q[k]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMon; m++) begin
        if (set[m]) begin
          valid_q[m] <= 1'b1;
        end else if (clr[m]) begin
          valid_q[m] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned m = 0; m < NumMon; m++) begin
      if (set[m]) begin
        id_q[m]    <= set_id_i;
        gran_q[m]  <= set_addr_i;
        xmask_q[m] <= set_xmask_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Exclusive write check
  // ---------------------------------------------------------------------------------------------
  logic [IdxW-1:0] chk_idx;
  assign chk_idx = mon_idx(chk_id_i);
  logic chk_cwr;  // a core write granted in the last cycle covers the checked region

  always_comb begin
    chk_cwr = 1'b0;
    for (int unsigned k = 0; k < NumCwr; k++) begin
      chk_cwr = chk_cwr || (cwr_valid_q[k] && covers(chk_addr_i, chk_xmask_i, cwr_addr_q[k]));
    end
  end

  assign chk_ok_o = valid_q[chk_idx] && (id_q[chk_idx] == chk_id_i) &&
      (gran_q[chk_idx] == chk_addr_i) && (xmask_q[chk_idx] == chk_xmask_i) && !chk_cwr;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_set_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({set_valid_i, clr_valid_i}))
  else $error("ib_axi_excl_mon: set or clear input unknown");
  a_set_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   set_valid_i |-> ((set_addr_i[6:5] & set_xmask_i) == 2'b00))
  else $error("ib_axi_excl_mon: region not aligned to its size class");
  a_xmask_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_valid_i |-> (set_xmask_i != 2'b10))
  else $error("ib_axi_excl_mon: illegal size class");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_axi_excl_mon
