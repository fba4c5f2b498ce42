Mutants
=======

Planted faults
--------------

The faults in this chapter are deliberate test bugs. Each one is a one-line change of the RTL
made in a throw-away copy of the repository, to measure whether the testbench detects it. None of
them is part of the design: no fault is committed to the sources, and no define, parameter or
plusarg enables one. The table of the faults is ``dv/mutants/mutants.tsv``; the stage that
applies and runs them is ``make mutants`` (``dv/mutants/ib_mutants.py``), the last stage of CI.

The stage
---------

``make mutants``:

#. copies the repository without its build folders to ``build/mutants/base``, builds there the
   testbench of every test named in the table with every core, and runs each such test on this
   unmodified copy: a test that fails there cannot kill a fault, and the stage fails;
#. for each fault, copies the base again to ``build/mutants/<id>``, applies the fault, builds the
   testbench of its test and runs that one test; ``MUTANTS_JOBS`` faults at a time (default half
   the cores), each build with ``TB_JOBS`` jobs (default 2); ``MUTANTS="M01 M07"`` runs some
   faults only, ``MUTANTS_BASE_JOBS`` sets the jobs of the base build (default every core);
   once a fault is judged, its copy's build folder is removed (the copy keeps ``build.log``,
   ``test.log`` and the test's log as ``run.log``), so the stage holds the base build and the
   copies in progress, not one testbench build per fault; a build error prints the last line of
   the build's log;
#. prints one line per fault and fails unless each fault marked *killed* is killed and each
   marked *waived* survives (a waived fault that is killed is a failure too: the table is then
   out of date). A fault marked *open* (drawn and given a test, but not yet confirmed by a run)
   is printed as OPEN with what happened (a wall-clock time-out is no kill); it fails the stage
   only when it cannot be applied or built. Every open fault is listed in :doc:`known_issues`.

A fault is applied to its drawn line, followed from the commit of its draw to the tree being
tested through git's diff of its file (the table's draw column names the commit, its line column
gives that commit's line): the line must be unchanged since the draw and hold the old text once.
A line that only moved still applies; a line that was changed or removed, or a file that is gone,
fails the stage with the fault's id before anything is built: the fault must be drawn again. A
fault that cannot be applied is never a pass. The match never falls back to another line holding
the same text (the old texts of M02 and M18 occur on several lines of their files). ``make
mutants-check`` runs this check alone (no build); it needs the repository's history back to the
commits of the draws (a shallow clone fails it).

A fault is *killed* when its test, which passes on the unmodified copy, fails on the faulty copy
through one of the testbench's own checks: the reference-model scoreboard, another checker of the
environment, an SVA assertion of the RTL or the testbench, a unit bench's check, a proof's
counterexample, or the test's cycle watchdog. A build error is no kill, nor is the wall-clock
limit (``timeout 900`` of the test rule in ``dv/tb.mk``, exit status 124, or the stage's own
``MUTANTS_TIMEOUT``), nor a test that ends without a check's message. The stage prints the first
failing check of each kill with its core cycle: the scoreboard's ``[N]`` is the cycle;
Verilator's assertion messages print the simulation time t in ps, converted as
(t - 1176) / 2352 + 1 (2352 ps clock period, first rising edge at 1176 ps); the unit benches'
stop time is divided by their 10-unit clock period.

Build time: the testbench of each copy is built without coverage instrumentation and with
unoptimized C++ (``TB_COVERAGE=`` and ``TB_COPT=-O0`` of ``dv/tb.mk``; the simulation of one test
is short, its build dominates), and the C++ goes through ccache (``OBJCACHE=ccache``; CI keeps
the cache in ``build/ccache``). ccache serves the reference model, the verilated runtime and any
file of the generated model that the fault leaves unchanged; a fault that reorders a declaration
of the generated model's root class changes its precompiled header, and then every file of the
model is compiled again. Such builds (no coverage instrumentation, -O0) simulate exactly what
the builds of ``make test`` simulate.

The draw
--------

The draw was made once, on the sources of commit ``fd8690f``. The candidates are the logic lines
of every unit folder of ``rtl/`` (``pkg`` excluded): assignments, conditions, continued
expressions and case items with a statement, outside the assertion blocks (``ifndef
SYNTHESIS``), without declarations, module structure, port connections, generate conditions,
elaboration checks, lint sinks and the reset condition itself (``dv/mutants/ib_mutants.py
candidates``: 6029 lines). The draw, in bash with GNU coreutils 9.7 and OpenSSL 3.5::

    python3 dv/mutants/ib_mutants.py candidates > cand.txt
    shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:ibadan-mutants-fd8690f -nosalt \
        </dev/zero 2>/dev/null) cand.txt > draw.txt

The lines of ``draw.txt`` were taken in order, with these rules fixed before any run: at most
three faults per unit folder, 15 control and 15 datapath faults. Control means valid, ready,
grant, stall, flush, enable and state-transition conditions, occupancy counts and legality
decisions; datapath means values, addresses, read data, result and operand selection and the
operation fields of the decode tables. Each line got one plausible slip, chosen before any run:
a dropped qualifying term, a stuck value, a wrong index or operand, an off-by-one.

* Accepted (positions in ``draw.txt``): 1, 2, 4 to 17, 19, 22, 23, 24, 27, 28, 29, 33, 38, 51,
  60, 66, 72, 79.
* Skipped as not logic, which the candidate filter let through: 3 (a declaration of a
  package-scoped type), 30 (a generate case item), 36 (an elaboration-time function of the RAM
  macro selection).
* Skipped because the unit folder already had three faults: 18, 20, 21, 25, 26, 31, 32, 35, 37,
  39 to 48, 50, 52, 53, 55, 59, 61, 62, 64, 65, 67 to 71, 73 to 78.
* Skipped because the control half was full (from position 33 on): 34, 49, 54, 56, 57, 58, 63.

The units ``exec`` and ``top`` got no fault in this draw: their first drawn lines came after the
draw was complete (``top``) or after their half was full.

Three rows drawn again
~~~~~~~~~~~~~~~~~~~~~~

After the merge of the integration branch (commit ``7eb6dfa``, the RTL of the fetch, I-cache,
interrupt, error-event and TCM, lockstep and trace work), ``make mutants-check`` found the lines
of three rows changed and 27 applying (twelve of them on moved lines):

* M09, ``rtl/dcache/ib_dcache.sv`` line 888 of ``fd8690f``: the D-cache's one error-event valid
  became one valid per event, and the line is gone;
* M14, ``rtl/icache/ib_icache.sv`` line 259: the response default of the I-cache's L stage was
  rewritten (the response now comes from the split data halves), and the line is gone;
* M19, ``rtl/fault/ib_fault_log.sv`` line 183: the drop count no longer adds the input's lost
  count, which is the fault's own new text.

These three rows only were drawn again, on commit ``7eb6dfa``, with the same two commands (the
same pass phrase of the random source; 7023 candidates) and the same rules, the 27 kept rows
counting against the unit limit and the halves: one control row (for M09) and two datapath rows
(for M14 and M19) were open. In the order of that draw:

* Accepted: 3 (``rtl/exec/ib_alu.sv:125``, the czero.nez result: datapath, M14), 4
  (``rtl/csr/ib_csr.sv:436``, the CBCFE enable of menvcfg: control, M09), 19
  (``rtl/fault/ib_fault_regs.sv:397``, the requester field of the log's info register:
  datapath, M19).
* Skipped because the unit folder already had three faults: 1, 2, 6, 8, 9, 12, 13, 14 (core, lsu,
  fetch, decode) and, once 4 was taken, 10 and 11 (csr).
* Skipped because the control half was full (after 4): 5, 7, 15, 17, 18.
* Skipped because the line is a kept row's (M15): 16.

Their rows name the draw ``7eb6dfa:<position>`` and the lines of that commit.

One row drawn again
~~~~~~~~~~~~~~~~~~~

After the merge of the coherent D-side, the memory attribute regions, the RV32F integration and
the shared L2, ``make mutants-check`` found the line of one row gone: M03,
``rtl/dcache/ib_dcache_lookup.sv`` line 211 of ``fd8690f`` (the lookup's MSHR line match), moved
to ``ib_dcache_lk_victim.sv`` by the split of the lookup with its signal renamed. That row only
was drawn again, on commit ``1a8d53b``, with the same two commands (the same pass phrase;
9750 candidates) and the same rules, the 30 kept rows counting against the unit limit; one
control row was open. In the order of that draw:

* Skipped as datapath (only a control row was open): 1 (``rtl/top/ib_complex.sv:1190``, the
  default of a request struct), 2 (``rtl/top/ib_complex.sv:886``, an error event's payload).
* Skipped because the unit folder already had three faults: 3 (``rtl/decode/ib_issue.sv:80``).
* Accepted: 4 (``rtl/l2/ib_l2_dec.sv:320``, the data read of a dirty victim's write-back in the
  L2's decision stage: control, M03), run by the L2 unit bench (``test-l2``, both
  configurations; the stage's runner takes that target since this draw).

Its row names the draw ``1a8d53b:4`` and the line of that commit.

The table
---------

One row per fault: id, draw (the commit drawn on and the position in that draw), file, line (of
that commit), class, configuration, test (the make target run in the copy), old text, new text,
status (killed, waived or open) and the result recorded when the row was last run (the killing
check and its cycle).
Every fault runs in channel, the smallest shipped configuration, which has every drawn line; the
TCM fault runs in the TCM unit bench (``test-tcm-channel``), the one unit bench that exercises its
line; M12, M15, M23 and M24 run their module's proof (``formal-<proof>``, a target of ``make
formal``).

.. literalinclude:: ../dv/mutants/mutants.tsv
   :tab-width: 2

Results
-------

First round, on the sources of commit ``fd8690f`` (the draw's), with the stage's own functions
(copy, apply, build, the one test), at most two faults at a time with two build jobs each, on a
machine shared with other builds (load average 20 to 30 on 8 cores):

* the tests of the killed and waived rows, on the unmodified copy: each passes (``rand``,
  ``reset_traffic``, ``dc_err_resp``, ``test-tcm-channel``, ``formal-ib_axi_id_timeout``,
  ``formal-ib_irq_tree``);
* the faults marked *killed* in the table: each failed its test by the check named in its row,
  at the cycle given; M05 survived and is waived (below); M01's test ran into the 900 s
  wall-clock limit (no kill; killed in the second round, below); every other fault was
  *open*: drawn, given the test that should catch it, and not run yet;
* build of one faulty copy's channel testbench with the stage's options (-O0, no coverage) under
  that load: 157 to 364 s, and 8.3 and 11.3 minutes (M18, M01) where the fault changed the
  generated model's root class and nothing came from ccache (M18: 2 min 50 s of CPU); M20 and
  M04 ran before those options were chosen, in builds with coverage at -O1 (153 and 163 s, the
  unchanged files from ccache); the killing tests took 21 to 33 s; the TCM unit bench with its
  two seeds 276 s including its build. The base build of the stage is one such build with every
  core.
* ``make mutants MUTANTS="M20 M26" MUTANTS_JOBS=1 MUTANTS_BASE_JOBS=2``, end to end, after the
  merge of the shell/complex split of the top level (which moved the line of M27 by ten lines;
  the stage's match still applies it, checked for all 30 rows): passed in 1293 s under that
  load: the base builds of the TCM bench and the channel testbench and the programs 736 s, the
  two reference tests, then M20 killed at cycle 80 (303 s for its build and test) and M26 at
  cycle 8 (137 s).

The first round's M09 (the D-cache's error-event valid reduced to its first event, killed by
the error-event check of ``dc_err_resp``) and the first M14 and M19 (not run) are gone with their
lines; the rows of those ids are the ones drawn again.

Second round, with the stage's functions (``run_one``: copy, apply, build with the stage's
options, the one test) two faults at a time, ``TB_JOBS=2``, load average 11 to 19 on 8 cores:

* on the stage's base copy of this branch before the merge of the integration branch: the
  references of the open rows' tests (each passes: ``axi-prog-c_mix``, ``dbg_regacc``,
  ``dbg_regs-calls``, ``dbg_step-traps``, ``dc_envcfg``, ``dc_rand``, ``fault_log``,
  ``fault_rwdt``, ``irq_rand``, ``prog-periph``, ``prog-traps``, ``rand``, ``rand_pmp``), then
  M06 killed (277 s for build and test), M07 killed (140 s), M08 killed (201 s),
  M10 killed (108 s), M11 killed (157 s), M28 killed (146 s); M12 survived ``prog-traps``
  (below);
* M01 with the new cycle limit of ``ic_uncached`` (100,000 cycles; the program takes 1,483
  cycles in channel, reference run passed on the unmodified copy, 118 s with its build): killed
  at the limit, cycle 99,019, 71 instructions retired (279 s);
* M03 with ``dc_rand``'s former cycle limits (1,500,000 a program, 4,000,000 in all): no check
  had fired after 667 s (about 930 simulated cycles a second in an unoptimized build under that
  load, so the limit was about 70 minutes away); ended by hand, no kill. ``dc_rand`` now limits
  each program to 200,000 cycles and the run to 1,000,000, about four times its longest
  measured run (the four programs take 71,000 cycles in channel, run here, and 115,000 in ftl,
  at most 45,000 each, read from logs of earlier ftl runs; ftl was not run with the new limits);
* on the merge with that ``dc_rand`` (its reference run on the unmodified copy passes: 70,536
  cycles, 211 s with the build): M03 killed at the new program limit, cycle 200,011, 3,961
  instructions retired (333 s), M16 killed by the scoreboard at cycle 2,981 (183 s);
* on the merge of the integration branch (``7eb6dfa``), base copy built and the references of
  the three rows drawn again run first (``rand``, ``dc_envcfg``, ``fault_log``: each passes;
  258 s with the build): M14 killed (227 s), M09 killed (96 s), M19 killed (174 s);
* the row drawn again on ``1a8d53b`` (M03, in the L2): the reference ``test-l2`` passed on the
  unmodified copy; M03 killed by the L2's assertion ``a_wbb_has_data`` (a write-back line
  without its data read) in the first run (104 s for the reference, build and test).

Third round, the stage in ``.ci/run`` on a clean clone of the landed source (every row, four
faults at a time, ``TB_JOBS=2``, the shared machine): 30 faults in 929 s; the whole ``.ci/run``
took 33 minutes (lint 43 s, elab 50 s, test 891 s, coverage 25 s, formal 24 s, mutants the
rest). The rows that were open because their files changed before landing were killed there
(M01, M03, M04, M06, M07, M11, M16, M18, M25, M26), and so were M13, M17, M21, M29 and M30;
M22, killed on the first round's source by ``a_entry_is_store`` at cycle 12, survived
``reset_traffic`` on the landed one; M24 (``prog-periph``) and M27 (``irq_rand``) survived; M12
survived again. The table holds the verdicts of this run.

Fourth round, the four survivors of the third round, each given a stronger check (the stage's
own run, ``make mutants MUTANTS="..." TB_JOBS=2``, two faults at a time, on the shared machine):
M12 and M24 killed by the new unit proofs ``formal-ib_decoder`` and ``formal-ib_lsu_seq`` (6 s
each, no build), M27 killed by the interrupt-controller model's check of a HIGHEST read in
``irq_rand`` at cycle 6,718 (HIGHEST read 0x80000301, the model expects 0x80000303: source 1
named instead of source 3; 1,147 s for its build and test; M22 and M27 together 1,721 s with
the base build, on a machine at load 30 on 8 cores), and M22 killed by the testbench assertion
``a_wb_from_me`` in ``reset_traffic`` at cycle 12, after the power-up reset (854 s
for its build and test, 1,201 s with the base build). M22
first ran against ``a_wb_entry_held`` alone and survived (1,094 s): the one reset of
``reset_traffic`` did not fall after a store that kept its owner flag, and the power-up value
of the flag was clear. The references of their tests passed on the unmodified copy first.

Fifth round, the stage in ``.ci/run`` on a clean clone of the source with the D-cache's
"again" answers of the sequenced port: M16 (``sq_to_wbb`` forced to 1 in
``ib_dcache_lk_act``) survived ``dc_rand`` in channel; the others were killed. With the
"again" answer the flag no longer changes a result: it only adds a write-back-buffer reason to
the hold after an "again", which ends the hold before its real cause (a busy line, a refill),
so the operation asks again early and is answered "again" once more. The hold's assertion
``a_again_hold`` (``ib_dcache_held``) now requires exactly one reason per "again" (the design
sets one in every branch of the lookup's decision); ``make mutants MUTANTS=M16`` kills the
fault with it at cycle 377 (97 s), and ``make test-dcache`` and the D-cache top-level tests
pass with it.

Cycle limits: an unoptimized build on the loaded machine simulates about 350 cycles a second
(``irq_rand`` in channel: 57,000 cycles in 161 s), so a test limit of millions of cycles turned
a hang into the wall-clock limit, which is no kill. The top-level tests of the table that had
such limits now end a hang at a few times their measured length in both configurations
(``rand`` 50,000 cycles a program and 200,000 in all, ``rand_pmp`` 150,000 and 500,000,
``reset_traffic`` 50,000 for its program and 300,000, ``irq_rand`` 150,000 and 400,000,
``dbg_regs`` 100,000, ``dbg_step`` 400,000, ``dbg_regacc`` 300,000; every test prints the cycle it
ended at); ``prog`` keeps 2,000,000 (:doc:`known_issues`). The other rows were not run again
with these limits.

Survivors
---------

Four faults survived their tests on the landed source besides the waived M05; each now has a
check that kills it (fourth round above). M12 and M24 cannot be seen at the ports of ``ib_top``
(argued below, not proved): a unit proof of the module's interface kills them, as a unit bench's
check would; they count as killed by that proof, and the argument is kept here.

M05, waived: the reset value of the TCM response flag of the load unit (``ib_lsu_ld``)
  The fault resets ``tcm_want_q`` (the TCM response of this cycle is the ME load's data) to 1
  instead of 0. It survived ``reset_traffic`` and ``rand``. The flag is 1 only in the first cycle
  after reset, and it is read only through ``ok_o`` and ``rd_need_o``, which the load-store unit
  uses under the ME stage's valid; that valid is reset, so no load is in ME in that cycle and
  nothing reads the flag. Argued from the RTL, not proved: an equivalence check of ``ib_lsu_ld``
  alone fails (its ME valid is an input there), and a proof at the level of ``ib_lsu`` with the
  two reset values was not run. If the argument holds, no test can catch the fault at the ports
  of ``ib_top``. The one waiver used of the two allowed.

M12, killed by ``formal-ib_decoder``: a compressed instruction's original word keeps its upper half
  The fault drops the zero extension of ``orig_insn`` in the decoder. It survived ``prog-traps``,
  and no program can kill it: the only source of a compressed instruction
  is the realigner's ``make_instr``, which already builds its word as ``{16'h0, halfword}``; the
  instruction queue stores and returns whole entries, and the abstract-command instruction of
  the debug unit is never compressed. So the decoder never sees a compressed instruction with a
  nonzero upper half, and an illegal compressed instruction followed by a nonzero halfword
  shows the same ``mtval`` with and without the fault (read from the realigner's code; not
  run). The proof ``ib_decoder`` (``dv/formal/ib_decoder_formal.sv``) checks the
  decoder's interface for every fetch input: the pass-through fields, the instruction word of
  the retirement record and ``mtval`` (the 16 bits zero-extended for a compressed instruction),
  the cause and ``tval`` of a fetch fault and of an illegal instruction; the fault fails
  ``p_insn``.

M22, killed by ``a_wb_from_me`` (``reset_traffic``): the WB register's valid reset to 1
  In the first cycle after a reset the WB stage of the load-store unit then holds its datapath
  register's stale uop as valid. The core's WB valid is reset, so no commit, exception, record or
  reservation follows; the one effect is ``sb_flush_o`` when the stale ``sb_q`` is set, which
  frees nothing in the reset store buffer. The first round's kill came from the RTL assertion
  ``a_entry_is_store`` on the random power-up value of ``sb_q`` and ``op_q`` (set, and not a
  store), which the landed source's power-up values no longer gave. The testbench checker
  ``ib_lsu_sb_sva`` (``dv/tb/ib_lsu_sb_sva.sv``, bound into every ``ib_lsu``) now checks the WB
  stage's occupancy as the header of ``ib_lsu_wb`` states it (the uop in ME in cycle t is in WB
  in t + 1: ``a_wb_from_me``, WB valid only in the cycle after ME advanced a uop into it) and
  the store buffer's side of the WB ownership (``a_wb_entry_held``: a valid WB store that owns a
  store-buffer entry finds a speculative entry). By the checker's logic the fault fails
  ``a_wb_from_me`` at the first edge after every reset, whatever the datapath register holds; ``a_wb_entry_held`` alone
  catches it only after a reset that follows a store which kept its owner flag.

M24, killed by ``formal-ib_lsu_seq``: the device request counted as taken without ready
  The fault sets the sequencer's ``performed`` flag in the cycle the device request starts
  instead of the cycle it is taken. The flag is read only when the WB register loads the ME uop
  (``noint`` of the retirement), and a device access leaves ME only after its response, when the
  flag is set with and without the fault; while a flushed (orphaned) request still waits for
  ready, the next uop that may leave ME is not a device access, AMO or SC (those wait for the
  sequencer), so the flag is masked. ``prog-periph`` and any test with a peripheral model that
  holds ready low cannot see it. The proof ``ib_lsu_seq`` (``dv/formal/ib_lsu_seq_formal.sv``,
  abc pdr, every input free) checks the meaning of ``performed_o`` the module header gives (it
  rises only after a device take or a locked read or write grant) and that a device request is
  held until ready; the fault fails ``p_performed``.

M27, killed in ``irq_rand`` (interrupt-controller model): HIGHEST reads the last taken source
  The fault makes the HIGHEST register (the request the controller now presents) return the
  source of VECTOR (the last one taken). ``irq_rand`` read HIGHEST only from the program's
  segments, with MIE set, where a presented request is taken before the load, so its HIGHEST
  reads saw no request, and then only the valid bit is specified (argued from the generator's
  code, not traced). The nesting handler of ``irq_rand`` now
  reads HIGHEST after VECTOR, with MIE still clear: when a second source of higher priority is
  pending, the controller presents it (another source than the one just taken) and the model's
  prediction of the read differs from the fault's. ``irq_cost`` keeps the handler without that
  read (its take cost figures).

Four faults are killed by a proof instead of a simulation (their modules have no unit bench
and their proofs exercise every case): M15 (the timeout cell's injection taken only when armed
before the start) by ``formal-ib_axi_id_timeout``, M23 (a group of the interrupt tree reading the
eligibility of group 0) by ``formal-ib_irq_tree``, M12 by ``formal-ib_decoder`` and M24 by
``formal-ib_lsu_seq`` (above); the top-level tests of M15 and M23 (``fault_inject``,
``irq_rand``) were not run against them.

Earlier planted-fault runs (13 faults on an older source, whose lines had moved) are replaced by
this table and do not count; the weaknesses they showed are kept in :doc:`known_issues`.
