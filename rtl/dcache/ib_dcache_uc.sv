// ib_dcache_uc: uncached, device and exclusive path of the D-cache (one transfer at a time).
// Function: reads of non-cacheable AXI memory (4 bytes at the word address; exclusive for an
//   LR), drained stores to it (posted: taken at once, the B response only reported), AXI device
//   accesses from the device bridge (non-posted: answered after R or B), and the exclusive SC
//   (one exclusive write) and AMO (exclusive read, AMO ALU, exclusive write, repeated while the
//   write answers OKAY, up to retry_limit_i retries) of the sequenced port. An AMO is answered
//   "again" when it has started an exclusive read; its new word is then kept, the path idle,
//   until the same request again issues the write (other transfers may run meanwhile; an
//   exclusive access or a write of the AMO's word drops it). Size and address from the byte
//   enables; data on the lanes of the address. Normal non-cacheable memory type for AXI memory,
//   device non-bufferable for the device region; exclusive transfers with AxLOCK set. The path
//   stays busy until the response, so a later access is ordered behind an earlier uncached store.
// Latency: AR or AW/W requested the cycle after the request; an answer (rd_done_o,
//   dev_rsp_valid_o, ex_done_o of an SC or of an AMO's write) one cycle after R or B reach the
//   path, from the answer registers (no path from the response inputs to an answer); the path
//   is idle again in that cycle. An AMO attempt is AR, R, one ALU cycle, the request again,
//   AW/W, B.
// Handshakes: rd_i/wr_i only while idle_o and dev_valid_i is low (the caller checks);
//   dev_valid_i/dev_ready_o and ex_valid_i/ex_gnt_o valid/ready (device first); dev_rsp_valid_o
//   and ex_done_o one cycle; AXI requests *_valid_o/*_gnt_i (taken into the master's registers).
module ib_dcache_uc
  import ib_pkg::*;
  import ib_dcache_pkg::*;
#(
    parameter  ib_cfg_t     Cfg       = IbCfgDefault,
    parameter  type         dev_req_t = ib_pkg::ib_dev_req_t,
    parameter  type         dev_rsp_t = ib_pkg::ib_dev_rsp_t,
    localparam int unsigned AxiDw     = Cfg.AxiDataWidth,
    localparam int unsigned AxiSw     = AxiDw / 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // Uncached read and store from the lookup stage
    input  logic                   rd_i,
    input  logic       [     31:0] rd_addr_i,
    input  logic                   rd_user_i,
    input  logic                   rd_excl_i,        // with rd_i: an LR (exclusive read)
    input  logic                   wr_i,
    input  logic       [     31:0] wr_addr_i,        // 64-bit word address
    input  logic       [      7:0] wr_be_i,          // lanes within one 32-bit half
    input  logic       [     63:0] wr_data_i,
    input  logic                   wr_user_i,
    output logic                   idle_o,
    output logic                   wr_owed_o,        // a posted store waits for its B
    output logic                   rd_done_o,        // answer of rd_i
    output logic       [     31:0] rd_data_o,
    output logic                   rd_err_o,
    // AXI device accesses from the device bridge
    input  logic                   dev_valid_i,
    input  dev_req_t               dev_req_i,
    output logic                   dev_ready_o,
    output logic                   dev_rsp_valid_o,
    output dev_rsp_t               dev_rsp_o,
    // Exclusive SC and AMO of the sequenced port (payload stable while presented)
    input  logic                   ex_valid_i,
    input  logic                   ex_amo_i,         // AMO (else SC)
    input  ib_amo_op_e             ex_amo_op_i,
    input  logic       [     31:0] ex_addr_i,        // word address
    input  logic       [     31:0] ex_data_i,        // AMO operand, SC data
    input  logic                   ex_user_i,
    input  logic       [      7:0] retry_limit_i,    // AMO retries after a failed write (at start)
    output logic                   ex_gnt_o,
    output logic                   ex_done_o,        // answer (one cycle)
    output logic                   ex_again_o,       // with ex_done_o: not performed, ask again
    output logic       [     31:0] ex_rdata_o,       // AMO: old word of the successful attempt
    output logic                   ex_err_o,         // access fault
    output logic                   ex_sc_fail_o,     // SC answered OKAY: nothing written
    // AXI read
    output logic                   ar_valid_o,
    output logic       [     31:0] ar_addr_o,
    output logic       [      2:0] ar_size_o,
    output logic       [      3:0] ar_cache_o,
    output logic                   ar_user_o,
    output logic                   ar_lock_o,
    input  logic                   ar_gnt_i,
    input  logic                   r_valid_i,
    input  logic       [AxiDw-1:0] r_data_i,
    input  logic                   r_err_i,
    input  logic                   r_exok_i,         // RRESP EXOKAY
    // AXI write
    output logic                   aw_valid_o,
    output logic       [     31:0] aw_addr_o,
    output logic       [      2:0] aw_size_o,
    output logic       [      3:0] aw_cache_o,
    output logic                   aw_user_o,
    output logic                   aw_lock_o,        // exclusive write (on the read ID)
    input  logic                   aw_gnt_i,
    output logic                   w_valid_o,
    output logic       [AxiDw-1:0] w_data_o,
    output logic       [AxiSw-1:0] w_strb_o,
    input  logic                   w_gnt_i,
    input  logic                   b_valid_i,
    input  logic                   b_err_i,
    input  logic                   b_exok_i,         // BRESP EXOKAY
    // Error reports (one cycle): bus error of a read, a device access or a posted store; an
    // exclusive access ended without EXOKAY (xerr_o, syndrome: 1 retries exhausted, 2 an
    // exclusive read answered OKAY); an exclusive write answered OKAY (excl_fail_o)
    output logic                   err_o,
    output logic                   err_posted_o,
    output logic       [     31:0] err_addr_o,
    output logic                   xerr_o,
    output logic       [      1:0] xerr_synd_o,
    output logic                   excl_fail_o
);

  typedef enum logic [2:0] {
    UC_IDLE,
    UC_AR,    // AR requested
    UC_R,     // waiting for R
    UC_AW,    // AW and W requested (either may be taken first)
    UC_B,     // waiting for B
    UC_ALU    // AMO: new word from the old one (then kept: xk_q)
  } uc_state_e;

  localparam logic [1:0] XSyndRetry = 2'd1;  // the AMO's attempts were all answered OKAY
  localparam logic [1:0] XSyndNoMon = 2'd2;  // an exclusive read was answered OKAY

  uc_state_e         state_q;
  uc_state_e         state_d;
  logic              dev_q;  // the transfer is a device access
  logic              posted_q;  // a posted store: no answer
  logic              aw_done_q;
  logic              w_done_q;
  logic       [31:0] addr_q;
  logic       [ 2:0] size_q;
  logic       [ 3:0] be_q;
  logic       [31:0] data_q;
  logic              user_q;
  logic              excl_q;  // the transfer is exclusive (LR read, SC, AMO)
  logic              xseq_q;  // an SC or AMO of the sequenced port (answered by ex_done_o)
  logic              xamo_q;  // ... an AMO
  ib_amo_op_e        amo_op_q;
  logic       [31:0] operand_q;  // AMO operand
  logic       [31:0] old_q;  // AMO: old word of the current attempt
  logic       [ 7:0] tries_q;  // AMO: failed attempts so far
  logic       [ 7:0] limit_q;  // AMO: retry limit sampled at its start
  logic              xw_bad_q;  // the kept AMO's read failed (OKAY, error): its answer is a fault
  // The AMO whose exclusive read is answered, kept for its write (the request again).
  logic              xk_q;
  logic       [31:2] xk_word_q;
  logic              xk_user_q;
  logic       [31:0] xk_new_q;  // its new word
  logic       [ 7:0] xk_tries_q;
  logic              xk_drop;  // an access that the kept AMO must not outlive
  logic              again_q;  // an AMO's first answer "again" is due
  logic              xans_q;  // the fault answer of an AMO whose read failed is due
  logic              idle;  // no transfer (an AMO may be kept)
  logic              xmatch;  // the request is the kept AMO
  logic              cont;  // ... taken: its write is issued
  logic              dev_take;
  logic              ex_take;
  logic              start;
  logic              start_wr;
  logic       [31:0] st_addr;
  logic       [ 3:0] st_be;
  logic       [31:0] st_data;
  logic              st_user;
  logic       [31:0] r_word;

  assign idle        = (state_q == UC_IDLE);
  assign dev_ready_o = idle;
  assign dev_take    = dev_valid_i && dev_ready_o;
  // AXI pairs an exclusive write with the exclusive read of its address: an SC is sent only for
  // the word of the last LR's exclusive read answered EXOKAY, with no exclusive access since;
  // otherwise it fails at once without a bus access (sc_nop, answered in the next cycle).
  logic        lr_ok_q;  // the last exclusive access was an LR read answered EXOKAY
  logic [31:2] lr_word_q;  // its word
  logic        sc_nop;  // an SC taken without a matching LR read: fails without a transfer
  logic        sc_nop_q;  // its answer is due

  logic        b_ans_q;  // the answer of an SC's or AMO's write is due (ex_done_o)

  assign ex_gnt_o = idle && !dev_valid_i && !rd_i && !wr_i && !sc_nop_q && !xans_q && !b_ans_q;
  assign ex_take = ex_valid_i && ex_gnt_o;
  assign sc_nop = ex_take && !ex_amo_i && !(lr_ok_q && (lr_word_q == ex_addr_i[31:2]));
  assign xmatch   = xk_q && ex_amo_i && (ex_addr_i[31:2] == xk_word_q) &&
      (ex_amo_op_i == amo_op_q) && (ex_data_i == operand_q) && (ex_user_i == xk_user_q);
  assign cont = ex_take && xmatch;
  assign start = (dev_take || rd_i || wr_i || (ex_take && !sc_nop)) && !cont;
  // The kept AMO (its exclusive read alone has no effect at the slave) outlives the transfers
  // that cannot change its word or break the exclusive pair, so that a handler's uncached
  // accesses between its read and its request again do not make it start over. It is dropped
  // by an exclusive access (an LR's read, an SC's write, another AMO: AXI allows no other
  // exclusive access between the pair) and by a write of its word from this path (a store
  // between the read and the write comes before the AMO in program order, so the AMO must read
  // it; a slave's monitor need not fail the pair for a write of the same master). Writes of
  // other masters fail the exclusive write at the slave (a retry).
  // The write term: a device write or a drained store of the kept word, whose address is this
  // cycle's request (st_addr); an SC or AMO is the first term's (its grant excludes both).
  assign xk_drop = (ex_take && !cont && !sc_nop) || (!dev_take && rd_i && rd_excl_i)
                || (start_wr && !ex_take && (st_addr[31:2] == xk_word_q));
  assign start_wr = (dev_take && dev_req_i.we) || (!dev_take && wr_i) || (ex_take && !ex_amo_i);

  // Request of this cycle: a device access, an uncached read, a drained store or an exclusive
  // SC or AMO (word accesses).
  always_comb begin
    if (ex_take) begin
      st_addr = {ex_addr_i[31:2], 2'b00};
      st_be   = 4'hf;
      st_data = ex_data_i;
      st_user = ex_user_i;
    end else if (dev_take) begin
      st_addr = dev_req_i.addr;
      st_be   = dev_req_i.be;
      st_data = dev_req_i.wdata;
      st_user = dev_req_i.user;
    end else if (wr_i) begin
      st_addr = {wr_addr_i[31:3], (wr_be_i[7:4] != '0), 2'b00};
      st_be   = (wr_be_i[7:4] != '0) ? wr_be_i[7:4] : wr_be_i[3:0];
      st_data = (wr_be_i[7:4] != '0) ? wr_data_i[63:32] : wr_data_i[31:0];
      st_user = wr_user_i;
    end else begin
      st_addr = {rd_addr_i[31:2], 2'b00};
      st_be   = 4'hf;
      st_data = '0;
      st_user = rd_user_i;
    end
  end

  // Outcomes of an exclusive transfer in this cycle. An AMO whose exclusive write was answered
  // OKAY tries again (a new exclusive read) while it has retries left.
  logic b_end;  // a write ends with B, or with a timeout while its W beat is still owed
  logic r_end;  // a read ends with R or its timeout
  logic x_rd_fail;  // an exclusive read answered OKAY (no monitor at the slave)
  logic x_wr_fail;  // an exclusive write answered OKAY (nothing written)
  logic amo_retry;  // the AMO makes another attempt
  logic amo_go;  // the AMO's exclusive read succeeded: compute and write

  assign b_end     = ((state_q == UC_B) || (state_q == UC_AW)) && b_valid_i;
  assign r_end     = (state_q == UC_R) && r_valid_i;
  assign x_rd_fail = r_end && excl_q && !r_err_i && !r_exok_i;
  assign x_wr_fail = b_end && excl_q && !b_err_i && !b_exok_i;
  assign amo_retry = x_wr_fail && xamo_q && (tries_q < limit_q);
  assign amo_go    = r_end && xamo_q && !r_err_i && r_exok_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      UC_IDLE: begin
        if (cont) state_d = xw_bad_q ? UC_IDLE : UC_AW;
        else if (start) state_d = start_wr ? UC_AW : UC_AR;
      end
      UC_AR:   if (ar_gnt_i) state_d = UC_R;
      UC_R: begin
        if (r_valid_i) begin
          if (amo_go) state_d = UC_ALU;
          else state_d = UC_IDLE;
        end
      end
      UC_ALU:  state_d = UC_IDLE;
      // A timeout completes the write even while its W beat is still owed (the master sends it).
      UC_AW: begin
        if (b_valid_i) state_d = amo_retry ? UC_AR : UC_IDLE;
        else if ((aw_done_q || aw_gnt_i) && (w_done_q || w_gnt_i)) state_d = UC_B;
      end
      UC_B:    if (b_valid_i) state_d = amo_retry ? UC_AR : UC_IDLE;
      default: state_d = UC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= UC_IDLE;
      dev_q     <= 1'b0;
      posted_q  <= 1'b0;
      aw_done_q <= 1'b0;
      w_done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      if (idle && start) begin
        dev_q     <= dev_take;
        posted_q  <= !dev_take && wr_i;
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
      end else if (cont) begin
        dev_q     <= 1'b0;
        posted_q  <= 1'b0;
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
      end else begin
        if (aw_gnt_i) aw_done_q <= 1'b1;
        if (w_gnt_i) w_done_q <= 1'b1;
      end
    end
  end

  // Exclusive state: kind, AMO operation and operand, attempts (control reset, datapath enabled).
  logic [31:0] amo_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excl_q  <= 1'b0;
      xseq_q  <= 1'b0;
      xamo_q  <= 1'b0;
      tries_q <= '0;
    end else if (cont) begin
      excl_q  <= 1'b1;
      xseq_q  <= 1'b1;
      xamo_q  <= 1'b1;
      tries_q <= xk_tries_q;
    end else if (idle && start) begin
      excl_q  <= (ex_take && !sc_nop) || (!dev_take && rd_i && rd_excl_i);
      xseq_q  <= ex_take;
      xamo_q  <= ex_take && ex_amo_i;
      tries_q <= '0;
    end else if (amo_retry) begin
      tries_q <= tries_q + 8'd1;
    end
  end

  // The AMO's answers "again" and fault, and the outcome of its read while it is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      again_q  <= 1'b0;
      xans_q   <= 1'b0;
      xw_bad_q <= 1'b0;
      xk_q     <= 1'b0;
    end else begin
      again_q <= ex_take && ex_amo_i && !cont;
      xans_q  <= cont && xw_bad_q;
      if (r_end && xamo_q) xw_bad_q <= !amo_go;
      if ((state_q == UC_ALU) || (r_end && xamo_q && !amo_go)) xk_q <= 1'b1;
      else if (cont || xk_drop) xk_q <= 1'b0;
    end
  end

  // The kept AMO's word, privilege, new word and failed attempts (from the transfer registers
  // at the end of its read; the new word in UC_ALU).
  always_ff @(posedge clk_i) begin
    if (r_end && xamo_q) begin
      xk_word_q  <= addr_q[31:2];
      xk_user_q  <= user_q;
      xk_tries_q <= tries_q;
    end
    if (state_q == UC_ALU) xk_new_q <= amo_new;
  end

  always_ff @(posedge clk_i) begin
    if (ex_take && ex_amo_i && !cont) begin
      amo_op_q  <= ex_amo_op_i;
      operand_q <= ex_data_i;
      limit_q   <= retry_limit_i;
    end
    if (amo_go) begin
      old_q <= r_word;
    end
  end

  // The LR read of the next SC: set by an LR's exclusive read answered EXOKAY, cleared by the
  // start of any other exclusive access (an SC uses it up, an AMO makes its own read).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_ok_q  <= 1'b0;
      sc_nop_q <= 1'b0;
    end else begin
      sc_nop_q <= sc_nop;
      if (ex_take) begin
        lr_ok_q <= 1'b0;
      end else if (r_end && excl_q && !xseq_q) begin
        lr_ok_q <= !r_err_i && r_exok_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_end && excl_q && !xseq_q) begin
      lr_word_q <= addr_q[31:2];
    end
  end

  ib_amo_alu u_amo_alu (
      .op_i    (amo_op_q),
      .old_i   (old_q),
      .src_i   (operand_q),
      .result_o(amo_new)
  );

  // Size and lowest byte from the byte enables (naturally aligned accesses).
  always_ff @(posedge clk_i) begin
    if (cont) begin
      user_q <= xk_user_q;
      be_q   <= 4'hf;
      data_q <= xk_new_q;
      size_q <= 3'd2;
      addr_q <= {xk_word_q, 2'd0};
    end
    if (idle && start) begin
      user_q <= st_user;
      be_q   <= st_be;
      data_q <= st_data;
      unique casez (st_be)
        4'b1111: begin
          size_q <= 3'd2;
          addr_q <= {st_addr[31:2], 2'd0};
        end
        4'b1100: begin
          size_q <= 3'd1;
          addr_q <= {st_addr[31:2], 2'd2};
        end
        4'b0011: begin
          size_q <= 3'd1;
          addr_q <= {st_addr[31:2], 2'd0};
        end
        4'b1000: begin
          size_q <= 3'd0;
          addr_q <= {st_addr[31:2], 2'd3};
        end
        4'b0100: begin
          size_q <= 3'd0;
          addr_q <= {st_addr[31:2], 2'd2};
        end
        4'b0010: begin
          size_q <= 3'd0;
          addr_q <= {st_addr[31:2], 2'd1};
        end
        default: begin
          size_q <= 3'd0;
          addr_q <= {st_addr[31:2], 2'd0};
        end
      endcase
    end
  end

  // AXI requests.
  assign ar_valid_o = (state_q == UC_AR);
  assign ar_addr_o  = addr_q;
  assign ar_size_o  = size_q;
  assign ar_cache_o = dev_q ? AxCacheDevice : AxCacheNormalNc;
  assign ar_user_o  = user_q;
  assign ar_lock_o  = excl_q;
  assign aw_valid_o = (state_q == UC_AW) && !aw_done_q;
  assign aw_addr_o  = addr_q;
  assign aw_size_o  = size_q;
  assign aw_cache_o = dev_q ? AxCacheDevice : AxCacheNormalNc;
  assign aw_user_o  = user_q;
  assign aw_lock_o  = excl_q;
  assign w_valid_o  = (state_q == UC_AW) && !w_done_q;

  if (AxiDw == 64) begin : g_lanes64
    assign w_data_o = {data_q, data_q};
    assign w_strb_o = addr_q[2] ? {be_q, 4'b0000} : {4'b0000, be_q};
    assign r_word   = addr_q[2] ? r_data_i[63:32] : r_data_i[31:0];
  end else begin : g_lanes32
    assign w_data_o = data_q;
    assign w_strb_o = be_q;
    assign r_word   = r_data_i[31:0];
  end

  // Answers, registered: rd_done_o, dev_rsp_valid_o and the B-answered ex_done_o pulse in the
  // cycle after the R or B that ends the transfer, so that the LSU's stall and the cache's read
  // answer see registers only. An exclusive read answered OKAY is an error (the slave cannot
  // pair it with a write).
  logic        rd_done_q;
  logic        rd_err_q;
  logic [31:0] rd_data_q;
  logic        dev_rsp_valid_q;
  logic        dev_err_q;
  logic        b_err_q;  // with b_ans_q: the write's access fault
  logic        b_fail_q;  // with b_ans_q: the SC failed (answered OKAY)
  logic        b_again_q;  // with b_ans_q: the AMO tries again (a new exclusive read started)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_done_q       <= 1'b0;
      dev_rsp_valid_q <= 1'b0;
      b_ans_q         <= 1'b0;
    end else begin
      rd_done_q       <= r_end && !dev_q && !xseq_q;
      dev_rsp_valid_q <= dev_q && (r_end || b_end);
      b_ans_q         <= xseq_q && b_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_end) begin
      rd_data_q <= r_word;
      rd_err_q  <= r_err_i || (excl_q && !r_exok_i);
    end
    if (r_end || b_end) begin
      dev_err_q <= (state_q == UC_R) ? r_err_i : b_err_i;
    end
    if (b_end) begin
      b_err_q   <= b_err_i || (xamo_q && !b_exok_i && !amo_retry);
      b_fail_q  <= !xamo_q && !b_err_i && !b_exok_i;
      b_again_q <= amo_retry;
    end
  end

  assign idle_o          = idle;
  assign wr_owed_o       = posted_q && !idle;
  assign rd_done_o       = rd_done_q;
  assign rd_data_o       = rd_data_q;
  assign rd_err_o        = rd_err_q;
  assign dev_rsp_valid_o = dev_rsp_valid_q;

  // SC: done the cycle after its B. AMO: "again" the cycle after its start and the cycle after a
  // failed write's B with a retry left (a new exclusive read started); done the cycle after the
  // last B, or (a fault) the cycle after the request again when its read failed. The registered
  // answers never meet: each follows its own start or B by one cycle, and the path takes no SC
  // or AMO while one is due (ex_gnt_o).
  assign ex_done_o       = sc_nop_q || again_q || xans_q || b_ans_q;
  assign ex_again_o      = again_q || (b_ans_q && b_again_q);
  assign ex_rdata_o      = old_q;
  assign ex_err_o        = xans_q || (b_ans_q && b_err_q);
  assign ex_sc_fail_o    = sc_nop_q || (b_ans_q && b_fail_q);
  assign excl_fail_o     = x_wr_fail;
  assign xerr_o          = x_rd_fail || (x_wr_fail && xamo_q && !amo_retry);
  assign xerr_synd_o     = x_rd_fail ? XSyndNoMon : XSyndRetry;

  always_comb begin
    dev_rsp_o       = '0;
    dev_rsp_o.rdata = rd_data_q;
    dev_rsp_o.err   = dev_err_q;
  end

  assign err_o        = (r_end && r_err_i) || (b_end && b_err_i);
  assign err_posted_o = posted_q;
  assign err_addr_o   = addr_q;

  // Lanes come from the byte enables: the low address bits of the requests are not needed.
  logic unused_addr;
  assign unused_addr = ^{rd_addr_i[1:0], wr_addr_i[2:0], st_addr[1:0]};

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_i || wr_i) |-> idle_o && !dev_valid_i && !(rd_i && wr_i));
  // An exclusive transfer is a word; its write follows its read on one ID (the master's).
  a_excl_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ar_valid_o || aw_valid_o) && excl_q |-> (size_q == 3'd2) && !dev_q && !posted_q);
  // The LSU withdraws a request that waits for its grant while an interrupt is requested; one
  // presented again in the next cycle is the same.
  a_ex_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_valid_i && !ex_gnt_o |=> !ex_valid_i || $stable(
      {ex_amo_i, ex_amo_op_i, ex_addr_i, ex_data_i, ex_user_i}
  ));
  // An AMO makes at most retry_limit_i + 1 attempts.
  a_tries_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    xamo_q && (state_q != UC_IDLE) |-> tries_q <= limit_q);
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> state_q == UC_R);
  // An AMO's write is issued only from its request again after an EXOKAY read; it is answered
  // "again" only while it has started a read.
  a_xw_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == UC_AW) && $changed(
      state_q
  ) && xamo_q |-> $past(
      cont && !xw_bad_q
  ));
  a_again_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_done_o && ex_again_o |-> (state_q == UC_AR) || (state_d == UC_AR));
  // The answers of the sequenced port never meet (ex_done_o is one answer per cycle).
  a_ex_answer_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sc_nop_q, again_q, xans_q, b_ans_q}
  ));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> b_end);
  a_dev_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dev_valid_i && !dev_ready_o |=> dev_valid_i && $stable(
      dev_req_i
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_dcache_uc
