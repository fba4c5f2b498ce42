// ib_dcache_uc: uncached and device path of the D-cache (one single transfer at a time).
// Function: reads of AXI memory while the cache is disabled (4 bytes at the word address),
//   drained stores to AXI memory while the cache is disabled (posted: taken at once, the B
//   response only reported), and AXI device accesses from the device bridge (non-posted:
//   answered after R or B). Size and address from the byte enables; data on the lanes of the
//   address. Normal non-cacheable memory type for AXI memory, device non-bufferable for the
//   device region. The path stays busy until the response, so a later access (a device access
//   in particular) is ordered behind an earlier uncached store.
// Latency: AR or AW/W requested the cycle after the request; done in the cycle after R or B.
// Handshakes: rd_i/wr_i only while idle_o and dev_valid_i is low (the caller checks);
//   dev_valid_i/dev_ready_o valid/ready; dev_rsp_valid_o one cycle; AXI requests
//   *_valid_o/*_gnt_i (taken into the master's registers).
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
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Uncached read and store from the lookup stage
    input  logic                 rd_i,
    input  logic     [     31:0] rd_addr_i,
    input  logic                 rd_user_i,
    input  logic                 wr_i,
    input  logic     [     31:0] wr_addr_i,        // 64-bit word address
    input  logic     [      7:0] wr_be_i,          // lanes within one 32-bit half
    input  logic     [     63:0] wr_data_i,
    input  logic                 wr_user_i,
    output logic                 idle_o,
    output logic                 wr_owed_o,        // a posted store waits for its B
    output logic                 rd_done_o,        // answer of rd_i
    output logic     [     31:0] rd_data_o,
    output logic                 rd_err_o,
    // AXI device accesses from the device bridge
    input  logic                 dev_valid_i,
    input  dev_req_t             dev_req_i,
    output logic                 dev_ready_o,
    output logic                 dev_rsp_valid_o,
    output dev_rsp_t             dev_rsp_o,
    // AXI read
    output logic                 ar_valid_o,
    output logic     [     31:0] ar_addr_o,
    output logic     [      2:0] ar_size_o,
    output logic     [      3:0] ar_cache_o,
    output logic                 ar_user_o,
    input  logic                 ar_gnt_i,
    input  logic                 r_valid_i,
    input  logic     [AxiDw-1:0] r_data_i,
    input  logic                 r_err_i,
    // AXI write
    output logic                 aw_valid_o,
    output logic     [     31:0] aw_addr_o,
    output logic     [      2:0] aw_size_o,
    output logic     [      3:0] aw_cache_o,
    output logic                 aw_user_o,
    input  logic                 aw_gnt_i,
    output logic                 w_valid_o,
    output logic     [AxiDw-1:0] w_data_o,
    output logic     [AxiSw-1:0] w_strb_o,
    input  logic                 w_gnt_i,
    input  logic                 b_valid_i,
    input  logic                 b_err_i,
    // Error reports (one cycle): bus error of a read, a device access or a posted store
    output logic                 err_o,
    output logic                 err_posted_o,
    output logic     [     31:0] err_addr_o
);

  typedef enum logic [2:0] {
    UC_IDLE,
    UC_AR,    // AR requested
    UC_R,     // waiting for R
    UC_AW,    // AW and W requested (either may be taken first)
    UC_B      // waiting for B
  } uc_state_e;

  uc_state_e        state_q;
  uc_state_e        state_d;
  logic             dev_q;  // the transfer is a device access
  logic             posted_q;  // a posted store: no answer
  logic             aw_done_q;
  logic             w_done_q;
  logic      [31:0] addr_q;
  logic      [ 2:0] size_q;
  logic      [ 3:0] be_q;
  logic      [31:0] data_q;
  logic             user_q;
  logic             dev_take;
  logic             start;
  logic             start_wr;
  logic      [31:0] st_addr;
  logic      [ 3:0] st_be;
  logic      [31:0] st_data;
  logic             st_user;
  logic      [31:0] r_word;

  assign dev_ready_o = (state_q == UC_IDLE);
  assign dev_take    = dev_valid_i && dev_ready_o;
  assign start       = dev_take || rd_i || wr_i;
  assign start_wr    = (dev_take && dev_req_i.we) || (!dev_take && wr_i);

  // Request of this cycle: a device access, an uncached read or a drained store.
  always_comb begin
    if (dev_take) begin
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

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      UC_IDLE: if (start) state_d = start_wr ? UC_AW : UC_AR;
      UC_AR:   if (ar_gnt_i) state_d = UC_R;
      UC_R:    if (r_valid_i) state_d = UC_IDLE;
      // A timeout completes the write even while its W beat is still owed (the master sends it).
      UC_AW: begin
        if (b_valid_i) state_d = UC_IDLE;
        else if ((aw_done_q || aw_gnt_i) && (w_done_q || w_gnt_i)) state_d = UC_B;
      end
      UC_B:    if (b_valid_i) state_d = UC_IDLE;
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
      if (state_q == UC_IDLE && start) begin
        dev_q     <= dev_take;
        posted_q  <= !dev_take && wr_i;
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
      end else begin
        if (aw_gnt_i) aw_done_q <= 1'b1;
        if (w_gnt_i) w_done_q <= 1'b1;
      end
    end
  end

  // Size and lowest byte from the byte enables (naturally aligned accesses).
  always_ff @(posedge clk_i) begin
    if (state_q == UC_IDLE && start) begin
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
  assign aw_valid_o = (state_q == UC_AW) && !aw_done_q;
  assign aw_addr_o  = addr_q;
  assign aw_size_o  = size_q;
  assign aw_cache_o = dev_q ? AxCacheDevice : AxCacheNormalNc;
  assign aw_user_o  = user_q;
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

  // Answers. A write ends with B, or with a timeout while its W beat is still owed.
  logic b_end;
  assign b_end           = (state_q == UC_B) || (state_q == UC_AW);
  assign idle_o          = (state_q == UC_IDLE);
  assign wr_owed_o       = posted_q && (state_q != UC_IDLE);
  assign rd_done_o       = (state_q == UC_R) && r_valid_i && !dev_q;
  assign rd_data_o       = r_word;
  assign rd_err_o        = r_err_i;
  assign dev_rsp_valid_o = dev_q && (((state_q == UC_R) && r_valid_i) || (b_end && b_valid_i));

  always_comb begin
    dev_rsp_o       = '0;
    dev_rsp_o.rdata = r_word;
    dev_rsp_o.err   = (state_q == UC_R) ? r_err_i : b_err_i;
  end

  assign err_o = ((state_q == UC_R) && r_valid_i && r_err_i) || (b_end && b_valid_i && b_err_i);
  assign err_posted_o = b_end && posted_q;
  assign err_addr_o = addr_q;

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
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> state_q == UC_R);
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
