// ib_irq_ctrl: interrupt controller (page LPAGE_IRQ of the core-local register block).
// Function: Cfg.IrqSources sources, synchronized to clk_i by the caller (two-flop ib_sync in the
//   shell of ib_top), level or rising edge per source (MODE), a pending latch set by an edge or
//   by software (PSET) and cleared by ACK, PCLR or the core's acknowledge; ENABLE with set/clear
//   aliases; a 3-bit priority per source (0 never interrupts); master enables (MER); running
//   level and nesting stack (ib_irq_stack: push on every trap entry, pop on MRET); the
//   highest-priority eligible source above the running level goes to the core through the
//   registered tree ib_irq_tree.
// Latency: ib_top pin sampled high at E0 -> meip_o at E4 (synchronizer E1, then irq_i here;
//   tree stage 1 E2, stage 2 E3, check E4). Register writes and acknowledges act at the end of
//   their cycle; a removal reaches meip_o two edges later. Page reads are combinational from
//   registers.
// Handshakes: reg_valid_i is a one-cycle access answered in the same cycle (reg_rsp_o);
//   irq_ack_i, exc_ack_i and mret_i are one-cycle pulses of the core, never together.
module ib_irq_ctrl
  import ib_pkg::*;
  import ib_irq_ctrl_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         reg_req_t = ib_reg_req_t,
    parameter  type         reg_rsp_t = ib_reg_rsp_t,
    localparam int unsigned N         = Cfg.IrqSources
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Interrupt inputs (synchronized to clk_i)
    input  logic     [N-1:0] irq_i,
    // Register page
    input  logic             reg_valid_i,
    input  reg_req_t         reg_req_i,
    output reg_rsp_t         reg_rsp_o,
    // Trap entry and return of the core (registered one-cycle pulses)
    input  logic             irq_ack_i,        // maskable interrupt taken
    input  logic     [  6:0] irq_ack_id_i,     // its source (external)
    input  logic     [  4:0] irq_ack_cause_i,  // its mip bit
    input  logic             exc_ack_i,        // synchronous exception taken
    input  logic             mret_i,           // MRET committed
    // Request to the core
    output logic             meip_o,
    output logic     [  6:0] ext_id_o
);

  localparam int unsigned Words = (N + 31) / 32;  // words per bitmap register
  localparam int unsigned PrioWords = (N + 7) / 8;  // PRIO words
  localparam int unsigned CountW = $clog2(IrqStackDepth + 1);

  if (N < 1 || N > 64) begin : g_chk_n
    $error("ib_irq_ctrl: IrqSources must be 1..64");
  end
  // HIGHEST and LEVEL are the second words of the VECTOR and MER double words.
  if ((IRQ_HIGHEST != IRQ_VECTOR + 12'h4) || (IRQ_LEVEL != IRQ_MER + 12'h4)) begin : g_chk_map
    $error("ib_irq_ctrl: HIGHEST and LEVEL must follow VECTOR and MER");
  end

  localparam int unsigned SelBits = (N > 1) ? $clog2(N) : 1;  // source index bits

  // ---------------------------------------------------------------------------------------------
  // Edge detection (the synchronizers are in the shell of ib_top)
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] s_in;  // synchronized inputs, HIE applied
  logic [N-1:0] s_prev_q;
  logic [N-1:0] rise;
  logic         hie_q;

  assign s_in = irq_i & {N{hie_q}};
  assign rise = s_in & ~s_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_prev_q <= '0;
    end else begin
      s_prev_q <= s_in;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Register access decode
  // ---------------------------------------------------------------------------------------------
  logic [          N-1:0]                  soft_q;  // edge / software pending latch
  logic [          N-1:0]                  enable_q;
  logic [          N-1:0]                  mode_q;  // 1: rising edge
  logic [          N-1:0][IrqPrioBits-1:0] prio_q;
  logic                                    me_q;
  logic [  IrqIdBits-1:0]                  vec_id_q;
  logic [IrqPrioBits-1:0]                  vec_prio_q;
  logic                                    vec_valid_q;
  logic [IrqPrioBits-1:0]                  level;
  logic [     CountW-1:0]                  stk_count;
  logic                                    stk_ovf;
  logic                                    stk_unf;
  logic                                    tree_req;
  logic [  IrqIdBits-1:0]                  tree_id;
  logic [IrqPrioBits-1:0]                  tree_prio;

  logic [           11:0]                  off;
  logic                                    wr;
  logic [           31:0]                  wmask;  // byte enables as a bit mask
  logic [           31:0]                  wbits;  // wdata & wmask
  logic [            8:0]                  off_dw;  // offset of the two-word bitmap
  logic                                    word;  // word of a bitmap register
  logic                                    word_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits past the configured sources are not stored.
  logic [           63:0]                  bm_wbits;  // written bits placed at the source
  logic [           63:0]                  bm_wmask;
  /* verilator lint_on UNUSEDSIGNAL */

  assign off     = reg_req_i.offset;
  assign wr      = reg_valid_i && reg_req_i.we;
  assign off_dw  = off[11:3];
  assign word    = off[2];
  assign word_ok = 32'(word) < Words;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      wmask[8*b+:8] = {8{reg_req_i.be[b]}};
    end
  end
  assign wbits    = reg_req_i.wdata & wmask;
  assign bm_wbits = word ? {wbits, 32'd0} : {32'd0, wbits};
  assign bm_wmask = word ? {wmask, 32'd0} : {32'd0, wmask};

  function automatic logic bm_wr(logic w, logic [8:0] dw, logic ok, logic [8:0] base_dw);
    return w && ok && (dw == base_dw);
  endfunction

  logic         wr_enable;
  logic         wr_ack;
  logic         wr_set;
  logic         wr_clr;
  logic         wr_pset;
  logic         wr_pclr;
  logic         wr_mode;
  logic         wr_mer;
  logic         wr_level;
  logic         wr_prio;
  logic [  2:0] prio_word;
  logic [N-1:0] w_bits;  // written bits of this access, per source
  logic [N-1:0] w_mask;

  assign wr_enable = bm_wr(wr, off_dw, word_ok, IRQ_ENABLE[11:3]);
  assign wr_ack    = bm_wr(wr, off_dw, word_ok, IRQ_ACK[11:3]);
  assign wr_set    = bm_wr(wr, off_dw, word_ok, IRQ_SET[11:3]);
  assign wr_clr    = bm_wr(wr, off_dw, word_ok, IRQ_CLR[11:3]);
  assign wr_pset   = bm_wr(wr, off_dw, word_ok, IRQ_PSET[11:3]);
  assign wr_pclr   = bm_wr(wr, off_dw, word_ok, IRQ_PCLR[11:3]);
  assign wr_mode   = bm_wr(wr, off_dw, word_ok, IRQ_MODE[11:3]);
  assign wr_mer    = wr && (off == IRQ_MER);
  assign wr_level  = wr && (off == IRQ_LEVEL);
  assign prio_word = off[4:2];
  assign wr_prio   = wr && (off[11:5] == IRQ_PRIO[11:5]) && (32'(prio_word) < PrioWords);
  assign w_bits    = bm_wbits[N-1:0];
  assign w_mask    = bm_wmask[N-1:0];

  // ---------------------------------------------------------------------------------------------
  // Acknowledge of the core: which source, and the level pushed
  // ---------------------------------------------------------------------------------------------
  logic                   ack_ext;
  logic [          N-1:0] ack_bit;
  logic [IrqPrioBits-1:0] ack_prio;
  logic [IrqPrioBits-1:0] push_level;
  logic                   push;

  assign ack_ext = irq_ack_i && (irq_ack_cause_i == IRQ_ACK_CAUSE_EXT) && (32'(irq_ack_id_i) < N);

  always_comb begin
    ack_bit  = '0;
    ack_prio = '0;
    if (ack_ext) begin
      ack_bit[irq_ack_id_i[SelBits-1:0]] = 1'b1;
      ack_prio                           = prio_q[irq_ack_id_i[SelBits-1:0]];
    end
  end

  assign push       = irq_ack_i || exc_ack_i;
  assign push_level = (ack_ext && (ack_prio > level)) ? ack_prio : level;

  // ---------------------------------------------------------------------------------------------
  // Next state: pending latch, enables, modes
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] soft_set;
  logic [N-1:0] soft_clr;
  logic [N-1:0] soft_d;
  logic [N-1:0] enable_d;
  logic [N-1:0] mode_d;

  assign soft_set = (mode_q & rise) | ({N{wr_pset}} & w_bits);
  assign soft_clr = ({N{wr_ack || wr_pclr}} & w_bits) | ack_bit;
  // A set wins over a clear of the same cycle: an edge arriving with the acknowledge of the
  // previous one is kept.
  assign soft_d   = (soft_q & ~soft_clr) | soft_set;

  always_comb begin
    enable_d = enable_q;
    if (wr_enable) begin
      enable_d = (enable_q & ~w_mask) | w_bits;
    end else if (wr_set) begin
      enable_d = enable_q | w_bits;
    end else if (wr_clr) begin
      enable_d = enable_q & ~w_bits;
    end
  end

  assign mode_d = wr_mode ? ((mode_q & ~w_mask) | w_bits) : mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      soft_q   <= '0;
      enable_q <= '0;
      mode_q   <= '0;
    end else begin
      soft_q   <= soft_d;
      enable_q <= enable_d;
      mode_q   <= mode_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Next state: priorities, master enables, vector register
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0][IrqPrioBits-1:0] prio_d;
  logic                          me_d;
  logic                          hie_d;

  always_comb begin
    prio_d = prio_q;
    if (wr_prio) begin
      for (int unsigned k = 0; k < 8; k++) begin
        if ((8 * 32'(prio_word) + k < N) && reg_req_i.be[k/2]) begin
          prio_d[8*prio_word+k] = reg_req_i.wdata[IRQ_PRIO_FIELD*k+:IrqPrioBits];
        end
      end
    end
  end

  assign me_d  = (wr_mer && reg_req_i.be[0]) ? reg_req_i.wdata[IRQ_MER_ME_BIT] : me_q;
  assign hie_d = (wr_mer && reg_req_i.be[0]) ? reg_req_i.wdata[IRQ_MER_HIE_BIT] : hie_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q      <= '0;
      me_q        <= 1'b0;
      hie_q       <= 1'b0;
      vec_valid_q <= 1'b0;
      vec_id_q    <= '0;
      vec_prio_q  <= '0;
    end else begin
      prio_q <= prio_d;
      me_q   <= me_d;
      hie_q  <= hie_d;
      if (ack_ext) begin
        vec_valid_q <= 1'b1;
        vec_id_q    <= irq_ack_id_i;
        vec_prio_q  <= ack_prio;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Running level, stack and selection
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] pend;
  logic [N-1:0] elig;
  logic [N-1:0] prio_nz;

  always_comb begin
    for (int unsigned n = 0; n < N; n++) begin
      prio_nz[n] = prio_q[n] != '0;
    end
  end

  // An edge is pending in its own cycle already (rise), so both modes reach the tree together.
  assign pend = soft_q | (~mode_q & s_in) | (mode_q & rise);
  assign elig = pend & enable_q & prio_nz & {N{me_q}};

  ib_irq_stack #(
      .Cfg(Cfg)
  ) u_stack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push),
      .push_level_i(push_level),
      .pop_i       (mret_i),
      .clr_ovf_i   (wr_level && reg_req_i.be[2] && reg_req_i.wdata[IRQ_LEVEL_OVF_BIT]),
      .clr_unf_i   (wr_level && reg_req_i.be[2] && reg_req_i.wdata[IRQ_LEVEL_UNF_BIT]),
      .level_o     (level),
      .count_o     (stk_count),
      .ovf_o       (stk_ovf),
      .unf_o       (stk_unf)
  );

  ib_irq_tree #(
      .Cfg(Cfg)
  ) u_tree (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .elig_i (elig),
      .prio_i (prio_q),
      .level_i(level),
      .req_o  (tree_req),
      .id_o   (tree_id),
      .prio_o (tree_prio)
  );

  assign meip_o   = tree_req;
  assign ext_id_o = tree_id;

  // ---------------------------------------------------------------------------------------------
  // Read (combinational from registers) and the map check
  // ---------------------------------------------------------------------------------------------
  logic [63:0] rd_status;
  logic [63:0] rd_enable;
  logic [63:0] rd_mode;
  logic [31:0] rd_prio;
  logic [31:0] rdata;
  logic        mapped;

  assign rd_status = 64'(pend);
  assign rd_enable = 64'(enable_q);
  assign rd_mode   = 64'(mode_q);

  always_comb begin
    rd_prio = '0;
    for (int unsigned k = 0; k < 8; k++) begin
      if (8 * 32'(prio_word) + k < N) begin
        rd_prio[IRQ_PRIO_FIELD*k+:IrqPrioBits] = prio_q[8*prio_word+k];
      end
    end
  end

  function automatic logic [31:0] word_of(logic [63:0] v, logic w);
    return w ? v[63:32] : v[31:0];
  endfunction

  always_comb begin
    rdata  = '0;
    mapped = word_ok;
    unique case (off_dw)
      IRQ_STATUS[11:3]:  rdata = word_of(rd_status, word);
      IRQ_PENDING[11:3]: rdata = word_of(rd_status & rd_enable, word);
      IRQ_ENABLE[11:3]:  rdata = word_of(rd_enable, word);
      IRQ_ACK[11:3]:     rdata = '0;
      IRQ_SET[11:3]:     rdata = word_of(rd_enable, word);
      IRQ_CLR[11:3]:     rdata = word_of(rd_enable, word);
      IRQ_PSET[11:3]:    rdata = '0;
      IRQ_PCLR[11:3]:    rdata = '0;
      IRQ_MODE[11:3]:    rdata = word_of(rd_mode, word);
      IRQ_VECTOR[11:3]: begin
        // VECTOR (word 0) and HIGHEST (word 1)
        mapped = 1'b1;
        if (!word) begin
          rdata[IrqIdBits-1:0]                 = vec_id_q;
          rdata[IRQ_VEC_PRIO_LSB+:IrqPrioBits] = vec_prio_q;
          rdata[IRQ_VEC_VALID_BIT]             = vec_valid_q;
        end else begin
          rdata[IrqIdBits-1:0]                 = tree_id;
          rdata[IRQ_VEC_PRIO_LSB+:IrqPrioBits] = tree_prio;
          rdata[IRQ_VEC_VALID_BIT]             = tree_req;
        end
      end
      IRQ_MER[11:3]: begin
        // MER (word 0) and LEVEL (word 1)
        mapped = 1'b1;
        if (!word) begin
          rdata[IRQ_MER_ME_BIT]  = me_q;
          rdata[IRQ_MER_HIE_BIT] = hie_q;
        end else begin
          rdata[IrqPrioBits-1:0]             = level;
          rdata[IRQ_LEVEL_DEPTH_LSB+:CountW] = stk_count;
          rdata[IRQ_LEVEL_OVF_BIT]           = stk_ovf;
          rdata[IRQ_LEVEL_UNF_BIT]           = stk_unf;
        end
      end
      default: begin
        mapped = (off[11:5] == IRQ_PRIO[11:5]) && (32'(prio_word) < PrioWords);
        rdata  = rd_prio;
      end
    endcase
  end

  always_comb begin
    reg_rsp_o       = '0;
    reg_rsp_o.rdata = mapped ? rdata : '0;
    reg_rsp_o.err   = !mapped;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_core_events_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({irq_ack_i, exc_ack_i, mret_i}));
  // An external interrupt is acknowledged only for a connected source.
  a_ack_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (irq_ack_i && (irq_ack_cause_i == IRQ_ACK_CAUSE_EXT)) |-> 32'(irq_ack_id_i) < N);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {meip_o, soft_q, enable_q, me_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_irq_ctrl
