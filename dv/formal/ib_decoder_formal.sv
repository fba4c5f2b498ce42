// ib_decoder_formal: proof harness of ib_decoder for SymbiYosys, a free fetch instruction (any
// pc, encoding, compressed flag, fetch error flags and prediction). The reference is the
// decoder's interface as its header and the decode chapter state it, written independently of
// the decode tables: the uop keeps the instruction's pc, compressed flag and prediction; its
// instruction word is the original encoding (a compressed instruction's 16 bits zero-extended,
// as the retirement record and mtval carry it); a fetch error gives an instruction access fault
// with tval = pc (+ 2 for a fault of the second halfword); any other exception is an illegal
// instruction with tval = the original encoding. The FP state (mstatus.FS Off, frm) is free
// too. Combinational: one step covers every case.
module ib_decoder_formal
  import ib_pkg::*;
  import ib_isa_pkg::*;
(
    input logic             clk_i,       // clock of the properties only
    input ib_finstr_t       fe_instr_i,  // free
    input logic             fs_off_i,    // free
    input logic       [2:0] frm_i        // free
);

  ib_uop_t        uop;
  logic    [31:0] orig;

  ib_decoder #(
      .Cfg(IbCfgFtl)
  ) u_dut (
      .fe_instr_i(fe_instr_i),
      .fs_off_i  (fs_off_i),
      .frm_i     (frm_i),
      .uop_o     (uop)
  );

  assign orig = fe_instr_i.is_rvc ? {16'h0000, fe_instr_i.insn[15:0]} : fe_instr_i.insn;

  p_fields :
  assert property (@(posedge clk_i) uop.pc == fe_instr_i.pc && uop.is_rvc == fe_instr_i.is_rvc
                   && uop.bp == fe_instr_i.bp);
  p_insn :
  assert property (@(posedge clk_i) uop.insn == orig);
  p_fetch_fault :
  assert property (@(posedge clk_i) !fe_instr_i.fetch_err
                   || (uop.exc && uop.exc_cause == EXC_INSN_ACCESS && uop.exc_tval ==
                       fe_instr_i.pc + (fe_instr_i.fetch_err_hi ? 32'd2 : 32'd0)));
  p_illegal :
  assert property (@(posedge clk_i) fe_instr_i.fetch_err || !uop.exc
                   || (uop.exc_cause == EXC_ILLEGAL_INSN && uop.exc_tval == orig));

endmodule : ib_decoder_formal
