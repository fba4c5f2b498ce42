// ib_dc_coh_checker: assertions on the coherent ports of the D-cache (doc/coherence.rst) as the
// coherent D-cache bench sees them, independent of its classes. Handshakes: every channel holds
// valid and its payload until ready; the L1 keeps the response channel ready; no valid is
// unknown out of reset. Transactions (a model per requester ID, updated at the handshakes):
// one transaction per requester ID; one line transaction (ReadShared, ReadUnique, CleanUnique,
// WriteBack, Evict) per line in flight, from its request to its last answer or, for a fill, its
// acknowledge; request data only for WriteBack and WriteNoSnoop, in request order, with last on
// beat len + 1; an acknowledge for every ReadShared, ReadUnique or CleanUnique whose last
// answer came (also after an error answer: the interface chapter, Transactions), once, and for
// nothing else; a response only for an
// outstanding ID; a snoop answer with data only when present, with last on its final beat
// (one beat without data, the line's beats with).
module ib_dc_coh_checker #(
    parameter int unsigned Beats = 4  // data beats of a line
) (
    input logic        clk_i,
    input logic        rst_ni,
          ib_dc_coh_if cif
);
  import ib_coh_pkg::*;

  localparam int unsigned Ids = 256;

  logic [60:0] req_pl;
  logic [72:0] wd_pl;
  logic [74:0] sr_pl;
  logic        req_hs;
  logic        wd_hs;
  logic        rsp_hs;
  logic        ack_hs;
  logic        sr_hs;

  assign req_pl = {
    cif.req_op,
    cif.req_id,
    cif.req_addr,
    cif.req_len,
    cif.req_size,
    cif.req_wrap,
    cif.req_cache,
    cif.req_user
  };
  assign wd_pl = {cif.wd_data, cif.wd_strb, cif.wd_last};
  assign sr_pl = {cif.sr_id, cif.sr_present, cif.sr_data_valid, cif.sr_data, cif.sr_last};
  assign req_hs = cif.req_valid && cif.req_ready;
  assign wd_hs = cif.wd_valid && cif.wd_ready;
  assign rsp_hs = cif.rsp_valid && cif.rsp_ready;
  assign ack_hs = cif.ack_valid && cif.ack_ready;
  assign sr_hs = cif.sr_valid && cif.sr_ready;

  function automatic logic line_op(coh_req_op_e op);
    return op inside {COH_READ_SHARED, COH_READ_UNIQUE, COH_CLEAN_UNIQUE, COH_WRITE_BACK,
                      COH_EVICT};
  endfunction

  // Transaction model (testbench state, updated at the handshakes of the cycle)
  bit                 busy     [Ids];  // request handshaken, last answer not yet
  coh_req_op_e        op       [Ids];
  logic        [31:5] line     [Ids];
  bit                 ack_owed [Ids];  // fill answered (also with an error): acknowledge owed
  int unsigned        wd_len   [  $];  // beats owed by the writes, in request order
  int unsigned        wd_cnt;
  int unsigned        sr_cnt;
  logic               sr_dv;
  // Violations found in the cycle (checked by the assertions below)
  logic               bad_id;
  logic               bad_line;
  logic               bad_wd;
  logic               bad_ack;
  logic               bad_rsp;
  logic               bad_sr;

  always @(negedge clk_i) begin
    bad_id   = 1'b0;
    bad_line = 1'b0;
    bad_wd   = 1'b0;
    bad_ack  = 1'b0;
    bad_rsp  = 1'b0;
    bad_sr   = 1'b0;
    if (!rst_ni) begin
      foreach (busy[i]) begin
        busy[i]     = 0;
        ack_owed[i] = 0;
      end
      wd_len.delete();
      wd_cnt = 0;
      sr_cnt = 0;
    end else begin
      if (ack_hs) begin
        if (ack_owed[cif.ack_id]) ack_owed[cif.ack_id] = 0;
        else bad_ack = 1'b1;
      end
      if (req_hs) begin
        if (busy[cif.req_id] || ack_owed[cif.req_id]) bad_id = 1'b1;
        if (line_op(cif.req_op)) begin
          foreach (busy[i]) begin
            if ((busy[i] || ack_owed[i]) && line_op(op[i]) && line[i] == cif.req_addr[31:5]) begin
              bad_line = 1'b1;
            end
          end
        end
        busy[cif.req_id] = 1;
        op[cif.req_id]   = cif.req_op;
        line[cif.req_id] = cif.req_addr[31:5];
        if (coh_req_has_data(cif.req_op)) wd_len.push_back(int'(cif.req_len) + 1);
      end
      if (wd_hs) begin
        if (wd_len.size() == 0) begin
          bad_wd = 1'b1;
        end else begin
          wd_cnt++;
          if (cif.wd_last !== (wd_cnt == wd_len[0])) bad_wd = 1'b1;
          if (wd_cnt == wd_len[0]) begin
            void'(wd_len.pop_front());
            wd_cnt = 0;
          end
        end
      end
      if (rsp_hs) begin
        if (!busy[cif.rsp_id]) begin
          bad_rsp = 1'b1;
        end else begin
          if (cif.rsp_last) begin
            busy[cif.rsp_id] = 0;
            if (coh_req_acked(op[cif.rsp_id])) ack_owed[cif.rsp_id] = 1;
          end
        end
      end
      if (sr_hs) begin
        if (sr_cnt == 0) sr_dv = cif.sr_data_valid;
        sr_cnt++;
        if (cif.sr_data_valid && !cif.sr_present) bad_sr = 1'b1;
        if (cif.sr_data_valid !== sr_dv) bad_sr = 1'b1;
        if (cif.sr_last !== (sr_cnt == (sr_dv ? Beats : 1))) bad_sr = 1'b1;
        if (cif.sr_last) sr_cnt = 0;
      end
    end
  end

  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cif.req_valid && !cif.req_ready |=> cif.req_valid && $stable(
      req_pl
  ));
  a_wd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cif.wd_valid && !cif.wd_ready |=> cif.wd_valid && $stable(
      wd_pl
  ));
  a_sr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cif.sr_valid && !cif.sr_ready |=> cif.sr_valid && $stable(
      sr_pl
  ));
  a_ack_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cif.ack_valid && !cif.ack_ready |=> cif.ack_valid && $stable(
      cif.ack_id
  ));
  a_rsp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cif.rsp_ready);
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cif.req_valid, cif.wd_valid, cif.sr_valid, cif.ack_valid, cif.snp_ready}
  ));
  // Transaction rules (the model's findings of the previous falling edge)
  a_one_per_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_id);
  a_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_line);
  a_wdat_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_wd);
  a_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_ack);
  a_rsp_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_rsp);
  a_srsp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !bad_sr);

endmodule : ib_dc_coh_checker
