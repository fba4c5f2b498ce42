// ib_csr_pmp: PMP configuration and address registers, mseccfg (Smepmp), and the per-entry
//   decode for the checkers.
// Function: pmpcfg0..3 and pmpaddr0..15 for the Cfg.PmpRegions implemented entries, with the
//   lock rules and the R/W legalization of the Privileged specification (granularity 4 bytes,
//   NA4 selectable); pmpcfg4..15 and pmpaddr16..63 and entries past Cfg.PmpRegions read zero
//   and ignore writes. mseccfg: MML and MMWP sticky until reset, RLB (locked entries writable
//   while set; frozen at 0 once cleared with an entry locked); under MML, R = 0 with W = 1 is
//   stored and a write that would add an executable M-mode rule or a locked shared-code rule
//   is ignored unless RLB. mseccfgh reads zero. At each pmpaddr write the NAPOT compare mask
//   of the written value is loaded into a register beside it, so the checkers compare one
//   comparator level deep. entry_o gives the decoded entries with the mseccfg policy bits.
// Latency: read combinational (CSR instruction in ME); write at the clock edge (committed in
//   WB); entry_o holds the new state from the cycle after the write. Handshakes: none.
module ib_csr_pmp
  import ib_pkg::*;
  import ib_pmp_pkg::*;
#(
    parameter  ib_cfg_t     Cfg    = IbCfgDefault,
    localparam int unsigned NumPmp = Cfg.PmpRegions,
    localparam int unsigned PmpW   = (NumPmp > 0) ? NumPmp : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // CSR read by the instruction in ME (address decoded here)
    input  logic          [    11:0]       rd_addr_i,
    output logic                           rd_hit_o,    // rd_addr_i is a PMP CSR
    output logic          [    31:0]       rd_data_o,
    // CSR write committed in WB
    input  logic          [    11:0]       wr_addr_i,
    input  logic                           we_i,
    input  logic          [    31:0]       wdata_i,
    // PMP state
    output logic          [PmpW-1:0][ 7:0] pmp_cfg_o,
    output logic          [PmpW-1:0][31:0] pmp_addr_o,
    output ib_pmp_entry_t [PmpW-1:0]       entry_o      // decoded entries for the checkers
);

  if (NumPmp > 16) begin : g_chk_pmp
    $error("ib_csr_pmp: PmpRegions must be 0..16");
  end

  // Configuration byte fields
  localparam int unsigned CfgR = 0;
  localparam int unsigned CfgW = 1;
  localparam int unsigned CfgX = 2;
  localparam int unsigned CfgALsb = 3;
  localparam int unsigned CfgL = 7;
  localparam logic [1:0] ATor = 2'b01;
  localparam logic [7:0] CfgWritable = 8'b1001_1111;  // L, A, X, W, R
  // CSR address ranges
  localparam logic [11:0] AddrCfg0 = 12'h3A0;  // pmpcfg0..15
  localparam logic [11:0] AddrCfg15 = 12'h3AF;
  localparam logic [11:0] AddrAddr0 = 12'h3B0;  // pmpaddr0..63
  localparam logic [11:0] AddrAddr63 = 12'h3EF;
  localparam logic [11:0] AddrSeccfg = 12'h747;  // mseccfg
  localparam logic [11:0] AddrSeccfgH = 12'h757;  // mseccfgh
  // mseccfg fields (Smepmp)
  localparam int unsigned SecMml = 0;
  localparam int unsigned SecMmwp = 1;
  localparam int unsigned SecRlb = 2;

  logic [PmpW-1:0][ 7:0] cfg_q;
  logic [PmpW-1:0][31:0] addr_q;
  logic [PmpW-1:0][31:0] care_q;  // NAPOT compare mask of addr_q
  logic                  mml_q;  // mseccfg.MML
  logic                  mmwp_q;  // mseccfg.MMWP
  logic                  rlb_q;  // mseccfg.RLB

  // Address decode of the read (rd_) and of the write
  logic                  rd_is_cfg;
  logic                  rd_is_addr;
  logic [     5:0]       rd_addr_idx;
  logic [     3:0]       rd_cfg_idx;
  logic                  rd_is_sec;
  logic                  is_cfg;
  logic                  is_addr;
  logic [     5:0]       addr_idx;  // pmpaddr index
  logic [     3:0]       cfg_idx;  // pmpcfg register index

  function automatic logic in_range(logic [11:0] a, logic [11:0] lo, logic [11:0] hi);
    return (a >= lo) && (a <= hi);
  endfunction

  assign rd_is_cfg = in_range(rd_addr_i, AddrCfg0, AddrCfg15);
  assign rd_is_addr = in_range(rd_addr_i, AddrAddr0, AddrAddr63);
  assign rd_addr_idx = 6'(rd_addr_i - AddrAddr0);
  assign rd_cfg_idx = rd_addr_i[3:0];
  assign rd_is_sec = (NumPmp > 0) && (rd_addr_i == AddrSeccfg);
  assign rd_hit_o    = rd_is_cfg || rd_is_addr || (rd_addr_i == AddrSeccfg)
                    || (rd_addr_i == AddrSeccfgH);
  assign is_cfg = in_range(wr_addr_i, AddrCfg0, AddrCfg15);
  assign is_addr = in_range(wr_addr_i, AddrAddr0, AddrAddr63);
  assign addr_idx = 6'(wr_addr_i - AddrAddr0);
  assign cfg_idx = wr_addr_i[3:0];

  // Entry i is locked: L set and RLB clear. Address i is also locked by a locked TOR entry i + 1
  // (RLB lifts both: Smepmp, "Rule Locking Bypass").
  logic [PmpW-1:0] cfg_locked;
  logic [PmpW-1:0] addr_locked;
  logic            any_l;  // some entry has L set (enabled or not)

  always_comb begin
    cfg_locked  = '0;
    addr_locked = '0;
    any_l       = 1'b0;
    for (int unsigned i = 0; i < NumPmp; i++) begin
      any_l          = any_l || cfg_q[i][CfgL];
      cfg_locked[i]  = cfg_q[i][CfgL] && !rlb_q;
      addr_locked[i] = cfg_q[i][CfgL] && !rlb_q;
      if ((i + 1 < NumPmp) && cfg_q[i+1][CfgL] && (cfg_q[i+1][CfgALsb+:2] == ATor) && !rlb_q) begin
        addr_locked[i] = 1'b1;
      end
    end
  end

  always_comb begin
    rd_data_o = '0;
    if (rd_is_sec) begin
      rd_data_o[SecMml]  = mml_q;
      rd_data_o[SecMmwp] = mmwp_q;
      rd_data_o[SecRlb]  = rlb_q;
    end
    for (int unsigned i = 0; i < NumPmp; i++) begin
      if (rd_is_cfg && (rd_cfg_idx == 4'(i / 4))) begin
        rd_data_o[(i%4)*8+:8] = cfg_q[i];
      end
      if (rd_is_addr && (rd_addr_idx == 6'(i))) begin
        rd_data_o = addr_q[i];
      end
    end
  end

  // Legal configuration byte: bits 6:5 zero, W only together with R unless MML (where R = 0,
  // W = 1 is a shared region).
  function automatic logic [7:0] legal_cfg(logic [7:0] w, logic mml);
    logic [7:0] c;
    c       = w & CfgWritable;
    c[CfgW] = w[CfgW] && (w[CfgR] || mml);
    return c;
  endfunction

  // Under MML without RLB a configuration byte that adds an executable M-mode rule or a locked
  // shared-code rule (L = 1, not R = W = X = 1, and X = 1 or R = 0 with W = 1) is ignored.
  function automatic logic refused_cfg(logic [7:0] c, logic mml, logic rlb);
    logic all_rwx;
    all_rwx = c[CfgR] && c[CfgW] && c[CfgX];
    return mml && !rlb && c[CfgL] && !all_rwx && (c[CfgX] || (c[CfgW] && !c[CfgR]));
  endfunction

  // NAPOT compare mask: bit j is compared when some bit below it is zero (the region covers the
  // trailing ones and the lowest zero bit).
  function automatic logic [31:0] napot_care(logic [31:0] a);
    logic [31:0] c;
    c[0] = 1'b0;
    for (int unsigned j = 1; j < 32; j++) begin
      c[j] = c[j-1] || !a[j-1];
    end
    return c;
  endfunction

  for (genvar i = 0; i < PmpW; i++) begin : g_entry
    if (i < NumPmp) begin : g_impl
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cfg_q[i] <= '0;
        end else if (we_i && is_cfg && (cfg_idx == 4'(i / 4)) && !cfg_locked[i] && !refused_cfg(
                legal_cfg(wdata_i[(i%4)*8+:8], mml_q), mml_q, rlb_q
            )) begin
          cfg_q[i] <= legal_cfg(wdata_i[(i%4)*8+:8], mml_q);
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          addr_q[i] <= '0;
        end else if (we_i && is_addr && (addr_idx == 6'(i)) && !addr_locked[i]) begin
          addr_q[i] <= wdata_i;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          care_q[i] <= napot_care('0);
        end else if (we_i && is_addr && (addr_idx == 6'(i)) && !addr_locked[i]) begin
          care_q[i] <= napot_care(wdata_i);
        end
      end
    end else begin : g_none
      assign cfg_q[i]  = '0;
      assign addr_q[i] = '0;
      assign care_q[i] = '0;
    end

    // Decoded entry: NA4 compares every bit, NAPOT the registered mask.
    always_comb begin
      entry_o[i]      = '0;
      entry_o[i].mml  = mml_q;
      entry_o[i].mmwp = mmwp_q;
      entry_o[i].lock = cfg_q[i][CfgL];
      entry_o[i].mode = ib_pmp_mode_e'(cfg_q[i][CfgALsb+:2]);
      entry_o[i].x    = cfg_q[i][CfgX];
      entry_o[i].w    = cfg_q[i][CfgW];
      entry_o[i].r    = cfg_q[i][CfgR];
      entry_o[i].addr = addr_q[i];
      entry_o[i].care = (entry_o[i].mode == PMP_NA4) ? '1 : care_q[i];
    end
  end

  // mseccfg: MML and MMWP only set (sticky until reset); RLB written unless it is 0 while some
  // entry is locked. Without PMP entries mseccfg reads zero and ignores writes.
  logic sec_we;

  assign sec_we = we_i && (wr_addr_i == AddrSeccfg) && (NumPmp > 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mml_q  <= 1'b0;
      mmwp_q <= 1'b0;
      rlb_q  <= 1'b0;
    end else if (sec_we) begin
      mml_q  <= mml_q || wdata_i[SecMml];
      mmwp_q <= mmwp_q || wdata_i[SecMmwp];
      if (rlb_q || !any_l) begin
        rlb_q <= wdata_i[SecRlb];
      end
    end
  end

  assign pmp_cfg_o  = cfg_q;
  assign pmp_addr_o = addr_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar i = 0; i < NumPmp; i++) begin : g_chk
    // A locked entry never changes while RLB is clear; R = 0, W = 1 is stored only under MML.
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_q[i][CfgL] && !rlb_q |=> $stable(
        cfg_q[i]
    ) && $stable(
        addr_q[i]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(cfg_q[i][CfgW] && !cfg_q[i][CfgR]) || mml_q);
    // The registered mask always belongs to the stored address.
    assert property (@(posedge clk_i) disable iff (!rst_ni) care_q[i] == napot_care(addr_q[i]));
  end
  // MML and MMWP are sticky; RLB stays 0 once cleared while an entry is locked.
  assert property (@(posedge clk_i) disable iff (!rst_ni) mml_q |=> mml_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mmwp_q |=> mmwp_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rlb_q && any_l |=> !rlb_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_csr_pmp
