Known issues
============

Every failing test, missed target, feature not yet built and known weakness, a line each with its
reason. The README's list is this one. Tests listed in ``TB_KNOWN_FAIL`` of ``dv/tb.mk`` run in
``make test-top`` and print KNOWN-FAIL without failing the suite.

Failing tests and missed targets
--------------------------------

* The I-cache mispredict figure (``axi-branch_perf``, ftl) is 3.996 cycles, the same as the
  ITCM's: the I-cache grants a restart two blocks (the last block of a line and the first of
  the next in one read), and its worst single mispredicts are the ITCM's five-cycle taken
  ``bnez`` below (same benchmark, same fetch).
* The ITCM mispredict figure has little margin (3.992 against 4). Per mispredict, from the
  retirement trace, every mispredict of the benchmark costs four cycles by the architecture's
  measure (its successor retires five cycles after it: the redirect cycle and the four of the
  target from F1 to EX; ``branch_perf``, ftl: worst 4, mean 4.000 over 289 mispredicts). The
  taken mispredicts of the inner ``bnez`` (10 per run, successor at halfword 1 of its block)
  lose five cycles to the next branch against the same branch predicted right: analysed, the
  cause is the pairing, not the halfword. Predicted right, that ``bnez`` sits in slot 0 with
  its target in slot 1 of the same pair; after the mispredict the target comes five cycles
  after the branch's retirement, so the stream loses the pair's cycle as well. The four-stage
  restart (F1, F2, DE, IS) cannot recover it; not fixed.
* The per-mispredict figure of ``branch_perf`` (successor's retirement after the branch's, less
  the redirect cycle) sees only the successor's delay, not a lag of the instructions behind it;
  the breakdown's cycles lost to the next branch show those cases; it is printed, not checked.
* ``trace_filter:trace_mix`` fails in both configurations: its first trace window ends at
  expected event 658, before the program's end (``make test-top-ftl-trace_filter-trace_mix``);
  the filter model of the testbench and the trace unit disagree on the window, not analysed
  (which of the two follows the trace chapter is not settled). The filter, range, privilege and
  trigger bins of ``cg_trace`` are ignored bins until it passes. The other trace tests
  (``TB_TRACE_TESTS``) pass in both configurations. Listed in ``TB_KNOWN_FAIL``.
* ``axi-branch_perf`` (ftl) fails its worst-single-mispredict check: five cycles, more than four
  (the taken ``bnez`` below); its mean is met. Listed in ``TB_KNOWN_FAIL``.
* ``dbg_halt:c_mix`` on ``ib_top_ls`` (channel) fails at the first clock edge: the assertion
  ``a_count_consistent`` of the checker complex's trace input FIFO; complex 1's debug-core
  reset comes through the lockstep delay line, whose state before the first edge is not reset,
  and the trace unit was added after the lockstep unit. A power-up reset weakness of the
  checker complex in lock mode; not fixed. Listed in ``TB_KNOWN_FAIL``.
* ``branch_perf`` in channel prints its figures without checking them: the 64-entry gshare does
  not learn the benchmark's reference pattern, so the run-difference figure is not measurable
  there. The per-mispredict cost from the retirement trace and the return-stack call loop need
  no learned pattern, but are checked in ftl only: the channel build of this source was not
  run, so their channel figures are not known (with its 8-entry BTB, returns and calls of the
  call loop may also miss in the BTB).
* Core clock with the unit hierarchy kept (``make synth-hier``, ftl, before placement): missed,
  worst setup slack -276.1 ps at the slow corner (380.4 MHz), 2868 failing endpoints
  (:doc:`implementation`), after the redirect rework (raw redirect valids, one copy per
  destination, decoded in parallel in fetch), which removed the redirect chain into the
  I-cache addresses (-586.4 ps before). Remaining: 2585 endpoints on the D-cache eviction
  address (combinational from the lookup) into the LSU's reservation compare, the D-cache
  sequencer's request and no-interrupt flag and the interrupt decision of commit (-276.1 ps);
  242 from fetch's copy of the commit redirect through the request valid and the ITCM bank
  arbitration into the ITCM macros' write data, and into the return-stack restore (-214.3 ps);
  39 from the PMP entries through the ME stall and the EX advance into the D-cache lookup
  enable (-19.9 ps); 2 from the debug halted flag into fetch (-3.4 ps). One run of the reworked
  source (earlier attempts: -931.2, -504.7 and -586.4 ps); the best figure is this one. The
  flat synthesis (``make synth``, +9.3 ps) was not run again on the reworked source, and the
  channel configuration (``make synth-hier IB_CFG=channel``) was started but not finished, so
  channel has no timing figure and no cells per unit yet. No layout has been run (``make pnr``
  is written, not run).

* Mutants stage (``make mutants``, :doc:`mutants`): of the 30 faults (27 drawn on one commit, three
  drawn again after a merge changed their lines), 25 are killed on the landed source, 1 is
  waived (M05) and 4 are open because they survived their tests there: M12 (``prog:traps``),
  M22 (``reset_traffic``; killed on an earlier source by an SVA at cycle 12), M24
  (``prog:periph``) and M27 (``irq_rand``). Each needs a new test, a stronger check, a proof of
  equivalence or the last waiver; the stage reports an open row as OPEN with its verdict without
  failing. The whole ``.ci/run`` took 33 minutes on the shared machine, the stage 15.5 of them
  (30 faults, four at a time), above the half hour the requirements aim at.
* The unit bench of the I-cache (``make test-icache``, both configurations) was written and
  passed against the cache's ports before the per-detector error-event ports landed
  (``err_valid_o``/``err_o`` became one per detector, ``err_lost_o`` went away); it does not
  build on the landed source and is not part of ``make test`` until its event checker takes the
  new ports. The I-cache uncached-flush race it found is fixed in the RTL (:doc:`icache`); that
  fix was run by the top-level tests of ``make test``, not by the bench, on the landed source.
  The D-cache unit bench (``make test-dcache``) takes the new ports and is back in ``make test``.

Features not built
------------------

* Coherent L1 interface (:doc:`coherence`): the channels, transactions, states and rules are
  defined with their encodings and payload structs; the caches still speak AXI through the
  instruction and data masters (no MESI states, no snoop port, no bridges), and the two-core
  cluster with its L2 is not built.

* Formal proofs of the I-cache's and the D-cache's control.
* The layout (``make pnr``) is not part of CI; CI runs lint, elab, test, coverage, formal and
  mutants.
* Split-lock: the split-mode tests (two programs on the two complexes, each with its own
  reference model and scoreboard, DMA into both TCMs, debug access to both) are not built; split
  mode is covered by lint and elab only. The self-test against a planted stuck compare (a
  mutant) is not run. No synthesis target for the lockstep unit (the slang frontend flattens
  ``ib_top_ls``; cell count and timing of the unit are not measured).
* Instruction trace: the unit was run in a bench outside the repository and in one ``ftl_ipc``
  run with the trace enabled over APB by a local change of the test (IPC 1.508, the same 54,503
  instructions in 36,144 cycles as with the trace off; that run also set ``TRSTATUS.OVF``
  with a sync period of 16 packets, on a source before the packetizer change that does a
  record in the cycle of its SYNC; not run again). The testbench's decoder and trace tests
  are in ``make test`` and listed as known failing (see Failing tests).
* Floating point (RV32F): the unit ``ib_fpu`` and its register file ``ib_fpu_regfile``
  (:doc:`fpu`) are built and checked by ``make lint`` and ``make elab`` as tops of their own
  (ftl); ``ib_complex`` does not instantiate them yet. Not built: decode of the F instructions
  and their compressed loads and stores, ``misa.F``, ``mstatus.FS`` and ``SD``, ``fcsr``
  (``frm``, ``fflags``), the FP scoreboard and forwarding, the retirement records of FP writes
  that complete after commit, debug access to the FP registers and the execution of F
  instructions in the reference model (its RV32F arithmetic is built and serves the unit
  bench, ``make test-fpu``).

Weaknesses
----------

Verification infrastructure

* Mutants stage: most top-level tests end a hang only at a cycle limit far above their run
  length (2,000,000 cycles for the program and I-cache tests, 3,000,000 for ``irq_rand``); in an
  unoptimized build under load (about 930 simulated cycles a second) a fault that hangs such a
  test runs into the 900 s wall-clock limit, which is no kill. ``ic_uncached`` (M01) and
  ``dc_rand`` (M03) got limits of a few times their measured length; the other tests were not
  changed.
* Mutants stage, M05 waived: the load unit's TCM response flag reset to 1 survives its tests;
  argued to have no effect (it is read only under the ME valid, which is reset), not proved
  (:doc:`mutants`, *Survivors*).
* The proofs of ``ib_store_buffer`` and ``ib_axi_id_timeout`` hold within the environment rules
  they assume (no push when full or in a flush cycle, a commit only with a speculative entry; a
  start only on a free ID, responses only for an outstanding or quarantined ID, a limit below
  15); the store-buffer reference keeps four address and data bits per entry.

Core and fetch

* Return stack: a restore sets the pointer and the top entry from the checkpoint; entries below
  the top that a longer wrong path overwrote (two or more returns followed by calls before the
  redirect) are not restored. Measured: ``branch_perf``'s call loop, 0 of 1024 returns
  mispredicted behind 256 mispredicted branches (ftl); ``prog:trap_ras`` passes (fewer than
  one mispredict per iteration).
* Faults that the top-level tests missed in an earlier planted-fault run on an older source
  (not rerun; not part of the table of :doc:`mutants`): reserved SYSTEM encodings decoded as
  legal (no test executes them); predictor training and history faults that only cost cycles.
* ``mcycle`` and the event counters do not count while WFI gates the core clock.

Floating-point unit

* Unit bench (``make test-fpu``): one seed of 1,000,000 operations in CI. The acceptance check
  decides refusals exactly only where the bench can count the unit's contents: while a queue
  entry of a killed operation may still be present (it counts until it reaches the head) the
  bench accepts either answer when the count is between its bounds, and it checks the exact
  latency only for responses no such entry can precede.
  ``tb_fpu_regfile`` never writes one register from both ports in a cycle (port 1 over port 0
  is not run: the unit's assertion stops the run). ``cg_fpu`` crosses the operation with the
  rounding mode and the operand class, and the operation with the rounding mode and the flags,
  not all four at once (most bins of a four-way cross cannot occur and Verilator ignores
  ``binsof``, so they could not be excluded). The bench was run
  against two planted faults only (:doc:`fpu`), not against the mutants stage.
* The reference model's RV32F arithmetic was cross-checked with the host in four rounding
  modes (RMM only against hand-derived vectors); FMADD's flags only against hand-derived
  vectors (the host's ``fmaf`` is a library routine).
* One FDIV or FSQRT at a time, the next 14 cycles after the previous one; the recurrence runs
  its 13 steps for special operands too (fixed latency).
* Completion-slot conflicts cost a cycle: a misc operation three cycles after an FMA
  operation, and an FMA or misc operation that would complete with the divider, wait one
  cycle; the slot of a killed operation stays reserved.
* Combinational paths of the interface the core integration must budget: ``req_ready_o`` from
  ``req_i.op``; ``rsp_valid_o`` from ``commit_i`` (a result presented in its commit cycle).
* ``make synth IB_UNIT=<unit>`` writes the unit's timing report, then fails on the closing
  summary, which reads the report of ``ib_top``.

Caches and AXI masters

* PMP and fetch: the I-cache's PMP gate is per fetch block and its reads are lines: a block
  with one executable granule is read, and so is the rest of its line; the next-line prefetch
  checks the first granule of its line only. A region that must see no instruction read is
  aligned to 32 bytes (``axi-ic_spec`` uses 64-byte regions).
* Device fetch: an interrupt taken after a device block was read (the pipeline empty, the read
  made) discards it and reads the block again after the handler; device code runs one block
  at a time after the pipeline drains (the rate is in the README).
* I-cache double grant: a restart whose upper block misses (or fills, or whose read of the grant
  cycle was not made) answers its lower block only together with the upper one, so a cold
  restart also waits for the upper block's line (up to a second line fill when it is the next
  line); the double is granted without knowing whether fetch uses the upper block (a predicted
  taken branch in the lower one). A parity error of the second tag copy is found only when its
  set is looked up as the request's own set (the upper block's fast path only declines).
* D-cache: a wrong-path load may still start a refill (a miss allocates before the load's
  branch resolves); a bus error on that refill is reported by the data master (event, no trap).
* D-cache: an uncached read of AXI memory (cache disabled) waits until its load is the oldest;
  an interrupt taken before the load commits makes it read again.
* D-cache: after a write timeout the next write on the same ID waits for the late B
  (quarantine); a slave that never answers stops the write-backs (the NMI reports it).
* D-cache: a waiting read replays conservatively (only when the write-back buffer is idle) and
  the write-back buffer holds one line, freed at B; the data master sends one AW/W at a time
  and keeps one write per ID outstanding. Measured (``make test-top-ftl-dc_wb_stream_b20``, B
  20 cycles after the last W beat): a store-miss stream with dirty victims takes 33.99 cycles
  per store against 16.98 with clean victims, a load-miss stream 34.03 against 28.08; at a B
  latency of 1 and in channel there is no cost (:doc:`dcache`, performance). A second line with
  its own write-back ID (its B error and timeout on the write-back event port, whose
  one-event-per-cycle rule then needs the two lines' expiries kept apart) is not built.
* D-cache: FENCE and FENCE.I wait for the D-cache's posted-store flag (``wr_idle_o``), which is
  low for two cycles after any store drained to the D-cache, also a cached one: such a fence
  completes two cycles later than the empty store buffer alone would allow (reasoned from the
  flag's terms; ``ftl_ipc``, ``pipe_perf`` and ``dc_ftl_ipc`` figures are unchanged).
* D-cache: the completion of a timed-out write with W beats still owed is not exercised by any
  test (``fault_axi_d`` times out B with the W beats accepted); the injection hooks are tested
  on a store hit's word and a fill's tag, not on a fill, scrub or AMO word.
* D-cache: a tag parity error invalidates the line with its address unknown: the event carries
  the set and way, and the reservation is cleared when it lies in AXI memory in that set (a
  reservation on another line of the set is cleared too, so its SC fails); with the cache
  disabled, uncached reads do not see dirty data still in the cache (software cleans before
  disabling).
* D-cache unit bench (``make test-dcache``) limits: bus errors and late read answers only on
  lines the bench never stores to and on device reads (a failed refill holding a store drops it,
  which the reference does not model); no late B (a refetch may read memory before the late
  write lands); forced timeouts, double-bit flips and tag parity errors only in directed cases
  on clean lines; ``cbo.inval`` and the invalidate walk only on clean lines; the write that took
  each random single-bit flip is not identified (data, flags and event kinds are checked);
  ``rd_deny`` only with no other read outstanding; no reset while an uncached or device access
  is outstanding is aimed at (resets fall at random points of the traffic).
* The store-buffer drain carries ``user = 0`` (AxPROT[0]); stores are PMP-checked before they
  enter the buffer.
* An I-cache fill buffer whose ID is quarantined after a timeout is unusable until the late
  response ends; four hung reads stop I-cache misses until the fault collector's NMI redirects
  fetch.
* I-cache unit bench (``make test-icache``): no bit is flipped in the tag or data arrays (tag
  parity is reached only through the injection port, data parity not at all), the timeout
  injection input of the instruction master is tied low, the timeout limit is 200 cycles in
  every run and the performance-event outputs are not connected. A block may be answered with
  err up to 4 x limit + 4,000 cycles after an error beat or stall covered it, so a line wrongly
  allocated from an erring fill is caught only by its data after that window.
* The I-cache chapter does not say that a line invalidate is never pulsed while another one
  runs; ``ib_icache_maint`` asserts it (``a_linv_single``) and the unit bench keeps to it.
  Whether the core can commit a second ``micinval`` write before a line invalidate delayed by
  allocation writes ends was not analysed.

Debug

* The debug cover points (``cg_dbg``) declare two bins as ignored: an exception-action trigger on
  a load and on a store in slot 1 of a pair (no test makes one); the trigger kind of a hit is
  inferred (load or store when a fired trigger has LOAD or STORE set and the instruction is one).
* Not tested at the top level: ERR 4 from a parity error of an abstract access (an
  uncorrectable DTCM word and an AXI timeout at the reset value of the limit are tested); abstract commands with the core halted in U-mode or against PMP entries
  with MPRV set; a trigger chain mixing EXEC with LOAD/STORE; writing HIT = 1; CHAIN of trigger
  3 read back; the APB timeout and accesses in core reset at clock ratios other than 100/425
  MHz. The random trigger test uses ACTION 0 only for exact load/store triggers.
* A store command completes when the store buffer has drained; an error found while it drains
  (uncorrectable read-modify-write word, failed write-allocate refill) goes to the fault
  collector only and is not ERR 4 (as the debug chapter specifies).
* Code written by memory commands into AXI memory is not seen by the I-cache until the debugger
  invalidates it (a CSR command on the I-cache control CSRs); ITCM writes are seen.
* Without DCTRL.STOPCOUNT the performance counters count the events of the command sequences
  (issue, D-cache misses); ``minstret`` never counts them.
* A timed-out APB access whose request never entered the crossing leaves nothing behind, so
  each following access also waits the full 256 debug cycles until the core clock runs again.
* The D-cache checker of the testbench queues every AXI device write, an abstract command's
  too: a program AXI device store after one would be compared with the debugger's write (no
  test makes one).
* ``make synth`` and ``make synth-hier`` were not run after CSR writes stopped refetching: the
  change adds a term from WB registers to the commit redirect's refetch decision and one from
  IS and EX registers to the issue decision; their timing is not measured.
* Abstract commands other than GPR accesses take two cycles more than before CSR writes stopped
  refetching (``dbg_abs_lat``, ftl and channel: CSR 14, TCM read 16, TCM write 17, peripheral
  read 19 cycles): the issue stage
  holds a CSR instruction behind a writing CSR instruction in debug mode too, where the command
  sequences need no hold (they read a CSR they wrote three or more instructions later);
  exempting debug mode is not done.
* Trigger compares and the second predictor read of the double-width fetch are timed only as
  part of the synthesis runs above.

TCMs, PMP, interrupts, fault collector

* AXI slave exclusive monitor: an exclusive write is decided when its first beat is taken, from
  the monitor registers; a core write (store drain, data-port write, SC) to its granule granted
  in the cycle before that decision or from the decision until the write's first beat is granted
  is not seen, so both the core's write and the exclusive write take effect and the exclusive
  write answers EXOKAY (by reasoning; not provoked by a test). The same window lets a core SC and
  a racing exclusive write both succeed. The clears of monitors are conservative otherwise (a
  write granted just before an exclusive read's beats may still fail the later exclusive write).
* AXI slave exclusive accesses are tested by ``axi_excl`` only with the core idle and one burst
  at a time (exact order): the core-store clear, exclusive writes racing core stores, DMA writes
  in flight and each other, and the exclusive write racing a core SC to one DTCM granule are not
  tested. The env's DMA checkers (``ib_dma_scoreboard``, ``ib_dma_write_monitor``) do not model
  exclusive accesses and are switched off in that test.
* ITCM double read after a fetch restart: a double read whose first block is not granted reads
  the other bank for nothing; a read-ahead word with an error that is fetched again before its
  write-back is granted is reported twice (two records of one error).
* A TCM write-back of a corrected word is cancelled by any write to its 64-bit word and dropped
  when its bank's register is full; those errors wait for the scrubber's next pass. A scrubber
  starving under a requester that takes its bank every cycle takes one bank cycle per
  starvation period (``TCM_SCRUB_STARVE`` + 1 cycles or more) from that requester, DMA
  included, while it is enabled.
* The core-local page reads of the TCM page are checked only by its unit bench; the reference
  model does not predict core-local access faults (unmapped offsets).
* Interrupt service rate: the core serves at most one take per take cost (``irq_cost``, ftl:
  47 and 51 cycles for ``irq_rand``'s vectored and direct nesting handlers, :doc:`irq`);
  requests arriving faster keep it in the handlers and the interrupted program retires nothing
  until they stop. This, not a repeated take, stopped ``irq_rand``'s nesting profiles in ftl
  before CSR writes stopped refetching: a take cost 71 and 74 cycles then (``irq_cost`` on that
  source), and the failing run took one interrupt per take cost (269 in 20,000 cycles without a
  program retirement); every take matched the model and none took a source again without a new
  edge, level or software set. At the test's rate of one event per 40 cycles the ftl program
  still spends long runs in the handlers (longest 1,814 cycles; 8,884 on another random stream
  of the same seed; channel 11,227) against the progress check's 20,000; the denser rates tried before (one per
  25 and 32 cycles) exceed the service rate and are not run.
* Interrupt latency margin is one cycle (``irq_lat``, ftl and channel: worst 19 of 20 for a
  first interrupt and, since the handler's ``csrsi mstatus`` no longer refetches, for a
  preemption too (14 before): the handler's AMO, eight instructions after its ``csrsi``, is now under way when the
  preempting request arrives and is completed first, as an AMO of the program delays a first
  interrupt (reasoned from the handler's code, not traced)). The entry path was not shortened: removing the CSR file's request
  register (one cycle on every take) puts the controller's check register and the enables in
  front of the commit decision, not done without a timing run. A device slower than the
  peripheral port's single-cycle response adds its response time. A level source can be taken
  up to two cycles after its synchronized level drops (a spurious entry, as :doc:`irq` states); more
  than 8 open trap entries overflow the running-level stack (``LEVEL.OVF``); the running level
  is not writable by software.
* Error injection: a D-cache data flip taken by a fill, a scrub write or an AMO is not tested
  (the tests make a store hit the next data write); neither are two targets armed at once.
* An expired instruction fetch delivers its instruction access fault only if the instruction
  reaches WB before the NMI; with the NMI enabled the NMI came first in every case run and the
  instruction was fetched again after MNRET (as doc/fault.rst specifies); the access fault is
  seen only with the NMI masked (``fault_axi_i``).
* The fault checker of every test measures timeout to NMI only for the peripheral port; the AXI
  masters' bound is checked by ``fault_axi_d`` and ``fault_axi_i`` only.
* Fault collector: the timeout + 16 bound to NMI holds only with no other device access
  outstanding; NMIs are masked after reset until software sets ``mnstatus.NMIE`` (Smrnmi). A
  reset of the watchdog domain alone leaves the windowed watchdog disabled until software
  writes ``WDT_CTRL`` again (refused while locked). Counters saturate at 16 bits; ``CNT_DROP``
  counts the events a full log dropped (one slot per event port: a port with a second event
  while its first waits behind the queue).
* A load to a TCM held in EX keeps the answer of its first read only when that answer has no
  ECC error: a word with a corrected or uncorrectable error is read again every other cycle of
  the hold (those reads' checks are dropped, so the read the load uses reports the error once),
  and the fetch (ITCM, same bank), the AXI slave and the scrubber lose those cycles as before the
  kept reads. A write to the kept word (any requester but the write-backs) makes the load read
  again; a word written every few cycles (DMA into the word a held load reads) keeps a share of
  the repeated reads. The TCM's stale flag watches one word, that of the data port's last
  granted read.
* The ITCM write-data path (write select, encoders) and the kept-read logic in the LSU were not
  synthesized: ``make synth-hier`` was not run after the change, so the -214.3 ps of the fetch
  redirect copy into the ITCM write data and the timing of the LSU's kept-read flags are not
  measured.
* The scrubbers' starvation bound is ``max(TCM_SCRUB_STARVE, 1) + 7`` cycles, not + 6 as the
  TCM chapter stated: a read-modify-write granted in the scrubber's last lost cycle adds its
  second cycle (chapter "TCM controller and AXI4 slave port", *Starvation counters*). Found by
  the TCM unit bench (channel, a scrub read waiting 11 cycles with limit 4) once its random
  stream changed; the bench now checks + 7. The top-level ``scrub_starve`` still checks
  limit + 6 (14); it measured 8.
* Error injection into a TCM follows the write select: when bank 0's selected write could carry
  the flip but loses its bank to a read, a carrier write granted on bank 1 in the same cycle
  does not take it (the next one does).
* Fault collector: one log slot and one input register per event port (27 ports) instead of
  per source (10): about 2,300 more flops by count of bits; the area was not measured again
  (``make synth`` not run after the change). Repeated events of one error (a word read again
  before its write-back is granted) take slots like new ones, so a burst of them can still
  overflow the log (``fault_tcm`` overflows by design).
* A starving scrubber lengthens the starvation bound of the AXI slave and the drain by up to
  three cycles per scrub starvation grant in between (at most one per grant of the AXI slave
  or the drain); the unit bench checks the bound with that extension.
* The instruction master has timeout event ports for four IDs: ``Cfg.AxiMaxReads`` above 4 is
  refused at elaboration.
* ``fault_multi``, ``dc_ecc`` cases 6 and 7, ``axi-ic_parity`` marker 6 and ``scrub_starve``
  were not run against the design before its one-port-per-detector events, set-only evictions
  and scrub starvation counter: that they would fail there (events lost, the SC succeeding, the
  scrubber waiting without bound) is argued from the old RTL, not shown by a run.
* Modules past the guideline of about 600 lines of logic (lines that are neither blank nor
  comments): ``ib_complex`` (996 after the TCM subsystem moved into ``ib_tcm_sub``, mostly
  instance wiring), ``ib_icache`` (748) and ``ib_core`` (718). On the data side (``ib_dside``
  515, ``ib_dcache`` 515, ``ib_dcache_ctrl`` 596, ``ib_dcache_held`` 268) ``ib_dcache_lookup``
  has 603; ``ib_tcm_ctrl`` has 478 after ``ib_tcm_arb`` took its arbitration.

Split-lock

* The comparator self-test forces bit 0 of each group's vector; the XOR of every other bit is
  exercised only by a real difference. In a group's forced cycle a divergence of that group on
  another bit that lasts only that cycle is not seen (a lasting one is, in the next cycle).
* Lock mode needs both complexes' RAMs to start alike: the testbench writes both TCMs by
  backdoor; in a system, every RAM word that is read before it is written (the scrubber reads
  every TCM word) must be written first in both complexes, or the two diverge.
* A core reset asserts in both complexes at once (the delay line is not reset): complex 1 loses
  its last ``LsDelay`` cycles before it; state they would change in the debug registers (which
  a core reset does not reset) can differ between the two after the reset. Not seen in
  ``reset_traffic``; not analysed further.
* ``ls_lock_i`` is loaded in the cycles of the core reset of port set 0: the clock must run
  during that reset. Until the first clock edge the mode, and so complex 1's reset and port set
  1's outputs, are unknown.
* ``ls_inject`` (``make test-ls``) ends with a note that the fault checker's NMI prediction
  disagrees after the faults (``nmi_o`` 1, the model 0): the model does not take the lockstep
  event of the fault collector's lockstep port; the test checks the NMI request of each detected
  fault itself and passes.
* The fault-injection targets are a list of 16 flop groups and two TCM word ranges
  (``ib_ls_inject``), not every flop of the complex.
* ``ib_top_ls`` is past the guideline of about 600 lines of logic (mostly the port sets and the
  instance wiring of the two complexes).

Instruction trace

* The packetizer decides the packet of a cycle by walking up to seven items of the head entry
  in one cycle (a chain of map, privilege and sync-count updates); its timing at 425 MHz has not
  been synthesized or estimated.
* The read port's holding register is valid two cycles after ``TRRADDR`` changes or the word
  under it is written; the trace chapter relies on the spacing of accesses through both ports
  (APB crossing, device bridge) and no assertion checks that spacing.
* The encoder's input FIFO holds entries of about 230 bits (8 in ftl: about 1,800 flops), sized
  for the worst cycle (two records with PC and next PC, a trap, events), not for the common one.
* ``TRSTATUS.BUSY`` stays set while tracing is enabled and the core retires instructions; a
  program that polls it after a FLUSH without clearing ``EN`` may wait without end.
