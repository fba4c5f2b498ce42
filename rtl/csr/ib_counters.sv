// ib_counters: machine counters and performance-event counters.
// Function: mcycle, minstret and Cfg.HpmCounters event counters mhpmcounter3.. (64 bits each),
//   their event selectors mhpmevent3.. and mcountinhibit; read port for the machine addresses
//   (0xB00-0xB1F, 0xB80-0xB9F, 0x320-0x33F) and the user aliases (0xC00-0xC1F, 0xC80-0xC9F,
//   except time, which ib_csr serves). Counters and selectors past Cfg.HpmCounters read zero.
//   A CSR write replaces one half of a counter, and that counter does not count in that cycle.
// Latency: the read is combinational for the CSR instruction in ME and gives the value the CSR
//   has in the next cycle (WB): the counter plus its increment of this cycle. A write in WB makes
//   the core refetch, so no reader in ME survives a write. Write and counting at the clock edge.
//   The event vector is registered before counting (an event is counted one cycle after it
//   happens). Handshakes: none.
module ib_counters
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // CSR read by the instruction in ME (address decoded here)
    input  logic     [11:0] rd_addr_i,
    output logic            rd_hit_o,   // rd_addr_i is one of this module's CSRs
    output logic     [31:0] rd_data_o,  // its value in the next cycle
    // CSR write committed in WB
    input  logic     [11:0] wr_addr_i,
    input  logic            we_i,
    input  logic     [31:0] wdata_i,
    // Counting
    input  logic     [ 1:0] instret_i,  // instructions retired this cycle
    input  ib_perf_t        perf_i,
    // Debug: no counter counts (halted with DCTRL.STOPCOUNT)
    input  logic            stop_i
);

  localparam int unsigned NumHpm = Cfg.HpmCounters;
  localparam int unsigned HpmW = (NumHpm > 0) ? NumHpm : 1;
  localparam int unsigned SelW = 5;  // stored bits of mhpmevent
  localparam int unsigned NumEvent = $bits(ib_perf_t);  // selectors 1..NumEvent count

  if (NumHpm > 29) begin : g_chk_hpm
    $error("ib_counters: HpmCounters must be 0..29 (mhpmcounter3..31)");
  end
  if (NumEvent >= (1 << SelW)) begin : g_chk_sel
    $error("ib_counters: event vector wider than the selector");
  end

  // Address groups (address bits [11:5]); the counter index is address bits [4:0].
  localparam logic [6:0] GrpMcnt = 7'h58;  // 0xB00-0xB1F mcycle, minstret, mhpmcounterN
  localparam logic [6:0] GrpMcntH = 7'h5C;  // 0xB80-0xB9F upper halves
  localparam logic [6:0] GrpUcnt = 7'h60;  // 0xC00-0xC1F cycle, instret, hpmcounterN
  localparam logic [6:0] GrpUcntH = 7'h64;  // 0xC80-0xC9F upper halves
  localparam logic [6:0] GrpEvent = 7'h19;  // 0x320-0x33F mcountinhibit, mhpmeventN
  localparam logic [4:0] IdxCycle = 5'd0;
  localparam logic [4:0] IdxTime = 5'd1;
  localparam logic [4:0] IdxInstret = 5'd2;
  localparam logic [4:0] IdxHpm3 = 5'd3;
  localparam int unsigned InhibitW = 3 + NumHpm;

  // value + inc for an increment of 0, 1 or 2 that comes late in the cycle: bit 0 flips with an
  // odd increment, and value[63:1] + 1, formed from the value alone, is selected when the
  // increment carries into bit 1. The + 1 is written as bits (each bit flips when all bits below
  // it are one), not as an adder that synthesis could merge with the select the late carry
  // drives.
  function automatic logic [63:0] ib_cnt_add_late(logic [63:0] value, logic [1:0] inc);
    logic [62:0] ones;  // bit i: the bits of value[63:1] below its bit i all one
    logic        carry;  // the increment reaches bit 1
    for (int unsigned i = 0; i < 63; i++) begin
      ones[i] = &(value[63:1] | ~((63'd1 << i) - 63'd1));
    end
    carry = inc[1] || (inc[0] && value[0]);
    return {carry ? (value[63:1] ^ ones) : value[63:1], value[0] ^ inc[0]};
  endfunction

  logic     [        63:0]           mcycle_q;
  logic     [        63:0]           minstret_q;
  logic     [    HpmW-1:0][    63:0] hpm_q;
  logic     [    HpmW-1:0][SelW-1:0] event_q;
  logic     [InhibitW-1:0]           inhibit_q;  // bit 1 (TM) is not stored: always zero
  ib_perf_t                          perf_q;

  logic     [         6:0]           rd_grp;
  logic     [         4:0]           rd_idx;
  logic                              rd_is_cnt;
  logic                              rd_is_hi;
  logic     [         6:0]           grp;
  logic     [         4:0]           idx;

  assign rd_grp = rd_addr_i[11:5];
  assign rd_idx = rd_addr_i[4:0];
  assign rd_is_cnt = (rd_grp == GrpMcnt) || (rd_grp == GrpMcntH) || (rd_grp == GrpUcnt)
                  || (rd_grp == GrpUcntH);
  assign rd_is_hi = (rd_grp == GrpMcntH) || (rd_grp == GrpUcntH);
  assign grp = wr_addr_i[11:5];
  assign idx = wr_addr_i[4:0];

  // ---------------------------------------------------------------------------------------------
  // Increments of this cycle
  // ---------------------------------------------------------------------------------------------
  logic [    31:0] event_vec;  // bit n: the event counted by selector n (0: none)
  logic            cycle_inc;
  logic [     1:0] instret_inc;
  logic [HpmW-1:0] hpm_inc;

  assign event_vec   = {{(31 - NumEvent) {1'b0}}, perf_q, 1'b0};
  assign cycle_inc   = !inhibit_q[0] && !stop_i;
  assign instret_inc = inhibit_q[2] ? 2'd0 : instret_i;

  always_comb begin
    hpm_inc = '0;
    for (int unsigned k = 0; k < NumHpm; k++) begin
      hpm_inc[k] = !inhibit_q[3+k] && !stop_i && event_vec[event_q[k]];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read: the addressed counter plus its increment of this cycle (the value in WB)
  // ---------------------------------------------------------------------------------------------
  logic [63:0] rd_cnt;
  logic [ 1:0] rd_inc;
  logic [63:0] rd_cnt_next;
  logic [31:0] inhibit_rd;

  always_comb begin
    rd_cnt = '0;
    rd_inc = '0;
    if (rd_idx == IdxCycle) begin
      rd_cnt = mcycle_q;
      rd_inc = {1'b0, cycle_inc};
    end else if (rd_idx == IdxInstret) begin
      rd_cnt = minstret_q;
      rd_inc = instret_inc;
    end else begin
      for (int unsigned k = 0; k < NumHpm; k++) begin
        if (rd_idx == 5'(IdxHpm3 + k)) begin
          rd_cnt = hpm_q[k];
          rd_inc = {1'b0, hpm_inc[k]};
        end
      end
    end
  end

  // The increment (instret_i from the commit decision) comes late, at the end of the WB round
  // trip: it only selects among values formed from the counter.
  assign rd_cnt_next = ib_cnt_add_late(rd_cnt, rd_inc);

  always_comb begin
    inhibit_rd               = '0;
    inhibit_rd[InhibitW-1:0] = inhibit_q;
    inhibit_rd[1]            = 1'b0;
  end

  always_comb begin
    rd_hit_o  = 1'b0;
    rd_data_o = '0;
    if (rd_is_cnt) begin
      // Index 1 is time (served by ib_csr) in the user groups and absent in the machine ones.
      // Counters past NumHpm read zero (rd_cnt and rd_inc stay zero for them).
      rd_hit_o  = rd_idx != IdxTime;
      rd_data_o = rd_is_hi ? rd_cnt_next[63:32] : rd_cnt_next[31:0];
    end else if (rd_grp == GrpEvent) begin
      // 0x320 mcountinhibit, 0x323.. mhpmevent; 0x321 and 0x322 do not exist.
      rd_hit_o = (rd_idx == IdxCycle) || (rd_idx >= IdxHpm3);
      if (rd_idx == IdxCycle) begin
        rd_data_o = inhibit_rd;
      end else begin
        for (int unsigned k = 0; k < NumHpm; k++) begin
          if (rd_idx == 5'(IdxHpm3 + k)) begin
            rd_data_o = {{(32 - SelW) {1'b0}}, event_q[k]};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------------------------
  logic            wr_mcnt;
  logic            wr_mcnth;
  logic            wr_evgrp;
  logic            wr_cycle_lo;
  logic            wr_cycle_hi;
  logic            wr_instret_lo;
  logic            wr_instret_hi;
  logic            wr_inhibit;
  logic [HpmW-1:0] wr_hpm_lo;
  logic [HpmW-1:0] wr_hpm_hi;
  logic [HpmW-1:0] wr_event;

  assign wr_mcnt       = we_i && (grp == GrpMcnt);
  assign wr_mcnth      = we_i && (grp == GrpMcntH);
  assign wr_evgrp      = we_i && (grp == GrpEvent);
  assign wr_cycle_lo   = wr_mcnt && (idx == IdxCycle);
  assign wr_cycle_hi   = wr_mcnth && (idx == IdxCycle);
  assign wr_instret_lo = wr_mcnt && (idx == IdxInstret);
  assign wr_instret_hi = wr_mcnth && (idx == IdxInstret);
  assign wr_inhibit    = wr_evgrp && (idx == IdxCycle);

  always_comb begin
    wr_hpm_lo = '0;
    wr_hpm_hi = '0;
    wr_event  = '0;
    for (int unsigned k = 0; k < NumHpm; k++) begin
      wr_hpm_lo[k] = wr_mcnt && (idx == 5'(IdxHpm3 + k));
      wr_hpm_hi[k] = wr_mcnth && (idx == 5'(IdxHpm3 + k));
      wr_event[k]  = wr_evgrp && (idx == 5'(IdxHpm3 + k));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: a written half replaces that half, else the counter counts
  // ---------------------------------------------------------------------------------------------
  logic [        63:0]       mcycle_d;
  logic [        63:0]       minstret_d;
  logic [    HpmW-1:0][63:0] hpm_d;
  logic [InhibitW-1:0]       inhibit_d;

  always_comb begin
    mcycle_d = mcycle_q + {63'd0, cycle_inc};
    if (wr_cycle_lo) begin
      mcycle_d = {mcycle_q[63:32], wdata_i};
    end else if (wr_cycle_hi) begin
      mcycle_d = {wdata_i, mcycle_q[31:0]};
    end
  end

  // minstret's increment: instret_i (the commit decision, late in the cycle) only selects among
  // values formed from the register, so no carry chain lies behind it.
  always_comb begin
    minstret_d = ib_cnt_add_late(minstret_q, instret_inc);
    if (wr_instret_lo) begin
      minstret_d = {minstret_q[63:32], wdata_i};
    end else if (wr_instret_hi) begin
      minstret_d = {wdata_i, minstret_q[31:0]};
    end
  end

  always_comb begin
    hpm_d = hpm_q;
    for (int unsigned k = 0; k < NumHpm; k++) begin
      hpm_d[k] = hpm_q[k] + {63'd0, hpm_inc[k]};
      if (wr_hpm_lo[k]) begin
        hpm_d[k] = {hpm_q[k][63:32], wdata_i};
      end else if (wr_hpm_hi[k]) begin
        hpm_d[k] = {wdata_i, hpm_q[k][31:0]};
      end
    end
  end

  // mcountinhibit.TM (bit 1) is not stored: it reads zero.
  always_comb begin
    inhibit_d = inhibit_q;
    if (wr_inhibit) begin
      inhibit_d    = wdata_i[InhibitW-1:0];
      inhibit_d[1] = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q     <= '0;
      mcycle_q   <= '0;
      minstret_q <= '0;
      inhibit_q  <= '0;
    end else begin
      perf_q     <= perf_i;
      mcycle_q   <= mcycle_d;
      minstret_q <= minstret_d;
      inhibit_q  <= inhibit_d;
    end
  end

  for (genvar k = 0; k < HpmW; k++) begin : g_hpm
    if (k < NumHpm) begin : g_cnt
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hpm_q[k] <= '0;
        end else begin
          hpm_q[k] <= hpm_d[k];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          event_q[k] <= '0;
        end else if (wr_event[k]) begin
          event_q[k] <= wdata_i[SelW-1:0];
        end
      end
    end else begin : g_none
      assign hpm_q[k]   = '0;
      assign event_q[k] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // At most two instructions retire per cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) instret_i != 2'd3);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {mcycle_q, minstret_q, inhibit_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_counters
