// ib_tcm_bank: one bank of a TCM: a 64-bit word as two 39-bit SECDED halves, each its own
// one-port RAM, with the read-modify-write of partially written halves.
// Access (cycle t, already arbitrated): a read reads both halves; a write writes each full half
// (four byte enables) encoded in t and reads each partial half in t; in t+1
// (busy_o high, no access allowed) a partial half is merged with the corrected old data,
// encoded and written, unless the old data was uncorrectable (rmw_drop_o, the half is unchanged).
// A deferred write (acc_defer_i, a core port's write, whose data arrive late in t) writes every
// enabled half in t+1 from registers: both halves are read in t and its partial halves checked
// and merged as above, its full halves encoded in t+1; so no core port's write flag, byte
// enables or data reach the RAMs in t. A deferred write without byte enables writes nothing.
// RAM address and enables: the late requesters (the core ports, the double read) take the bank
// through late_sel_i, one-hot, in the last AND-OR in front of the RAM pins; the early access
// (acc_row_i, acc_oth_i, acc_we_i) and the second cycle are selected among themselves first.
// Latency: rd_valid_o[h] in t+1 for each half read in t, with corrected rd_data_o and the
// decoder flags and syndrome (decode at the RAM output, combinational); busy_o is registered.
// Handshakes: none (the controller arbitrates and makes no access while busy_o).
module ib_tcm_bank
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault,
    parameter int unsigned Rows = 512,
    parameter int unsigned NumLate = 3,  // late requesters (core B, core A, double read)
    localparam int unsigned RowW = $clog2(Rows)
) (
    // Clock and reset
    input logic clk_i,  // clock
    input logic rst_ni,  // asynchronous reset, active low
    // Access granted in this cycle
    input logic acc_oth_i,  // an access of an early requester (not a core port, not the double
                            // read) to this bank
    input logic acc_we_i,  // the early requester's access is a write (written in t unless a
                           // late requester takes the bank)
    input logic acc_defer_i,  // deferred write: its halves are written in t+1
    input logic [RowW-1:0] acc_row_i,  // row of the early requester's access
    input logic [NumLate-1:0] late_sel_i,  // one-hot or zero: the late requester that takes
                                           // the bank (over the early access)
    input logic late_i,  // some late select is set (formed in parallel with them)
    input logic [NumLate-1:0][RowW-1:0] late_row_i,  // row of each late requester
    input logic [IbTcmBeW-1:0] acc_be_i,  // byte enables of the 64-bit word
    input logic [IbTcmW-1:0] acc_wdata_i,  // write data
    input logic [IbEccWordW-1:0] acc_flip_i,  // bits inverted in the first half
                                              // written (error injection)
    // Deferred write: byte enables, data and flips of the core write that may be granted (valid
    // with acc_defer_i), taken into registers only; def_inj_i: the deferred write carries the
    // flips def_flip_i in the first half it writes (error injection)
    input logic [IbTcmBeW-1:0] def_be_i,
    input logic [IbTcmW-1:0] def_wdata_i,
    input logic [IbEccWordW-1:0] def_flip_i,
    input logic def_inj_i,
    // Read-modify-write second cycle
    output logic busy_o,  // second cycle of a read-modify-write
    output logic [1:0] rmw_drop_o,  // with busy_o: half not written
    output logic [RowW-1:0] row_o,  // row at the RAMs in this cycle
    // Read data of the halves read in the previous cycle
    output logic [1:0] rd_valid_o,  // half h was read in the previous cycle
    output logic [IbTcmW-1:0] rd_data_o,  // corrected data
    output logic [1:0] rd_single_o,  // single-bit error corrected
    output logic [1:0] rd_double_o,  // uncorrectable error
    output logic [1:0][IbSyndW-1:0] rd_synd_o  // syndrome per half
);

  // The bank has no configurable field (its size comes from the controller): Cfg is taken for
  // the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned CodeW = 39;  // SECDED (39,32) code word

  if (Rows < 2 || (Rows & (Rows - 1)) != 0) begin : g_rows_err
    $error("ib_tcm_bank: Rows %0d must be a power of two of at least 2", Rows);
  end

  logic                           busy_q;  // in the second cycle of a read-modify-write
  logic                           def_q;  // ... of a deferred write
  logic                           def_inj_q;  // the deferred write carries the flips
  logic [         1:0]            rd_valid_q;  // half read in the previous cycle
  logic [    RowW-1:0]            rmw_row_q;  // row of the access of the last cycle
  logic [IbTcmBeW-1:0]            rmw_be_q;  // byte enables of the last cycle's selected write
  logic [  IbTcmW-1:0]            rmw_wdata_q;  // its write data
  logic [         1:0][CodeW-1:0] rmw_flip_q;  // its injected flips per partial half
  logic [IbTcmBeW-1:0]            def_be_q;  // byte enables of the last cycle's core write
  logic [  IbTcmW-1:0]            def_wdata_q;  // its write data
  logic [   CodeW-1:0]            def_flip_q;  // its injected flips
  logic [IbTcmBeW-1:0]            mrg_be;  // second cycle: byte enables of the merge
  logic [  IbTcmW-1:0]            mrg_wdata;  // ... its new data
  logic [         1:0]            mrg_full;  // ... half written whole (deferred write)
  logic [         1:0][CodeW-1:0] mrg_flip;  // ... injected flips per half
  logic                           flip_half;  // half that takes acc_flip_i: the lowest one written
  logic                           mrg_flip_half;  // the same for the deferred write
  logic [         1:0]            full_half;  // write covers all four bytes of the half
  logic [         1:0]            part_half;  // write covers some, not all, bytes of the half
  logic [         1:0]            def_full;  // the same for the deferred write
  logic [         1:0]            def_part;
  logic                           def_start;  // granted deferred write
  logic                           rmw_start;  // granted write with a second cycle
  logic [         1:0]            rd_valid_d;
  logic                           late_any;  // a late requester takes the bank
  logic                           acc_valid;  // the bank is accessed in this cycle
  logic                           acc_wr;  // the early access is written in t
  // Early terms kept as nets of their own, so that synthesis, which does not know that the late
  // selects arrive last, puts them before the last AND-OR and not after it.
  (* keep *)
  logic [    RowW-1:0]            early_row;  // row of the second cycle or the early access
  (* keep *)
  logic [         1:0]            early_req;  // RAM enable of the second cycle or early access
  (* keep *)
  logic [         1:0]            early_we;  // RAM write enable of the early access in t
  logic [    RowW-1:0]            ram_row;  // row at the RAMs

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      full_half[h] = &acc_be_i[4*h+:4];
      part_half[h] = (|acc_be_i[4*h+:4]) && !full_half[h];
      def_full[h]  = &def_be_i[4*h+:4];
      def_part[h]  = (|def_be_i[4*h+:4]) && !def_full[h];
    end
  end

  assign late_any  = late_i;
  assign acc_valid = late_any || acc_oth_i;
  assign acc_wr    = acc_we_i && !late_any;
  assign def_start = acc_valid && acc_defer_i && (def_be_i != '0);
  assign rmw_start = (acc_valid && acc_wr && (|part_half)) || def_start;
  assign flip_half = !(|acc_be_i[3:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      def_q     <= 1'b0;
      def_inj_q <= 1'b0;
    end else begin
      busy_q    <= rmw_start;
      def_q     <= def_start;
      def_inj_q <= def_start && def_inj_i;
    end
  end

  // Halves read in this cycle: both for a read, the partial ones for a write.
  always_comb begin
    if (!acc_valid) rd_valid_d = 2'b00;
    else if (acc_defer_i) rd_valid_d = def_part;
    else if (acc_wr) rd_valid_d = part_half;
    else rd_valid_d = 2'b11;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_valid_d;
    end
  end

  // Merge operands: datapath, taken in every cycle that is not a second cycle (an access can
  // only be granted then), so their enable does not wait for the grant; the access's kind,
  // registered (busy_q, def_q), tells in the second cycle which of them is merged. The
  // selected write's operands come from the write select, the core write's from the core
  // ports; a full half merges nothing: its four byte enables take the new data.
  always_ff @(posedge clk_i) begin
    if (!busy_q) begin
      rmw_row_q   <= ram_row;
      rmw_be_q    <= acc_be_i;
      rmw_wdata_q <= acc_wdata_i;
      def_be_q    <= def_be_i;
      def_wdata_q <= def_wdata_i;
      def_flip_q  <= def_flip_i;
      for (int unsigned h = 0; h < 2; h++) begin
        rmw_flip_q[h] <= (part_half[h] && (flip_half == 1'(h))) ? acc_flip_i : '0;
      end
    end
  end

  assign mrg_be        = def_q ? def_be_q : rmw_be_q;
  assign mrg_wdata     = def_q ? def_wdata_q : rmw_wdata_q;
  assign mrg_flip_half = !(|def_be_q[3:0]);

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      mrg_full[h] = def_q && (&def_be_q[4*h+:4]);
      if (!def_q) mrg_flip[h] = rmw_flip_q[h];
      else if (def_inj_q && (mrg_flip_half == 1'(h))) mrg_flip[h] = def_flip_q;
      else mrg_flip[h] = '0;
    end
  end

  // RAM row: the late requesters' rows AND-ORed under their one-hot selects, over the early row
  // (the second cycle's or the early access's), which is taken only when no late select is set;
  // a late select is the last gate level in front of the RAM address pins. No late requester
  // is selected in the second cycle (the bank grants nobody then).
  assign early_row = busy_q ? rmw_row_q : acc_row_i;

  always_comb begin
    ram_row = late_any ? '0 : early_row;
    for (int unsigned k = 0; k < NumLate; k++) begin
      ram_row = ram_row | (late_sel_i[k] ? late_row_i[k] : '0);
    end
  end

  assign row_o = ram_row;

  // Enables: the early access enables a half for a read or a write of it, and writes it in t
  // when the half is full; the second cycle writes its merged halves.
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      early_we[h] = acc_we_i && full_half[h];
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic [  CodeW-1:0] ram_rdata;
    logic [  CodeW-1:0] ram_wdata;
    logic [  CodeW-1:0] enc_code;  // encoded data before the injected flips
    logic [  CodeW-1:0] flip;  // injected flips of this write
    logic [       31:0] dec_data;  // corrected old data
    logic [IbSyndW-1:0] dec_synd;
    logic               dec_single;
    logic               dec_double;
    logic [       31:0] merged;  // enabled new bytes over the corrected old data
    logic [       31:0] enc_data;  // data to encode: merge (second cycle) or the access
    logic               rmw_write;  // second-cycle write of this half
    logic               ram_req;
    logic               ram_we;

    ib_secded_dec u_dec (
        .code_i      (ram_rdata),
        .data_o      (dec_data),
        .syndrome_o  (dec_synd),
        .single_err_o(dec_single),
        .double_err_o(dec_double)
    );

    always_comb begin
      for (int unsigned k = 0; k < 4; k++) begin
        merged[8*k+:8] = mrg_be[4*h+k] ? mrg_wdata[32*h+8*k+:8] : dec_data[8*k+:8];
      end
    end

    // In the busy cycle the half was read in the previous cycle exactly when it is partial; a
    // deferred full half is written without a read.
    assign rmw_write    = busy_q && ((rd_valid_q[h] && !dec_double) || mrg_full[h]);
    assign enc_data     = busy_q ? merged : acc_wdata_i[32*h+:32];
    // Enable: a late requester (a read, or a deferred write's read in t) or the early access
    // (a read, or a write of this half) or the second cycle; write enable: the second cycle or
    // the early access's full half, never when a late requester takes the bank.
    assign early_req[h] = rmw_write || (acc_oth_i && (!acc_we_i || full_half[h] || part_half[h]));
    assign ram_req      = late_any || early_req[h];
    assign ram_we       = busy_q || (early_we[h] && !late_any);

    ib_secded_enc u_enc (
        .data_i(enc_data),
        .code_o(enc_code)
    );

    // A full half takes its flips in t, a merged half in t+1 (registered with the merge).
    assign flip      = busy_q ? mrg_flip[h] : ((flip_half == 1'(h)) ? acc_flip_i : '0);
    assign ram_wdata = enc_code ^ flip;

    ib_ram_sp #(
        .Depth(Rows),
        .Width(CodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_row),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );

    assign rd_data_o[32*h+:32] = dec_data;
    assign rd_synd_o[h]        = dec_synd;
    assign rd_single_o[h]      = rd_valid_q[h] && dec_single;
    assign rd_double_o[h]      = rd_valid_q[h] && dec_double;
    assign rmw_drop_o[h]       = busy_q && rd_valid_q[h] && dec_double;
  end

  assign busy_o     = busy_q;
  assign rd_valid_o = rd_valid_q;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_no_access_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> !acc_valid)
  else $error("ib_tcm_bank: access in the second cycle of a read-modify-write");
  a_busy_has_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   busy_q |-> ((rd_valid_q | mrg_full) != '0))
  else $error("ib_tcm_bank: second cycle without a half to write");
  a_defer_not_we :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid && acc_defer_i |-> !acc_wr)
  else $error("ib_tcm_bank: deferred write also written in the access cycle");
  a_acc_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({acc_oth_i, late_sel_i}))
  else $error("ib_tcm_bank: acc_oth_i or late_sel_i unknown");
  a_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_valid |-> (32'(ram_row) < Rows))
  else $error("ib_tcm_bank: row out of range");
  a_late_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(late_sel_i))
  else $error("ib_tcm_bank: late select not one-hot");
  a_late_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_i == (late_sel_i != '0))
  else $error("ib_tcm_bank: late_i is not the OR of the late selects");
  a_we_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_we_i |-> acc_oth_i)
  else $error("ib_tcm_bank: write flag without an early access");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_tcm_bank
