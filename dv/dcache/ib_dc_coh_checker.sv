// ib_dc_coh_checker: handshake assertions on the coherent ports of the D-cache (doc/coherence.rst,
// Channels) as the coherent D-cache bench sees them: every channel holds valid and its payload
// until ready; the L1 keeps the response channel ready; no valid is unknown out of reset. The
// transaction rules (beats, acknowledges, one transaction per line and ID, the snoop answers)
// are checked by the bench's L2 and snoop agents.
module ib_dc_coh_checker (
    input logic        clk_i,
    input logic        rst_ni,
          ib_dc_coh_if cif
);

  logic [60:0] req_pl;
  logic [72:0] wd_pl;
  logic [74:0] sr_pl;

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

endmodule : ib_dc_coh_checker
