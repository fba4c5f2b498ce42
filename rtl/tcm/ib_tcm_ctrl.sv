// ib_tcm_ctrl: one tightly coupled memory (instanced as ITCM and DTCM): two banks interleaved on
// 64-bit words (bank = addr[3]), SECDED (39,32) per 32-bit half, read-modify-write of partial
// halves, per-bank arbitration of five requesters and a write-back register per bank, with lock
// and starvation counters for the AXI slave, the store-buffer drain and the scrubber; error
// injection.
// Handshakes: valid/gnt per requester; the grant is combinational from valid, addr[3] and
// registered bank state (busy, lock, starve, hold, turn). Priority per bank: core B, core A,
// drain, AXI, write-back of a corrected read, scrubber; a locked bank grants only core A; a
// starving AXI, drain or scrub request wins its bank (AXI and drain alternate when both starve;
// a starving scrubber goes first when it is its turn or no other one starves), except that in
// the first free cycle after such a win a core request goes first.
// Latency: a read granted in t answers in t+1 (rsp_valid, corrected data, corr/uncorr per half);
// a full-half write is written in t; a partial half and a core port's write in t+1 (bank busy);
// axi_wr_err_o in t+1; error events are registered, in t+2 (one port per bank and half);
// a corrected half is queued for write-back at the end of t+1; inject_done_o in t+1. A data-port
// read dropped by the core (data_drop_i in t+1), or outside the window (an unused EX read, which
// reads the row of its low address bits), reports no event and queues no write-back.
// data_stale_o (registered) is high from the cycle after a write to the word of the data port's
// last granted read is granted until the data port's next read is granted.
// Specification: chapter "TCM controller and AXI4 slave port".
module ib_tcm_ctrl
  import ib_pkg::*;
#(
    parameter  ib_cfg_t            Cfg        = IbCfgDefault,
    parameter  int unsigned        SizeBytes  = Cfg.DtcmBytes,
    parameter  logic        [31:0] BaseAddr   = Cfg.DtcmBase,
    parameter  ib_err_src_e        ErrSrc     = ESRC_DTCM,
    // Core port A carries instruction fetches (ITCM): a fetch may be on a wrong path, so its
    // uncorrectable errors are logged as latent; the core traps only when the instruction
    // reaches commit.
    parameter  bit                 CoreAFetch = 1'b0,
    parameter  type                tcm_req_t  = ib_tcm_req_t,
    parameter  type                mem_rsp_t  = ib_mem_rsp_t,
    localparam int unsigned        Rows       = SizeBytes / 16,
    localparam int unsigned        RowW       = $clog2(Rows),
    localparam int unsigned        LostW      = $bits(Cfg.TcmStarveReset)
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Core primary port (fetch for ITCM, data for DTCM)
    input logic core_a_valid_i,  // request
    input tcm_req_t core_a_req_i,  // address, we, byte enables, data, lock
    output logic core_a_gnt_o,  // granted in this cycle
    output logic core_a_rsp_valid_o,  // read response (cycle after the grant)
    output mem_rsp_t core_a_rsp_o,  // corrected data and error flags
    // Core secondary port (data loads into ITCM), wins over port A
    input logic core_b_valid_i,  // request
    input tcm_req_t core_b_req_i,  // request payload
    output logic core_b_gnt_o,  // granted in this cycle
    output logic core_b_rsp_valid_o,  // read response
    output mem_rsp_t core_b_rsp_o,  // corrected data and error flags
    // Store-buffer drain (writes only)
    input logic drain_valid_i,  // request
    input tcm_req_t drain_req_i,  // request payload
    output logic drain_gnt_o,  // granted in this cycle
    // AXI slave
    input logic axi_valid_i,  // request
    input tcm_req_t axi_req_i,  // request payload
    output logic axi_gnt_o,  // granted in this cycle
    output logic axi_rsp_valid_o,  // read response
    output mem_rsp_t axi_rsp_o,  // corrected data and error flags
    output logic axi_wr_err_o,  // after a write grant: half not merged
    // Scrubber
    input logic scrub_valid_i,  // request
    input tcm_req_t scrub_req_i,  // request payload
    output logic scrub_gnt_o,  // granted in this cycle
    output logic scrub_rsp_valid_o,  // read response
    output mem_rsp_t scrub_rsp_o,  // corrected data and error flags
    // Configuration
    input logic [LostW-1:0] starve_limit_i,  // lost cycles before AXI/drain wins
    input logic [LostW-1:0] scrub_limit_i,  // lost cycles before the scrubber wins
    // Error events toward the fault collector, one port per bank and half (bank * 2 + half)
    output logic [IbErrTcmDets-1:0] err_valid_o,  // an event (registered)
    output ib_err_event_t [IbErrTcmDets-1:0] err_o,  // source, class, requester, address
    // Error injection (fault collector): flip bits of the next written code word
    input logic inject_arm_i,  // armed until inject_done_o
    input logic [IbEccWordW-1:0] inject_mask_i,  // bits inverted (check bits 38:32)
    output logic inject_done_o,  // applied (one cycle, t+1)
    // Double-width read on core port A (fetch): with core_a_valid_i, also read the following
    // 64-bit word; granted together with core_a_gnt_o, answered with core_a_rsp_valid_o
    input logic core_a_dbl_i,  // read the following word too
    output logic core_a_dbl_gnt_o,  // the following word is read in this cycle
    output mem_rsp_t core_a_rsp_hi_o,  // the following word (after a double grant)
    // Core data port (core B with CoreAFetch, else core A): its read granted in the last cycle
    // was dropped by the core (a read of a load held in EX that found an error): no error event,
    // no write-back from it
    input logic data_drop_i,
    // ... a write (not a write-back) was granted to the word of its last granted read since
    // that read (registered)
    output logic data_stale_o
);

  // Requester indices in priority order (index 0 wins, ib_tcm_pkg); ReqFix0 and ReqFix1 are the
  // write-backs of corrected reads of bank 0 and bank 1.
  localparam int unsigned ReqCoreB = ib_tcm_pkg::TcmReqCoreB;
  localparam int unsigned ReqCoreA = ib_tcm_pkg::TcmReqCoreA;
  localparam int unsigned ReqDrain = ib_tcm_pkg::TcmReqDrain;
  localparam int unsigned ReqAxi = ib_tcm_pkg::TcmReqAxi;
  localparam int unsigned ReqFix0 = ib_tcm_pkg::TcmReqFix0;
  localparam int unsigned ReqFix1 = ib_tcm_pkg::TcmReqFix1;
  localparam int unsigned ReqScrub = ib_tcm_pkg::TcmReqScrub;
  localparam int unsigned NumReq = ib_tcm_pkg::TcmNumReq;
  localparam int unsigned NumBanks = ib_tcm_pkg::TcmNumBanks;
  localparam int unsigned BankBit = 3;  // address bit that selects the bank (2:0 the byte)
  localparam int unsigned RowLsb = BankBit + 1;  // lowest row address bit

  // Requester code of each index, for the error events. The write-backs only write full halves
  // (no read, no event); they carry the scrubber's code.
  localparam ib_err_req_e ReqCode[NumReq] = '{
      EREQ_CORE_B,
      EREQ_CORE_A,
      EREQ_DRAIN,
      EREQ_AXI,
      EREQ_SCRUB,
      EREQ_SCRUB,
      EREQ_SCRUB
  };

  // Elaboration checks
  if ((SizeBytes & (SizeBytes - 1)) != 0 || SizeBytes < 8 * 1024) begin : g_size_err
    $error("ib_tcm_ctrl: SizeBytes %0d must be a power of two of at least 8 KiB", SizeBytes);
  end
  if ((BaseAddr & (SizeBytes - 1)) != 0) begin : g_base_err
    $error("ib_tcm_ctrl: BaseAddr must be aligned to SizeBytes");
  end
  if ($bits(core_a_req_i.wdata) != IbTcmW || $bits(core_a_req_i.be) != IbTcmBeW) begin : g_w_err
    $error("ib_tcm_ctrl: tcm_req_t must carry a 64-bit word with 8 byte enables");
  end
  if (IbErrTcmDets != 4) begin : g_det_err
    $error("ib_tcm_ctrl: one error event port per bank and half (IbErrTcmDets = 4)");
  end

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  tcm_req_t req[NumReq];  // request per requester (index order = priority)

  logic [NumReq-1:0] req_valid;
  logic [NumReq-1:0] req_bank;  // bank addressed by each requester
  logic [NumReq-1:0] req_we;  // write
  logic [NumReq-1:0] req_wr;  // a write of a requester that may write (not the fetch port)
  logic [NumReq-1:0] gnt;

  assign req_valid[ReqCoreB] = core_b_valid_i;
  assign req_valid[ReqCoreA] = core_a_valid_i;
  assign req_valid[ReqDrain] = drain_valid_i;
  assign req_valid[ReqAxi]   = axi_valid_i;
  assign req_valid[ReqScrub] = scrub_valid_i;
  assign req[ReqCoreB]       = core_b_req_i;
  assign req[ReqCoreA]       = core_a_req_i;
  assign req[ReqDrain]       = drain_req_i;
  assign req[ReqAxi]         = axi_req_i;
  assign req[ReqScrub]       = scrub_req_i;

  // Write-back registers (one per bank, ECC recovery below): a full-half write of the corrected
  // halves of a read, requested while valid, from registers only.
  logic [NumBanks-1:0]             fix_valid_q;
  logic [NumBanks-1:0][  RowW-1:0] fix_row_q;
  logic [NumBanks-1:0][       1:0] fix_half_q;
  logic [NumBanks-1:0][IbTcmW-1:0] fix_data_q;

  // Write-back request of bank b (fixed bank address bit, full halves only).
  function automatic tcm_req_t fix_req(logic b, logic [RowW-1:0] row, logic [1:0] half,
                                       logic [IbTcmW-1:0] data);
    tcm_req_t r;
    r                    = '0;
    r.addr               = BaseAddr;
    r.addr[RowLsb+:RowW] = row;
    r.addr[BankBit]      = b;
    r.we                 = 1'b1;
    r.be                 = {{4{half[1]}}, {4{half[0]}}};
    r.wdata              = data;
    return r;
  endfunction

  assign req_valid[ReqFix0] = fix_valid_q[0];
  assign req_valid[ReqFix1] = fix_valid_q[1];
  assign req[ReqFix0]       = fix_req(1'b0, fix_row_q[0], fix_half_q[0], fix_data_q[0]);
  assign req[ReqFix1]       = fix_req(1'b1, fix_row_q[1], fix_half_q[1], fix_data_q[1]);

  // The core ports' requests arrive late in the cycle (the fetch's next pc, the LSU's address
  // add): their writes (the LSU's DTCM sequences; core A of the ITCM, the fetch port, never
  // writes) are left out of the write select and deferred, written by the bank in the next cycle
  // from registers, so that no path runs from a core request into the RAMs' write data.
  localparam logic [NumReq-1:0] CoreReqs = (NumReq'(1) << ReqCoreA) | (NumReq'(1) << ReqCoreB);
  localparam logic [NumReq-1:0] WrCap = ~CoreReqs;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      req_bank[r] = req[r].addr[BankBit];
      req_we[r]   = req[r].we;
      req_wr[r]   = req[r].we && WrCap[r];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Arbitration (ib_tcm_arb): grants, write selects, lock, starvation counters, hold and turns
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0]             busy;  // second cycle of a read-modify-write (from the bank)
  logic [NumBanks-1:0]             lock_q;  // reserved for core A (AMO)
  logic [NumBanks-1:0][NumReq-1:0] bank_req;  // requests of each bank
  logic [NumBanks-1:0][NumReq-1:0] bank_gnt;  // one-hot grant per bank
  logic [NumBanks-1:0][NumReq-1:0] bank_wsel;  // one-hot write select per bank
  logic [NumBanks-1:0][NumReq-1:0] other_gnt;  // grant among the non-core requesters (early)
  logic [NumBanks-1:0]             core_b_take;  // core B is granted the bank (late)
  logic [NumBanks-1:0]             core_a_take;  // core A is granted the bank (late)
  logic [NumBanks-1:0]             core_take;  // either core is (late, in parallel)

  ib_tcm_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (req_valid),
      .req_bank_i      (req_bank),
      .req_wr_i        (req_wr),
      .core_a_lock_rd_i(!req[ReqCoreA].we && req[ReqCoreA].lock),
      .busy_i          (busy),
      .starve_limit_i  (starve_limit_i),
      .scrub_limit_i   (scrub_limit_i),
      .bank_req_o      (bank_req),
      .bank_gnt_o      (bank_gnt),
      .bank_wsel_o     (bank_wsel),
      .other_gnt_o     (other_gnt),
      .core_b_take_o   (core_b_take),
      .core_a_take_o   (core_a_take),
      .core_take_o     (core_take),
      .lock_o          (lock_q)
  );

  assign gnt          = bank_gnt[0] | bank_gnt[1];
  assign core_a_gnt_o = gnt[ReqCoreA];
  assign core_b_gnt_o = gnt[ReqCoreB];
  // gnt[ReqFix0], gnt[ReqFix1]: used by the write-back registers.
  assign drain_gnt_o  = gnt[ReqDrain];
  assign axi_gnt_o    = gnt[ReqAxi];
  assign scrub_gnt_o  = gnt[ReqScrub];

  // ---------------------------------------------------------------------------------------------
  // Double-width read of core A: the following word is in the other bank (in the next row when
  // core A's word is in bank 1). It is read when core A requests it and the other bank has no
  // request, no busy cycle and no lock, so no requester loses a cycle to it. The read does not
  // wait for core A's grant (the other bank's RAM enable stays as short as its arbitration); it
  // counts as granted only with core A's grant and when the word lies inside the TCM. When core
  // A's word is the last one, the row wraps and the read is for nothing: it is treated as
  // dropped (no event, no write-back), so the all-ones compare of the row stays off the RAM
  // address path.
  // ---------------------------------------------------------------------------------------------
  logic                      a2_other;  // bank of the following word
  logic                      a2_last;  // core A's word is the last one of the TCM
  logic                      a2_rd;  // the following word is read in this cycle
  logic [NumBanks-1:0]       a2_free;  // per bank: no busy cycle, no lock, no early request
  // Early part and result kept as nets of their own (as the takes in ib_tcm_arb): the late bank
  // bits enter last.
  (* keep *)
  logic [NumBanks-1:0]       a2_ok;  // per bank: a double request and the bank free
  (* keep *)
  logic [NumBanks-1:0]       a2_on;  // per bank: it carries that read
  logic [NumBanks-1:0][31:0] a2_addr;  // per bank: its address, when that bank carries it
  logic [    RowW-1:0]       a2_carry;  // row bit flips in the increment

  assign a2_other = !req_bank[ReqCoreA];
  assign a2_last  = req_bank[ReqCoreA] && (req[ReqCoreA].addr[RowLsb+:RowW] == '1);
  // A double request is a read (checked below): its write flag, late like the address, is not
  // looked at. Bank b carries the read when core A's word is in the other bank and b is free: no
  // busy cycle, no lock, no request. Of the requests, the early ones and the registers are
  // looked at first (a2_free); core B's request of the bank and core A's bank bit last, as in
  // a core's take (core A itself requests the other bank).
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      a2_free[b] = !busy[b] && !lock_q[b] && ((bank_req[b] & ~CoreReqs) == '0);
      a2_ok[b]   = core_a_dbl_i && core_a_valid_i && a2_free[b];
      a2_on[b]   = a2_ok[b] && (req_bank[ReqCoreA] != 1'(b)) && !bank_req[b][ReqCoreB];
    end
  end
  assign a2_rd = a2_on != '0;

  // Row of the following word per bank: bank 1 holds it in core A's row (core A in bank 0), bank
  // 0 in the next row (core A in bank 1), formed as a parallel prefix: bit i flips when every
  // lower bit is set (an AND tree of the core address, no carry chain).
  for (genvar i = 0; i < RowW; i++) begin : g_a2_inc
    if (i == 0) begin : g_lsb
      assign a2_carry[i] = 1'b1;
    end else begin : g_bit
      assign a2_carry[i] = &req[ReqCoreA].addr[RowLsb+:i];
    end
  end

  always_comb begin
    a2_addr[1]               = req[ReqCoreA].addr;
    a2_addr[1][BankBit]      = 1'b1;
    a2_addr[0]               = req[ReqCoreA].addr;
    a2_addr[0][BankBit]      = 1'b0;
    a2_addr[0][RowLsb+:RowW] = req[ReqCoreA].addr[RowLsb+:RowW] ^ a2_carry;
  end

  assign core_a_dbl_gnt_o = a2_rd && !a2_last && gnt[ReqCoreA];

  // ---------------------------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NumLate = 3;  // late requesters of a bank: core B, core A, double read
  localparam int unsigned LateB = 0;
  localparam int unsigned LateA = 1;
  localparam int unsigned LateA2 = 2;

  logic [NumBanks-1:0][RowW-1:0] acc_row;  // row of the bank's access (at its RAMs)
  logic [NumBanks-1:0][IbTcmBeW-1:0] acc_be;  // byte enables of the selected write per bank
  logic [NumBanks-1:0][IbTcmW-1:0] acc_wdata;  // its data
  // The other requesters' access, early, kept as nets of their own (as in ib_tcm_arb).
  (* keep *)
  logic [NumBanks-1:0] oth_valid;  // the other requesters' grant (early)
  (* keep *)
  logic [NumBanks-1:0][RowW-1:0] oth_row;  // row of the other requesters' granted access
  (* keep *)
  logic [NumBanks-1:0] oth_we;  // ... it is a write
  logic [NumBanks-1:0][NumLate-1:0] late_sel;  // the late requester that takes the bank
  logic [NumBanks-1:0] late;  // some late requester takes the bank
  logic [NumBanks-1:0][NumLate-1:0][RowW-1:0] late_row;  // the late requesters' rows
  logic [NumBanks-1:0] acc_def;  // a core port's write is granted, written in the next cycle
  logic [NumBanks-1:0] def_sel_b;  // the core write that may be granted is core B's
  logic [NumBanks-1:0][IbTcmBeW-1:0] def_be;  // its byte enables
  logic [NumBanks-1:0][IbTcmW-1:0] def_wdata;  // its data
  logic [IbEccWordW-1:0] def_flip;  // flips a deferred write may carry
  logic [NumBanks-1:0] inj_def;  // the bank's deferred write carries them
  ib_err_req_e acc_who[NumBanks];  // requester of the access
  ib_err_req_e acc_who_q[NumBanks];  // requester of the last access

  logic [NumBanks-1:0][IbTcmW-1:0] rd_data;  // corrected read data
  logic [NumBanks-1:0][1:0] rd_valid;  // half read in the previous cycle
  logic [NumBanks-1:0][1:0] rd_single;  // corrected error per half
  logic [NumBanks-1:0][1:0] rd_double;  // uncorrectable error per half
  logic [NumBanks-1:0][1:0] rmw_drop;  // merge of the half dropped
  logic [NumBanks-1:0][RowW-1:0] acc_row_q;  // row of the last access
  logic [NumBanks-1:0][IbEccWordW-1:0] acc_flip;  // injected bit flips of the access

  logic [NumBanks-1:0][1:0][IbSyndW-1:0] rd_synd;  // syndrome per half

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    // Multiplexers of the granted access, built so that the late core requests enter last: the
    // AND-OR of the other requesters under their early grant; the late requesters (core B,
    // core A, the double read; one-hot: core A's take excludes core B's, the double read needs
    // a bank without requests) are selected over it in the bank, in the last AND-OR in front of
    // the RAM pins. Byte enables and data of the selected write (equal to the granted one when
    // a write is granted; a read ignores them). The core write that may be granted: core B's
    // when it requests a write of the bank that the lock does not keep for core A, else core
    // A's (the bank uses it only when it grants a core write), into the bank's registers only.
    always_comb begin
      oth_row[b]   = '0;
      oth_we[b]    = 1'b0;
      acc_be[b]    = '0;
      acc_wdata[b] = '0;
      for (int unsigned r = 0; r < NumReq; r++) begin
        oth_row[b]   = oth_row[b] | (other_gnt[b][r] ? req[r].addr[RowLsb+:RowW] : '0);
        oth_we[b]    = oth_we[b] | (other_gnt[b][r] && req[r].we);
        acc_be[b]    = acc_be[b] | (bank_wsel[b][r] ? req[r].be : '0);
        acc_wdata[b] = acc_wdata[b] | (bank_wsel[b][r] ? req[r].wdata : '0);
      end
    end

    assign oth_valid[b] = |other_gnt[b];
    assign late_sel[b][LateB] = core_b_take[b];
    assign late_sel[b][LateA] = core_a_take[b];
    assign late_sel[b][LateA2] = a2_on[b];
    assign late[b] = core_take[b] || a2_on[b];
    assign late_row[b][LateB] = req[ReqCoreB].addr[RowLsb+:RowW];
    assign late_row[b][LateA] = req[ReqCoreA].addr[RowLsb+:RowW];
    assign late_row[b][LateA2] = a2_addr[b][RowLsb+:RowW];
    assign acc_def[b]   = (core_b_take[b] && req[ReqCoreB].we)
                       || (core_a_take[b] && req[ReqCoreA].we);
    assign def_sel_b[b] = bank_req[b][ReqCoreB] && req[ReqCoreB].we && !lock_q[b];
    assign def_be[b] = def_sel_b[b] ? req[ReqCoreB].be : req[ReqCoreA].be;
    assign def_wdata[b] = def_sel_b[b] ? req[ReqCoreB].wdata : req[ReqCoreA].wdata;

    ib_tcm_bank #(
        .Cfg    (Cfg),
        .Rows   (Rows),
        .NumLate(NumLate)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .acc_oth_i  (oth_valid[b]),
        .acc_we_i   (oth_we[b]),
        .acc_defer_i(acc_def[b]),
        .acc_row_i  (oth_row[b]),
        .late_sel_i (late_sel[b]),
        .late_i     (late[b]),
        .late_row_i (late_row[b]),
        .acc_be_i   (acc_be[b]),
        .acc_wdata_i(acc_wdata[b]),
        .acc_flip_i (acc_flip[b]),
        .def_be_i   (def_be[b]),
        .def_wdata_i(def_wdata[b]),
        .def_flip_i (def_flip),
        .def_inj_i  (inj_def[b]),
        .busy_o     (busy[b]),
        .rmw_drop_o (rmw_drop[b]),
        .row_o      (acc_row[b]),
        .rd_valid_o (rd_valid[b]),
        .rd_data_o  (rd_data[b]),
        .rd_single_o(rd_single[b]),
        .rd_double_o(rd_double[b]),
        .rd_synd_o  (rd_synd[b])
    );

    // Requester and address of the access, for the error events of the next cycle: datapath,
    // taken in every cycle in which the bank may grant (the grant comes late); read in the next
    // cycle only for halves read in this one.
    always_comb begin
      acc_who[b] = EREQ_SCRUB;
      for (int unsigned r = 0; r < NumReq; r++) begin
        if (other_gnt[b][r]) acc_who[b] = ReqCode[r];
      end
      if (a2_on[b]) acc_who[b] = EREQ_CORE_A;
      if (core_a_take[b]) acc_who[b] = EREQ_CORE_A;
      if (core_b_take[b]) acc_who[b] = EREQ_CORE_B;
    end

    always_ff @(posedge clk_i) begin
      if (!busy[b]) begin
        acc_row_q[b] <= acc_row[b];
        acc_who_q[b] <= acc_who[b];
      end
    end
  end

  // A dropped data read checked in this cycle (its bank's last access was the data port's read):
  // the core reads the word again, and that read reports and corrects the error.
  localparam ib_err_req_e DataCode = CoreAFetch ? EREQ_CORE_B : EREQ_CORE_A;
  localparam int unsigned ReqData = CoreAFetch ? ReqCoreB : ReqCoreA;

  // A data-port read outside the window: the core's EX read goes to the port of the base
  // register's region before the address is known; when the address left the window (the LSU
  // chapter, region decode) the read is never used. The bank reads the row of the address's low
  // bits; the read is treated as dropped (no event, no write-back), the response is not used.
  // Decoded from the address's upper bits (the adder's output), registered per bank with the
  // requester of the access.
  logic                data_out;  // the data port's request lies outside the window
  logic [NumBanks-1:0] acc_out_q;  // the bank's last access was such a read, or a wrapped
                                   // read of a double request (core A at the last word)
  logic [NumBanks-1:0] rd_dropped;

  assign data_out = !ib_in_tcm(req[ReqData].addr, BaseAddr, SizeBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_out_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        acc_out_q[b] <= (bank_gnt[b][ReqData] && !req_we[ReqData] && data_out)
                     || (a2_on[b] && a2_last);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      rd_dropped[b] = (data_drop_i && (acc_who_q[b] == DataCode)) || acc_out_q[b];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // ECC recovery: write-back of the corrected halves of a read (bank b read in t, checked in
  // t+1). The register is loaded at the end of t+1 when it is empty, the read found a corrected
  // half and no write to the same row is granted in t+1; a granted write of another requester to
  // its row cancels it, so a newer write is never overwritten with the older corrected data. The
  // second cycle of a read-modify-write (busy) is not a read: the merge corrects the word itself.
  // ---------------------------------------------------------------------------------------------
  logic [NumBanks-1:0] acc_wr_row;  // a write to the write-back register's row is granted
  logic [NumBanks-1:0] fix_load;  // load the write-back register's data (it is empty)
  logic [NumBanks-1:0] fix_hit;  // a write to the corrected read's row is granted: no load
  logic [NumBanks-1:0] fix_gnt;  // the write-back is granted
  logic [NumBanks-1:0] fix_valid_d;
  logic [NumBanks-1:0][1:0] fix_single;  // corrected halves of the read checked in this cycle

  // Row compares per requester, in parallel with the arbitration, so that the late grant only
  // selects their results: the write-back register's row, and the row read in the last cycle.
  logic [NumBanks-1:0][NumReq-1:0] wr_row_fix;  // requester writes the write-back's row
  logic [NumBanks-1:0][NumReq-1:0] wr_row_rd;  // ... the row of the read checked now

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        wr_row_fix[b][r] = req[r].addr[RowLsb+:RowW] == fix_row_q[b];
        wr_row_rd[b][r]  = req[r].addr[RowLsb+:RowW] == acc_row_q[b];
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      fix_gnt[b]    = gnt[ReqFix0+b];
      fix_single[b] = rd_single[b] & ~rd_double[b];
      acc_wr_row[b] = 1'b0;
      fix_hit[b]    = 1'b0;
      for (int unsigned r = 0; r < NumReq; r++) begin
        acc_wr_row[b] = acc_wr_row[b] || (bank_gnt[b][r] && req_we[r] && (r != ReqFix0 + b)
                                          && wr_row_fix[b][r]);
        fix_hit[b] = fix_hit[b] || (bank_gnt[b][r] && req_we[r] && wr_row_rd[b][r]);
      end
      fix_load[b] = !fix_valid_q[b] && !busy[b] && (fix_single[b] != '0) && !rd_dropped[b];
      fix_valid_d[b] = (fix_load[b] && !fix_hit[b])
                    || (fix_valid_q[b] && !fix_gnt[b] && !acc_wr_row[b]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= '0;
    end else begin
      fix_valid_q <= fix_valid_d;
    end
  end

  // Row, halves and corrected data: datapath, loaded with the register.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (fix_load[b]) begin
        fix_row_q[b]  <= acc_row_q[b];
        fix_half_q[b] <= fix_single[b];
        fix_data_q[b] <= rd_data[b];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Data port's last read: the core keeps the answer of a read of a load held in EX and asks for
  // the word again only when a write to it has been granted since (a write granted in c is
  // reported in c+1). Write-backs are not counted: they write the corrected value of the word.
  // ---------------------------------------------------------------------------------------------
  logic            data_rd;  // the data port's read is granted in this cycle
  logic            data_wr_hit;  // a write to the word of its last read is granted
  logic            data_stale_q;
  logic            watch_bank_q;  // bank and row of the data port's last granted read
  logic [RowW-1:0] watch_row_q;

  assign data_rd = gnt[ReqData] && !req_we[ReqData];

  // Compared per requester (a write of any requester but the write-backs), the grant selecting.
  logic [NumReq-1:0] wr_watch;  // requester writes the watched word

  always_comb begin
    data_wr_hit = 1'b0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      wr_watch[r] = req_we[r] && (r != ReqFix0) && (r != ReqFix1)
                 && (req_bank[r] == watch_bank_q) && (req[r].addr[RowLsb+:RowW] == watch_row_q);
      data_wr_hit = data_wr_hit || (gnt[r] && wr_watch[r]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_stale_q <= 1'b1;
    end else begin
      data_stale_q <= !data_rd && (data_stale_q || data_wr_hit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_rd) begin
      watch_bank_q <= req_bank[ReqData];
      watch_row_q  <= req[ReqData].addr[RowLsb+:RowW];
    end
  end

  assign data_stale_o = data_stale_q;

  // ---------------------------------------------------------------------------------------------
  // Error injection: the next write granted to core A, core B, the drain or the AXI slave that
  // writes a half carries the flip (when both banks' selected writes could carry it, bank 0's; a
  // core port's deferred write when no selected write could); used until the arm input falls,
  // so a still-high arm after the done pulse flips nothing more.
  // ---------------------------------------------------------------------------------------------
  localparam logic [NumReq-1:0] InjMask = (NumReq'(1) << ReqCoreB) | (NumReq'(1) << ReqCoreA)
                                        | (NumReq'(1) << ReqDrain) | (NumReq'(1) << ReqAxi);

  logic [NumBanks-1:0] inj_carrier;  // the bank's selected write may carry the flip
  logic [NumBanks-1:0] inj_flip;  // the flip goes into the bank's selected write
  logic [NumBanks-1:0] inj_apply;  // ... and that write is granted
  logic [NumBanks-1:0] inj_def_carrier;  // a core port's deferred write is granted to the bank
  logic                inj_used_q;  // applied; waiting for the arm to fall
  logic                inj_done_q;

  // The flip follows the write select, not the grant (the write data does not wait for the
  // grant); it counts as applied only when that write is granted. A deferred write takes the
  // flips into the bank's registers (def_flip, from early signals); the late grant only marks
  // that it carries them (inj_def, one flop in the bank).
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      inj_carrier[b] = ((bank_wsel[b] & InjMask) != '0) && (acc_be[b] != '0);
      // The core write granted with a byte enabled: each core's take with its own request's
      // write flag and byte enables (def_be follows the take, a_def_sel), in parallel.
      inj_def_carrier[b] = (core_b_take[b] && req[ReqCoreB].we && (req[ReqCoreB].be != '0))
                        || (core_a_take[b] && req[ReqCoreA].we && (req[ReqCoreA].be != '0));
    end
    inj_flip[0] = inject_arm_i && !inj_used_q && inj_carrier[0];
    inj_flip[1] = inject_arm_i && !inj_used_q && inj_carrier[1] && !inj_carrier[0];
    def_flip = (inject_arm_i && !inj_used_q && (inj_carrier == '0)) ? inject_mask_i : '0;
    inj_def[0] = inject_arm_i && !inj_used_q && (inj_carrier == '0) && inj_def_carrier[0];
    inj_def[1]  = inject_arm_i && !inj_used_q && (inj_carrier == '0) && inj_def_carrier[1]
               && !inj_def_carrier[0];
    for (int unsigned b = 0; b < NumBanks; b++) begin
      acc_flip[b]  = inj_flip[b] ? inject_mask_i : '0;
      inj_apply[b] = (inj_flip[b] && ((bank_gnt[b] & bank_wsel[b]) != '0)) || inj_def[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_used_q <= inject_arm_i && (inj_used_q || (inj_apply != '0));
      inj_done_q <= (inj_apply != '0);
    end
  end

  assign inject_done_o = inj_done_q;

  // ---------------------------------------------------------------------------------------------
  // Read responses: each requester answers from the bank of its read granted in the last cycle.
  // ---------------------------------------------------------------------------------------------
  logic     [NumReq-1:0] rsp_valid_q;
  logic     [NumReq-1:0] rsp_bank_q;
  mem_rsp_t              rsp         [NumReq];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumReq; r++) begin
        rsp_valid_q[r] <= gnt[r] && !req_we[r];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_bank_q <= req_bank;
  end

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      rsp[r]        = '0;
      rsp[r].rdata  = rd_data[rsp_bank_q[r]];
      rsp[r].corr   = rd_single[rsp_bank_q[r]];
      rsp[r].uncorr = rd_double[rsp_bank_q[r]];
      rsp[r].err    = 1'b0;
    end
  end

  assign core_a_rsp_valid_o = rsp_valid_q[ReqCoreA];
  assign core_a_rsp_o       = rsp[ReqCoreA];
  // The following word of a double read comes from the other bank than core A's word.
  always_comb begin
    core_a_rsp_hi_o        = '0;
    core_a_rsp_hi_o.rdata  = rd_data[!rsp_bank_q[ReqCoreA]];
    core_a_rsp_hi_o.corr   = rd_single[!rsp_bank_q[ReqCoreA]];
    core_a_rsp_hi_o.uncorr = rd_double[!rsp_bank_q[ReqCoreA]];
  end

  assign core_b_rsp_valid_o = rsp_valid_q[ReqCoreB];
  assign core_b_rsp_o       = rsp[ReqCoreB];
  assign axi_rsp_valid_o    = rsp_valid_q[ReqAxi];
  assign axi_rsp_o          = rsp[ReqAxi];
  assign scrub_rsp_valid_o  = rsp_valid_q[ReqScrub];
  assign scrub_rsp_o        = rsp[ReqScrub];

  // An AXI write whose merge found an uncorrectable half (only in a read-modify-write).
  always_comb begin
    axi_wr_err_o = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      axi_wr_err_o = axi_wr_err_o || ((acc_who_q[b] == EREQ_AXI) && (|rmw_drop[b]));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error events (ib_tcm_err_events): one detector per bank and half (the read checked in this
  // cycle, whatever its requester: core port, read-ahead word of a double read, merge, AXI
  // slave, scrubber), each with its own registered event port, so that no event of a cycle is
  // lost. The second cycle of a read-modify-write (busy) checks the merge's old halves.
  // ---------------------------------------------------------------------------------------------
  ib_tcm_err_events #(
      .BaseAddr  (BaseAddr),
      .Rows      (Rows),
      .ErrSrc    (ErrSrc),
      .CoreAFetch(CoreAFetch)
  ) u_err_events (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_single_i (rd_single),
      .rd_double_i (rd_double),
      .rd_synd_i   (rd_synd),
      .rd_rmw_i    (busy),
      .rd_dropped_i(rd_dropped),
      .who_i       (acc_who_q),
      .row_i       (acc_row_q),
      .err_valid_o (err_valid_o),
      .err_o       (err_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A port is granted only with its request valid (the LSU's flags rely on it), at the ports
  // themselves; ib_tcm_arb checks each bank's grant against the bank's requests.
  a_core_a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_a_gnt_o |-> core_a_valid_i)
  else $error("ib_tcm_ctrl: core A granted without a request");
  a_core_b_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_b_gnt_o |-> core_b_valid_i)
  else $error("ib_tcm_ctrl: core B granted without a request");
  a_drain_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_gnt_o |-> drain_valid_i)
  else $error("ib_tcm_ctrl: drain granted without a request");
  a_axi_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_gnt_o |-> axi_valid_i)
  else $error("ib_tcm_ctrl: AXI slave granted without a request");
  a_scrub_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_gnt_o |-> scrub_valid_i)
  else $error("ib_tcm_ctrl: scrubber granted without a request");
  a_dbl_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_a_dbl_gnt_o |-> core_a_dbl_i && core_a_gnt_o)
  else $error("ib_tcm_ctrl: double read granted without a double request granted");
  for (genvar r = 0; r < NumReq; r++) begin : g_sva_req
    a_rsp_after_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gnt[r] && !req_we[r] |=> rsp_valid_q[r] && (rd_valid[rsp_bank_q[r]] == 2'b11))
    else $error("ib_tcm_ctrl: requester %0d read not answered in the next cycle", r);
    a_rsp_only_after_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_q[r] |-> $past(
        gnt[r] && !req_we[r]
    ))
    else $error("ib_tcm_ctrl: requester %0d response without a read", r);
    // Only a read of the data port may lie outside the window (an unused EX read, above).
    a_addr_in_tcm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gnt[r] && ((r != ReqData) || req_we[r]) |-> ib_in_tcm(
        req[r].addr, BaseAddr, SizeBytes
    ))
    else $error("ib_tcm_ctrl: requester %0d granted outside the TCM window", r);
    a_valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_valid[r]))
    else $error("ib_tcm_ctrl: requester %0d valid unknown", r);
  end

  a_a2_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   a2_rd |=> rd_valid[!rsp_bank_q[ReqCoreA]] == 2'b11)
  else $error("ib_tcm_ctrl: following word of a double read not answered");
  a_a2_in_tcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) a2_rd |-> ib_in_tcm(
      a2_addr[a2_other], BaseAddr, SizeBytes
  ))
  else $error("ib_tcm_ctrl: following word of a double read outside the TCM window");
  a_dbl_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_a_valid_i && core_a_dbl_i |-> !core_a_req_i.we)
  else $error("ib_tcm_ctrl: double request that is a write");
  // The deferred write's byte enables and data are chosen before the grant (def_sel_b): they
  // are those of the core port that the bank grants.
  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_def
    a_def_sel :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     acc_def[b] |-> def_sel_b[b] == core_b_take[b])
    else $error("ib_tcm_ctrl: deferred write's data of the core port not granted");
  end
  if (CoreAFetch) begin : g_sva_fetch
    a_fetch_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni) core_a_valid_i |-> !core_a_req_i.we)
    else $error("ib_tcm_ctrl: write on the fetch port");
  end
  a_drain_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_valid_i |-> drain_req_i.we)
  else $error("ib_tcm_ctrl: drain request is not a write");
  for (genvar b = 0; b < NumBanks; b++) begin : g_sva_fix
    a_fix_full_half :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fix_valid_q[b] |-> fix_half_q[b] != '0)
    else $error("ib_tcm_ctrl: bank %0d write-back without a half", b);
    a_fix_only_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fix_gnt[b] |-> ((bank_req[b] & ~(NumReq'(3) << ReqFix0)
                                      & ~(NumReq'(1) << ReqScrub)) == '0))
    else $error("ib_tcm_ctrl: bank %0d write-back granted over another requester", b);
  end
  a_drop_after_data_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_drop_i |-> $past(
      gnt[CoreAFetch?ReqCoreB : ReqCoreA] && !req_we[CoreAFetch?ReqCoreB : ReqCoreA]
  ))
  else $error("ib_tcm_ctrl: data read dropped without a data read granted in the last cycle");
  // A granted write to the watched word is reported from the next cycle on.
  a_data_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_wr_hit && !data_rd |=> data_stale_q)
  else $error("ib_tcm_ctrl: write to the data port's last read word not reported");
  a_inject_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inj_done_q |-> inj_used_q)
  else $error("ib_tcm_ctrl: injection done without being used");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_ctrl
