// tb_cl_coh_selftest: self-test of the cluster bench's coherence checker (ib_cl_coh_checker) on
// hand-written two-core event sequences, without the cluster: sequences that RVWMO allows must
// give no violation and no unresolved load; each sequence that breaks one coherence rule must
// give a violation. Prints "PASS cl_coh" or "FAIL cl_coh: <case>".
module tb_cl_coh_selftest;

  import ib_cl_pkg::*;

  localparam bit [31:0] A = 32'h8010_0000;  // a shared word
  localparam bit [31:0] B = 32'h8010_0020;  // a word of another line

  typedef ib_cl_coh_checker chk_t;

  int unsigned               fails = 0;
  int unsigned               cases = 0;
  chk_t                      c;
  ib_axi_mem_pkg::ib_axi_mem mem0;

  function automatic void fresh();
    mem0 = new();
    mem0.write32(A, 32'h0);
    mem0.write32(B, 32'h0);
    c = new(mem0);
  endfunction

  // Word accesses of hart h at cycle t.
  function automatic void st(int h, bit [31:0] a, bit [31:0] v, longint unsigned t);
    c.put(h, chk_t::EV_STORE, a, 4'hF, 32'h0, v, t, 32'h8000_0000);
  endfunction
  function automatic void ld(int h, bit [31:0] a, bit [31:0] v, longint unsigned t);
    c.put(h, chk_t::EV_LOAD, a, 4'hF, v, 32'h0, t, 32'h8000_0004);
  endfunction
  function automatic void amo(int h, bit [31:0] a, bit [31:0] old, bit [31:0] v,
                              longint unsigned t);
    c.put(h, chk_t::EV_AMO, a, 4'hF, old, v, t, 32'h8000_0008);
  endfunction

  // Decides everything and compares with the expectation.
  function automatic void judge(string name, bit expect_violation);
    c.process(1_000_000);
    cases++;
    if (c.failed != expect_violation || c.pending() != 0 ||
        (!expect_violation && c.n_unresolved != 0)) begin
      fails++;
      $display("[cl_coh] case %s: violation %0b (expected %0b), pending %0d, unresolved %0d: %s",
               name, c.failed, expect_violation, c.pending(), c.n_unresolved, c.fail_msg);
    end else begin
      $display("[cl_coh] case %s: as expected%s", name, expect_violation ? {": ", c.fail_msg} : "");
    end
  endfunction

  initial begin
    // Allowed: values pass between the cores, an AMO chain, repeated reads of one value.
    fresh();
    st(0, A, 1, 10);
    ld(1, A, 1, 20);
    st(1, A, 2, 21);
    ld(0, A, 2, 30);
    ld(0, A, 2, 31);
    amo(1, A, 2, 3, 40);
    amo(0, A, 3, 4, 50);
    ld(1, A, 4, 60);
    judge("legal chain", 1'b0);
    // Allowed: store buffering (each load misses the other core's store; coherence is per
    // address, so no order is broken).
    fresh();
    st(0, A, 1, 10);
    ld(0, B, 0, 11);
    st(1, B, 2, 10);
    ld(1, A, 0, 11);
    judge("store buffering", 1'b0);
    // Allowed: bytes of one word stored by both cores, read as a word.
    fresh();
    c.put(0, chk_t::EV_STORE, A, 4'h1, 32'h0, 32'h0000_0011, 10, 32'h0);
    c.put(1, chk_t::EV_STORE, A, 4'h2, 32'h0, 32'h0000_2200, 11, 32'h0);
    ld(0, A, 32'h0000_2211, 20);
    ld(1, A, 32'h0000_2211, 21);
    judge("mixed-size bytes", 1'b0);
    // Read-read: core 1 sees 2 then the older 1 (core 0 stored 1, then 2).
    fresh();
    st(0, A, 1, 10);
    st(0, A, 2, 11);
    ld(1, A, 2, 20);
    ld(1, A, 1, 21);
    judge("read-read", 1'b1);
    // Write-read: core 0 stores 1 then reads core 1's 2 (1 before 2); core 1 stores 2 then
    // reads 1 (2 before 1).
    fresh();
    st(0, A, 1, 10);
    st(1, A, 2, 10);
    ld(0, A, 2, 20);
    ld(1, A, 1, 20);
    judge("write-read", 1'b1);
    // Read-write: core 1 reads core 0's 1 and then stores 3 (1 before 3); core 0 reads 3 and
    // then 1.
    fresh();
    st(0, A, 1, 10);
    ld(1, A, 1, 20);
    st(1, A, 3, 21);
    ld(0, A, 3, 30);
    ld(0, A, 1, 31);
    judge("read-write", 1'b1);
    // Own older store: core 0 stores 1, 2 and reads 1.
    fresh();
    st(0, A, 1, 10);
    st(0, A, 2, 11);
    ld(0, A, 1, 20);
    judge("own older store", 1'b1);
    // Atomicity: two AMOs read the same value (a lost update).
    fresh();
    st(0, A, 5, 10);
    amo(0, A, 5, 6, 20);
    amo(1, A, 5, 7, 21);
    judge("two AMOs read one store", 1'b1);
    // Atomicity of LR/SC: core 0's LR reads the initial 0, core 1 stores 9, core 0's SC of 1
    // succeeds, core 1 then reads 1 after its own 9 (9 would lie between 0 and 1).
    fresh();
    c.put(0, chk_t::EV_LR, A, 4'hF, 32'h0, 32'h0, 10, 32'h0);
    st(1, A, 9, 11);
    c.put(0, chk_t::EV_SC, A, 4'hF, 32'h0, 32'h1, 12, 32'h0);
    ld(1, A, 1, 20);
    judge("LR/SC with a store between", 1'b1);
    // A value no store wrote.
    fresh();
    st(0, A, 1, 10);
    ld(1, A, 32'h1234, 20);
    judge("value never stored", 1'b1);
    // Allowed: an AMO's value read by the other core before the AMO retires (its write is done
    // first).
    fresh();
    st(0, A, 1, 10);
    ld(1, A, 2, 20);
    amo(0, A, 1, 2, 26);
    ld(1, A, 2, 40);
    judge("AMO value before its retirement", 1'b0);
    // Allowed: as before, the bytes of the AMO's value also match, one by one, older stores of
    // other values (their other bytes do not match): the read waits for the AMO.
    fresh();
    st(0, A, 32'h0001_0004, 10);
    st(0, A, 32'h0002_0003, 20);
    ld(1, A, 32'h0002_0003, 30);
    c.process(30);
    ld(1, A, 32'h0002_0004, 40);
    c.process(40);
    amo(0, A, 32'h0002_0003, 32'h0002_0004, 45);
    judge("AMO value, bytes of older stores", 1'b0);
    // A value stored only after the load retired.
    fresh();
    ld(1, A, 7, 10);
    st(0, A, 7, 30);
    judge("value from a later store", 1'b1);
    if (fails == 0) $display("PASS cl_coh (%0d cases)", cases);
    else $display("FAIL cl_coh: %0d of %0d cases", fails, cases);
    $finish;
  end

endmodule : tb_cl_coh_selftest
