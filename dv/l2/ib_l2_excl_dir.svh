// ib_l2_excl_dir: directed scenario of the L2 unit bench (mode excl): exclusive NoSnoop pairs
// (AMBA AXI4, exclusive accesses; l2 chapter, AXI IDs). Each round, on one core (alternating):
// ReadNoSnoopExcl of word w1 (EXOKAY), WriteNoSnoopExcl of w1 with nothing in between (EXOKAY,
// the word written), ReadNoSnoop of w1 (the new word); ReadNoSnoopExcl of w2 (EXOKAY), a
// WriteNoSnoop of w2, WriteNoSnoopExcl of w2 (OKAY: the plain write cleared the monitor, the
// word keeps the plain write's value), ReadNoSnoop of w2; then ReadNoSnoopExcl and
// WriteNoSnoopExcl of w3 requested back to back (both EXOKAY: the L2 holds the write until the
// read has completed, which the slave checks), ReadNoSnoop of w3. The expected statuses are the
// specification's; the agent checks each status against the slave's (ib_l2_axi_mem, a monitor
// per ID) and each word read against its reference; the final check compares memory.
// step() runs at the falling edge after the agents' sample(); one access at a time.
class ib_l2_excl_dir;
  ib_l2_ref ref_m;
  ib_l2_agent ag[2];
  int unsigned rounds = 8;
  int unsigned round;
  int unsigned step_no;
  bit done;
  ib_l2_txn t;
  ib_l2_txn t2;  // the exclusive write requested right behind its read
  coh_resp_e exp_resp;
  int unsigned n_checked;
  localparam int unsigned Steps = 9;  // steps of a round
  localparam int unsigned Accesses = 10;  // accesses of a round

  function void setup(ib_l2_axi_mem mem);
    mem.rd_err_pm = 0;
    mem.wr_err_pm = 0;
  endfunction

  function bit pending(ib_l2_txn x);
    int unsigned c = round % 2;
    return x != null && ag[c].out.exists(x.id) && ag[c].out[x.id] == x;
  endfunction

  function void check(ib_l2_txn x, coh_resp_e e);
    n_checked++;
    if (x.resp != e)
      ref_m.err($sformatf(
                "core %0d %s %h: status %s, expected %s",
                round % 2,
                x.op.name(),
                x.addr,
                x.resp.name(),
                e.name()
                ));
  endfunction

  function void step();
    int unsigned c = round % 2;
    int unsigned w1 = (2 * round) % NsWords;
    int unsigned w2 = (2 * round + 1) % NsWords;
    int unsigned w3 = (2 * round + 32) % NsWords;
    if (done || pending(t) || pending(t2)) return;
    if (t != null) begin
      check(t, exp_resp);
      if (t2 != null) check(t2, COH_EXOKAY);
      t  = null;
      t2 = null;
      step_no++;
      if (step_no == Steps) begin
        step_no = 0;
        round++;
        if (round == rounds) begin
          done = 1;
          return;
        end
        c  = round % 2;
        w1 = (2 * round) % NsWords;
        w2 = (2 * round + 1) % NsWords;
        w3 = (2 * round + 32) % NsWords;
      end
    end
    case (step_no)
      0: begin
        t        = ag[c].ns_req(COH_READ_NO_SNOOP_EXCL, w1, '0, '0);
        exp_resp = COH_EXOKAY;
      end
      1: begin
        t        = ag[c].ns_req(COH_WRITE_NO_SNOOP_EXCL, w1, $urandom, 4'hf);
        exp_resp = COH_EXOKAY;
      end
      2, 6, 8: begin
        t = ag[c].ns_req(COH_READ_NO_SNOOP, step_no == 2 ? w1 : step_no == 6 ? w2 : w3, '0, '0);
        exp_resp = COH_OKAY;
      end
      7: begin
        t        = ag[c].ns_req(COH_READ_NO_SNOOP_EXCL, w3, '0, '0);
        t2       = ag[c].ns_req(COH_WRITE_NO_SNOOP_EXCL, w3, $urandom, 4'hf);
        exp_resp = COH_EXOKAY;
        if (t2 == null) ref_m.err("excl scenario: back-to-back write not issued");
      end
      3: begin
        t        = ag[c].ns_req(COH_READ_NO_SNOOP_EXCL, w2, '0, '0);
        exp_resp = COH_EXOKAY;
      end
      4: begin
        t        = ag[c].ns_req(COH_WRITE_NO_SNOOP, w2, $urandom, 4'hf);
        exp_resp = COH_OKAY;
      end
      5: begin
        t        = ag[c].ns_req(COH_WRITE_NO_SNOOP_EXCL, w2, $urandom, 4'hf);
        exp_resp = COH_OKAY;
      end
      default: ;
    endcase
    if (t == null) ref_m.err($sformatf("excl scenario: access %0d not issued", step_no));
  endfunction

  function void report();
    $display("l2: excl scenario: %0d of %0d accesses checked", n_checked, Accesses * rounds);
    if (n_checked != Accesses * rounds) ref_m.err("excl scenario did not complete its accesses");
  endfunction
endclass
