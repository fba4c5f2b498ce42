Mutants
=======

Planted faults
--------------

The faults in this chapter are deliberate test bugs. Each one is a one-line change made in a
throw-away copy of the repository, to measure whether the top-level testbench detects it. None of
them is part of the design: no fault is committed, and no define, parameter or plusarg in the
sources enables one.

What was run and what was not
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* The sources of commit ``722eebd``.
* One demonstration fault in the ALU, then 12 faults on lines drawn with ``shuf``.
* Each fault: every top-level test of the channel configuration (the smallest shipped one; it
  has every drawn line). The ALU fault also ran in ftl, and so did the two faults that change
  only timing (M03, M08), because ``ftl_ipc`` checks its IPC target in ftl only.
* Not run: the other 18 of the 30 faults of the mutants stage; equivalence proofs with eqy or
  mcy; the unit testbenches (only top-level tests count below).

Procedure
~~~~~~~~~

Reference copy, taken without changing any git state, and one copy per fault (``$BASE`` and
``$COPY`` are folders outside the repository)::

    git archive 722eebd | tar -x -C "$BASE"
    rsync -a --exclude build "$BASE"/ "$COPY"/

Each fault replaces the old text with the new text on its line in ``$COPY``. Afterwards
``diff -r -x build "$BASE" "$COPY"`` shows exactly one changed line::

    python3 - rtl/exec/ib_alu.sv 42 'ALU_SUB, ALU_SLTU, ALU_MINU, ALU_MAXU:' \
        'ALU_SLTU, ALU_MINU, ALU_MAXU:' <<'EOF'
    import sys
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    text = open(path).read().split("\n")
    assert text[line - 1].count(old) == 1
    text[line - 1] = text[line - 1].replace(old, new)
    open(path, "w").write("\n".join(text))
    EOF

Build and run in the copy, at most two builds at a time, two build jobs each::

    make BUILD_DIR=build TB_JOBS=2 tb-channel
    make -k -j2 BUILD_DIR=build TB_JOBS=2 test-top-channel
    make BUILD_DIR=build TB_JOBS=2 test-top-channel-rand     # one test

A test's log is ``build/tb/channel/logs/<test>.log`` and its result line is in ``<test>.result``.
Building one testbench took 2.5 to 4 minutes, and the 22 tests of one configuration took 3 to
21 seconds.

Reference results. On the unmodified copy, 21 of the 22 top-level tests pass in each
configuration. ``branch_perf`` fails in both: the mispredict costs 4.522 cycles in channel and
4.535 in ftl, more than the limit of 4 (see :doc:`known_issues`). Because it already fails,
``branch_perf`` cannot catch a fault.

A fault is caught when a test that passes on the unmodified copy fails on the faulty copy through
one of the testbench's own checks: the reference-model scoreboard, the DMA scoreboard, an SVA
checker, a performance check or the test's cycle watchdog. A build error is not a catch. Nor is
the wall-clock limit of ``dv/tb.mk`` (``timeout 900``, exit status 124). Every failure below came
from a check with exit status 1; no run reached the time limit.

Cycle numbers. The scoreboard prints ``[N]``, where N counts core-clock rising edges since time
zero. Verilator's assertion messages print simulation time t in ps instead. The clock period is
2352 ps and the first rising edge comes at 1176 ps, so the cycle is (t - 1176) / 2352 + 1.

ALU demonstration
~~~~~~~~~~~~~~~~~

Fault: ``rtl/exec/ib_alu.sv:42``.

* Old: ``ALU_SUB, ALU_SLTU, ALU_MINU, ALU_MAXU: subtract = 1'b1;``
* New: ``ALU_SLTU, ALU_MINU, ALU_MAXU: subtract = 1'b1;``

With this change, SUB and C.SUB compute a + b.

* ``rand``, channel: the reference-model scoreboard flags the first mismatch at cycle 133, in
  the first random program, after 123 retired instructions, and the test fails with it:
  ``model mismatch, slot 0 pc 000001c0 insn 00008d89: rd_wdata expected 0x0ae0509e got
  0xf51faf62``. 0x8d89 is ``c.sub a1, a0``: the model's value is the difference and the core's
  value is the sum. In ftl the same mismatch comes at cycle 132.
* ``prog-isa_alu``, both configurations: cycle 69, ``sub a0, s0, s1`` (pc 0xbc in channel,
  0x20bc in ftl), ``rd_wdata expected 0x7979998e got 0x9de2468c``.
* In both configurations, 14 of the 21 reference-passing tests fail with a scoreboard mismatch
  on a SUB or C.SUB: ``rand``, ``reset_traffic``, ``dma_wait``, ``ftl_ipc``, ``pipe_perf``,
  ``axi_load-c_mix`` and ``prog-`` ``branch_bench``, ``c_mix``, ``calls``, ``csr_priv``,
  ``ftl_kernel``, ``isa_alu``, ``pipe_lat``, ``rvc``. Seven pass: ``idle``, ``dma_tput`` and
  ``prog-`` ``atomics``, ``impl_faults``, ``memops``, ``periph``, ``traps``.

Drawing the lines
~~~~~~~~~~~~~~~~~

The candidates are the non-comment logic lines of the unit folders: assignments, conditions and
case items. Lines inside the ``ifndef SYNTHESIS`` assertion blocks, declarations, port
connections, reset conditions, generate labels and bare ``begin``/``end``/``case`` lines are
left out. The program ``cand.awk`` (mawk 1.3.4)::

    FNR == 1 { sva = 0 }
    /^[ \t]*`ifndef[ \t]+SYNTHESIS/ { sva = 1; next }
    sva && /^[ \t]*`endif/ { sva = 0; next }
    sva { next }
    {
      s = $0; sub(/\/\/.*/, "", s); gsub(/^[ \t]+|[ \t]+$/, "", s)
      if (s == "") next
      if (s ~ /^(logic|input|output|inout|parameter|localparam|typedef|module|endmodule|import|package|endpackage|genvar|function|endfunction|return|`|\.|\)|\(|end|begin|default:[ \t]*;|endcase|unique case|case|for[ \t]*\()/) {
        if (s !~ /^(return|end else if|case|unique case)/) next
      }
      if (s ~ /^if \(!rst_ni\)/ || s ~ /begin[ \t]*:[ \t]*g_/ || s ~ /^(unique )?case[ \t]*\(/) next
      if (s ~ /(=|\?|^if|^else if|^end else if|^return|^case|^unique case)/) print FILENAME ":" FNR
    }

The draw, in bash with GNU coreutils 9.7 and OpenSSL 3.5 (2320 candidate lines)::

    awk -f cand.awk rtl/{fetch,decode,exec,lsu,core,csr,tcm}/*.sv > cand.txt
    shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:ibadan-mutants -nosalt \
        </dev/zero 2>/dev/null) cand.txt > draw.txt

The lines of ``draw.txt`` were taken in order. A line was accepted until there were 6 control
and 6 datapath faults, with at most two per unit. Control means valid, stall, flush, grant and
state-transition conditions and legality decisions. Datapath means values, operand and result
selection, and the operation fields of the decode tables.

* Accepted: positions 1 to 6, 8, 13, 14, 19, 22 and 27.
* Skipped because the unit already had two faults: positions 7, 9, 10, 16, 17, 18, 20, 21, 23
  and 25.
* Skipped because the control half was full: positions 11, 12, 15 and 26.
* Skipped as a declaration (an enumeration member): position 24.

Each line got one plausible slip, chosen before any run: a dropped qualifying term, a stuck
value, a wrong index or operand, or an off-by-one.

Results
~~~~~~~

Line numbers are those of commit ``722eebd``. The old text identifies each line in later versions.
"Caught by" names the first test in suite order that passes on the reference and fails on the
fault, with its message and cycle. The other tests that also catch the fault follow in brackets.

.. list-table::
   :header-rows: 1
   :widths: 4 4 14 20 20 38

   * - id
     - class
     - file:line
     - old text
     - new text
     - caught by
   * - M01
     - control
     - ``rtl/core/ib_commit.sv:195``
     - ``assign take_nmi = nmi_req_i && intr_ok;``
     - ``assign take_nmi = nmi_req_i;``
     - SURVIVED
   * - M02
     - data
     - ``rtl/decode/ib_decoder.sv:389``
     - ``dec.mem_op   = MEM_STORE;``
     - ``dec.mem_op   = MEM_LOAD;``
     - ``rand``, cycle 59, scoreboard: ``model mismatch, slot 1 pc 00000118 insn af8f87a3:
       mem_we expected 0x00000001 got 0x00000000`` (and every other reference-passing test
       except ``idle`` and ``dma_tput``)
   * - M03
     - control
     - ``rtl/fetch/ib_bpu.sv:150``
     - ``tr_valid_q <= bp_update_valid_i;``
     - ``tr_valid_q <= bp_update_valid_i && bp_update_i.mispredict;``
     - SURVIVED (channel and ftl)
   * - M04
     - control
     - ``rtl/decode/ib_decoder.sv:462``
     - ``default:    legal = 1'b0;``
     - ``default:    legal = 1'b1;``
     - SURVIVED
   * - M05
     - control
     - ``rtl/lsu/ib_lsu.sv:597``
     - ``wb_vld_q <= wb_load;``
     - ``wb_vld_q <= me_live && me_adv_i;``
     - SURVIVED (argued equivalent, see below)
   * - M06
     - control
     - ``rtl/lsu/ib_lsu_seq.sv:161``
     - ``if (dev_rsp_valid_i) state_d = (killed || adv_i) ? SEQ_IDLE : SEQ_DONE;``
     - ``if (dev_rsp_valid_i) state_d = killed ? SEQ_IDLE : SEQ_DONE;``
     - ``prog-periph``, cycle 65, scoreboard: ``device access at 40000000: no peripheral-port
       access seen`` (no other test)
   * - M07
     - control
     - ``rtl/tcm/ib_tcm_ctrl.sv:176``
     - ``assign core_b_gnt_o = gnt[ReqCoreB];``
     - ``assign core_b_gnt_o = gnt[ReqCoreA];``
     - ``rand``, cycle 80 (t = 186984 ps), SVA ``ib_lsu.sv:708`` ``a_itcm_rsp_expected``
       (``reset_traffic``, ``dma_wait``, ``axi_load-c_mix``, ``prog-`` ``c_mix``, ``calls``,
       ``impl_faults``, ``memops``, ``rvc``, ``traps``)
   * - M08
     - data
     - ``rtl/fetch/ib_bpu.sv:327``
     - ``ghist_d = ghist_cur;``
     - ``ghist_d = '0;``
     - SURVIVED (channel and ftl); flagged only by ``branch_perf``, which fails on the
       reference
   * - M09
     - data
     - ``rtl/csr/ib_csr.sv:143``
     - ``CSR_MEPC:       own_rdata = {mepc_q, 1'b0};``
     - ``CSR_MEPC:       own_rdata = {1'b0, mepc_q};``
     - ``rand``, cycle 79, scoreboard: ``model mismatch, slot 0 pc 00000004 insn 34102d73:
       rd_wdata expected 0x00000150 got 0x000000a8`` (``csrr s10, mepc``; also
       ``reset_traffic``, ``dma_wait``, ``prog-`` ``atomics``, ``csr_priv``, ``impl_faults``,
       ``periph``, ``traps``)
   * - M10
     - data
     - ``rtl/exec/ib_mul.sv:84``
     - ``me_high_q <= (ex_op_i != MD_MUL);``
     - ``me_high_q <= (ex_op_i == MD_MULH);``
     - ``rand``, cycle 3242, scoreboard: ``model mismatch, slot 0 pc 00001592 insn 0255b9b3:
       rd_wdata expected 0x00000000 got 0x2b25b7e8`` (``mulhu``; also ``reset_traffic``,
       ``dma_wait``, ``axi_load-c_mix``, ``prog-c_mix``, ``prog-isa_alu``)
   * - M11
     - data
     - ``rtl/exec/ib_div.sv:126``
     - ``assign trial = {1'b0, rem_q} - {1'b0, dvs_q};``
     - ``assign trial = {1'b0, rem_q} - {1'b0, dvs_q} - 33'd1;``
     - ``rand``, cycle 4211, scoreboard: ``model mismatch, slot 0 pc 000003e0 insn 034a60b3:
       rd_wdata expected 0x00000000 got 0xffffffff`` (``rem ra, s4, s4``; also
       ``reset_traffic``, ``dma_wait``, ``pipe_perf``, ``axi_load-c_mix``, ``prog-`` ``c_mix``,
       ``isa_alu``, ``pipe_lat``)
   * - M12
     - data
     - ``rtl/tcm/ib_axi_burst.sv:162``
     - ``addr_q      <= head.addr;``
     - ``addr_q      <= head.addr & ~32'h7;``
     - ``reset_traffic``, before cycle 1591 (the DMA scoreboard's message has no cycle stamp),
       DMA scoreboard: ``RD id 14 addr 1000104e len 6 size 2 burst 1 beat 5 byte 10001060:
       read ec, model holds ed`` (no other test)

Totals:

* 7 of the 12 faults were caught: 2 of the 6 control faults and 5 of the 6 datapath faults.
* 5 survived: one of them is argued equivalent (M05), and four are real gaps in the tests.

Survivors
~~~~~~~~~

M01: an NMI is taken before an already-performed device access or AMO
  The NMI no longer waits when WB holds a device access or AMO that has already been
  performed. This fault is not equivalent: after MNRET, the performed access runs a second
  time. It survives because no top-level test drives the NMI input. A test that would catch
  it: the interrupt agent raises the NMI at random cycles while a program does device stores
  and loads on the peripheral port and AMOs on DTCM. The scoreboard then checks that each
  device access happens once on the bus and that mnepc points past the performed
  instruction.

  That test now exists: ``rand_sys`` (NMIs at random, densely during AMOs and in the cycle of a
  peripheral request; at the end of each program no peripheral access may be left without a
  retired instruction). The fault was applied again, to a copy of the sources with
  ``rand_sys``, and run in channel: ``rand_sys`` fails at cycle 4975, in its second program
  (AMOs with dense NMIs), on the RTL assertion ``ib_lsu_seq.sv:287``
  ``a_no_flush_unflushable``; the unmodified copy passes ``rand_sys``.

M03: the branch predictor trains only on mispredicted control transfers
  The fault changes timing only: every result stays correct, and the scoreboard cannot see it.
  The measured figures:

  * ``branch_perf``, alternating (learnable) loop: 37 mispredicts instead of 20 in channel, 39
    instead of 22 in ftl.
  * ``ftl_ipc`` in ftl: IPC 1.492 instead of 1.508, still above 1.25. In channel the IPC rises,
    from 1.373 to 1.407.

  A test that would catch it: ``branch_perf`` with an upper bound on the mispredicts of the
  alternating run (the predictor must learn that pattern), checked apart from the mispredict
  cost, so that the known cost failure does not hide it.

M04: reserved SYSTEM encodings with funct3 = 0 decode as legal and retire as no-operations
  Examples are SRET 0x10200073, SFENCE.VMA, and ECALL with rs1 or rd not zero; each should be an
  illegal-instruction exception. The fault survives because no test executes a reserved SYSTEM
  encoding. The illegal instructions executed are an OP with funct7 = 0x7f, the all-zero
  compressed word and accesses to absent or privileged CSRs (``traps.S``, ``csr_priv.S`` and the
  generator's exception segment). A test that would catch it: reserved SYSTEM encodings in
  ``traps.S`` expecting mcause 2 and mtval = the encoding, and the same encodings added to the
  generator's exception segment.

M05: the LSU's WB valid bit is set for a memory operation that was flushed in ME
  The fault is argued equivalent; no eqy proof was run. Every consumer of ``wb_vld_q`` is also
  gated in one of two ways:

  * by the core's WB valid (``wb_valid_i`` in the LSU, ``wb_v_i`` in ``ib_commit``: exception,
    no-interrupt, reservation set and store commit);
  * by ``wb_sb_q`` (store-buffer flush). ``wb_sb_q`` is 0 after a flush cycle, because
    ``sb_push`` is blocked by ``sb_flush``, which includes ``flush_i``.

  The retirement memory fields are reported only for a valid WB slot. An eqy run on
  ``ib_lsu`` with the original as gold would prove or refute this.

M08: the global history is cleared in most cycles
  It is cleared in every cycle in which no predicted conditional branch is looked up, so the
  gshare keeps at most one bit of history. The fault changes timing only:

  * ``branch_perf``: the learnable loop now mispredicts 273 times instead of 20, and the
    measured mispredict cost rises to 12.857 cycles. ``branch_perf`` already fails on the
    reference, so this is no catch.
  * ``ftl_ipc``: no measurable effect (ftl IPC 1.507 instead of 1.508), because the FTL kernel's
    branches do not need history.

  The same alternating-run bound as for M03 would catch it. So would ``branch_perf`` itself once
  the known mispredict-cost issue is fixed.

Weaknesses shown
~~~~~~~~~~~~~~~~

* The random test generates no AMO, LR or SC, no NMI, and no illegal encodings other than an
  OP with funct7 = 0x7f, the all-zero compressed word and an access to ``satp``. The faults in
  the device-access sequencer (M06) and the TCM burst address (M12) were each caught by one
  test only.
* ``branch_perf`` checks the taken-branch bubbles and the mispredict cost in one test. While its
  known failure stands, a timing fault in the predictor is caught only if it breaks the
  taken-branch check. It does not check that the learnable run was learned, which the cost
  figure assumes.
* The DMA scoreboard's mismatch message carries no cycle, and the test runs on to its end after
  a mismatch.
