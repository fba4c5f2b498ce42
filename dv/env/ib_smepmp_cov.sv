// ib_smepmp_cov: cover points of Smepmp (cg_smepmp), sampled per retirement record while
// mseccfg.MML or MMWP is set, from the record and the reference model's state before the record
// (ib_ref_pmp_entry: the entry deciding the access; ib_ref_csr_peek: mseccfg and pmpcfg):
//  - x_mml: under MML, every L/R/W/X encoding of the deciding entry, with the access in M and in
//    U mode, for load, store and fetch: index 6 * LRWX + 3 * U + kind (kind 0 load, 1 store or
//    AMO, 2 fetch; the access of a retired load/store, the access-fault cause 5/7 with mtval;
//    the fetch of every record at its pc, cause 1 with mtval);
//  - no_match: an access that no entry matches: under MML an M-mode load or store retired and
//    an M-mode fetch denied, under MMWP an M-mode load and a store denied.
class ib_smepmp_cov;

  int unsigned enc_idx;
  int unsigned nm_code;

  covergroup cg_smepmp;
    x_mml: coverpoint enc_idx {bins b[] = {[0 : 95]}; ignore_bins none = {96};}
  endgroup

  covergroup cg_smepmp_nomatch;
    no_match: coverpoint nm_code {
      bins mml_m_load_ok = {0};
      bins mml_m_store_ok = {1};
      bins mml_m_fetch_denied = {2};
      bins mmwp_m_load_denied = {3};
      bins mmwp_m_store_denied = {4};
      ignore_bins other = {5};
    }
  endgroup

  function new();
    cg_smepmp         = new();
    cg_smepmp_nomatch = new();
  endfunction

  local function void one(bit [31:0] addr, int unsigned bytes, int unsigned kind, bit user,
                          bit denied, bit [31:0] msec);
    int e = ib_ref_dpi_pkg::ib_ref_pmp_entry(addr, bytes);
    if (e >= 0) begin
      bit [7:0] cfg = 8'(ib_ref_dpi_pkg::ib_ref_csr_peek(32'h3a0 + e / 4) >> (8 * (e % 4)));
      if (msec[0]) begin
        enc_idx = 6 * {cfg[7], cfg[0], cfg[1], cfg[2]} + 3 * user + kind;
        cg_smepmp.sample();
      end
    end else if (e == -1 && !user) begin
      nm_code = 5;
      if (msec[0] && !msec[1] && kind != 2 && !denied) nm_code = kind;
      if (msec[0] && kind == 2 && denied) nm_code = 2;
      if (msec[1] && kind != 2 && denied) nm_code = 3 + kind;
      cg_smepmp_nomatch.sample();
    end
  endfunction

  // One record (before the model's check of it).
  function void sample (ib_pkg::ib_retire_t r);
    bit [31:0] msec;
    bit        user;
    if (r.kind != ib_pkg::RET_INSN && r.kind != ib_pkg::RET_EXC) return;
    msec = ib_ref_dpi_pkg::ib_ref_csr_peek(32'h747);
    if (msec[1:0] == 2'b00) return;
    user = (r.priv == ib_isa_pkg::PRIV_U);
    if (r.kind == ib_pkg::RET_EXC) begin
      case (r.cause)
        32'd1:   one(r.tval, 2, 2, user, 1'b1, msec);
        32'd5:   one(r.tval, 1, 0, user, 1'b1, msec);
        32'd7:   one(r.tval, 1, 1, user, 1'b1, msec);
        default: ;
      endcase
      return;
    end
    one(r.pc, 2, 2, user, 1'b0, msec);
    if (r.mem_valid) one(r.mem_addr, 1, r.mem_we ? 1 : 0, user, 1'b0, msec);
  endfunction

endclass : ib_smepmp_cov
