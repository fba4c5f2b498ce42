Test plan
=========

Every feature of the requirements with the tests that check it and their cover points. Tests
named ``prog:<name>`` run the program ``dv/tests/cases/<name>`` under the reference-model
scoreboard; the prefix ``axi-`` runs a test with its program built for the AXI-memory layout
(code fetched through the I-cache); the other tests are classes in ``dv/tests`` (see
:doc:`verification`). All
top-level tests run in both configurations unless noted; ``make test-top`` runs them. Status:
**run** (the test exists and runs in ``make test-top``; see :doc:`known_issues` for those that
fail), **not built** (the RTL of the feature is not built yet; the test is planned), **planned**
(the RTL exists, the test is not written yet).

Cover points are the covergroups of ``ib_coverage`` (``cg_pair``, ``cg_hazard``, ``cg_fwd``,
``cg_branch``, ``cg_trap``, ``cg_rvc``, ``cg_sys``, ``cg_lsu_dc``, ``cg_ifetch``, ``cg_smepmp``,
``cg_smepmp_nomatch``), ``cg_dbg`` of ``ib_dbg_cov``, ``cg_trace`` of ``ib_trace_cov`` and the
``cg_fp_*`` groups of ``ib_fp_cov`` (ftl) (their bins are listed under Cover points
below), the
protocol checkers of ``ib_top_bind`` and the checks of the scoreboards.

Use cases and targets
---------------------

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Feature (requirement)
     - Tests
     - Checks and cover points
     - Status
   * - FTL kernel IPC >= 1.25 (ftl)
     - ``ftl_ipc`` (program ``ftl_kernel``: LBA hash, mapping-table walk in DTCM, CRC-32 with
       Zbb and Zbkb, gcc -O2, code in ITCM)
     - minstret / mcycle over the kernel; CRCs checked against a bitwise reference; model
       scoreboard
     - run
   * - Predicted-taken branch <= 1 bubble
     - ``branch_perf`` (program ``branch_bench``)
     - loop against unrolled cycles, two run lengths
     - run
   * - Mispredict <= 4 cycles
     - ``branch_perf``
     - random against alternating directions, each run with 256 of its 512 bits set, so every
       instruction executes equally often and only the predictor's outcome differs; mispredicts
       from mhpmcounter3; validity (random run 25..75% mispredicted, alternating run at most
       1/8); from the retirement trace: run cycles equal to the mcycle differences, mispredicts
       counted independently (successor retiring four or more cycles after the branch) equal to
       the counter's, same retired instructions and taken counts; breakdown per branch,
       direction, slot and successor offset. Run-difference target checked in ftl, printed in
       channel. Per mispredict from the trace (successor's retirement after the branch's, less
       the redirect cycle): worst and mean at most 4, checked in both configurations (each
       mispredict is measured on its own, so channel's unlearned reference run does not matter)
     - run
   * - DMA into DTCM >= 0.9 beats/cycle (64-bit, core idle, >= 4096 beats)
     - ``dma_tput``
     - W beats / cycles between first and last beat; written words read back by backdoor
       (testbench SECDED decode, no error) and through the slave port
     - run
   * - No core DTCM access waits more than 4 cycles under continuous DMA
     - ``dma_wait``
     - wait of every core DTCM request (``ib_dtcm_wait_monitor``), maximum over a random
       load/store program
     - run
   * - DMA into DTCM while loads wait in EX (a held load reads its word once)
     - ``dma_hold`` (program ``dma_hold``: DTCM loads paired with divides and behind device
       loads; 4096 full-strobe beats into the DTCM's third quarter)
     - W beats / cycles checked against 0.9 (the requirement's core-idle figure, 64-bit bus);
       core DTCM grants during the stream printed; program data checked; written words read back
       through the slave port
     - run
   * - Interrupt reaches its handler within 20 cycles; preemption by a higher priority
     - ``irq_rand`` (random sources, levels, modes and priorities; nesting handler with MIE
       re-enabled, reading VECTOR and HIGHEST with MIE clear; divides, device accesses, AMOs
       and WFI in the program)
     - ``ib_irq_checker``: every source that could be taken at once when its pin was sampled
       high (E0) must be taken within 20 cycles; latency from E0 to the cycle the handler's first
       instruction is on the retirement port, worst case printed for a first interrupt and for a
       preemption
     - run (both configurations); ``ib_irq_checker`` also fails on a source taken again
       without a new edge, level or software set since its previous take, and on the
       interrupted program retiring nothing outside the handlers for 20,000 cycles
   * - Interrupt latency and preemption, directed: edge pulses of 1-3 cycles and level sources,
       a priority-7 source preempting a priority-1 handler, NMIs; program with divides, device
       accesses, AMOs, fence drains, CSR writes, FENCE.I and WFI (gated clock)
     - ``irq_lat``
     - latency from the edge that samples the pin to the edge at which the vector's instruction
       is on the retirement port, each take checked against 20 cycles; worst case printed per
       pipeline state (probe ``core_wait``), each state must occur; preemption must be taken
       inside the first handler; NMIs must hit a device access and an AMO
     - run
   * - Interrupt within 20 cycles behind D-cache sequences (requirement 3): an AMO on AXI
       memory whose line is not in the D-cache, CBO.FLUSH of a dirty line, FENCE.I with 2 and
       with 16 dirty lines
     - ``irq_dc_lat`` (program ``irq_dc``; level source 1, direct mode, handler in ITCM starting
       with ``csrr`` of ``mcycle``; AXI memory answering 20 cycles after the address, B 10
       cycles after the last W; the source raised 0 to 23 cycles after a marker store before
       the operation, 24 takes per operation)
     - latency counted as ``irq_lat`` counts it (edge that samples the pin to the edge at which
       the handler's first instruction is on the retirement port, 14 nominal), worst case per
       operation printed and checked against 20 cycles (requirement 3); every take measured;
       model scoreboard
     - run
   * - Interrupt within 20 cycles behind exclusive accesses on non-cacheable AXI memory
       (requirement 3): an AMO and an LR/SC increment on a memory attribute region
     - ``irq_dc_xlat`` (program ``irq_dc_x``; interrupt, handler, marker and AXI memory as
       ``irq_dc_lat``, the memory with an exclusive monitor per ID)
     - worst latency per operation printed and checked against 20 cycles; every take measured;
       both words checked by the program (initial word + 24); model scoreboard
     - run (fails, ``TB_KNOWN_FAIL``: :doc:`known_issues`)
   * - FENCE.I behind dirty D-cache lines completes under an interrupt load (the interrupted
       operation keeps its work: the walk goes on during the handlers)
     - ``irq_dc_load`` (program ``irq_dc_load``; 16 dirty lines, six times; the level source 1
       raised again 20 cycles after each handler's return from the marker before the FENCE.I
       to the one after it; AXI memory as ``irq_dc_lat``)
     - each FENCE.I completes within 10,000 cycles with at least 2 takes during it; its 16
       lines in the AXI memory model at its completion; every take within 20 cycles; model
       scoreboard; exit code
     - run
   * - FENCE.I forward progress under interrupts: dirty lines written back, the FENCE.I
       completes while an interrupt arrives 20 cycles after each handler's return
     - ``irq_fencei`` (program ``irq_fencei``: rounds of 2, 16 and 16 dirty lines, each with a
       start store, FENCE.I and a done store)
     - the done store within 60,000 cycles and 1,000 takes of the start store (the test's
       cycle watchdog); at the done store the AXI memory holds every stored word (the
       program's values and the reference model's memory); model scoreboard
     - run
   * - FENCE.I forward progress under handlers that store to cacheable memory (a line dirty at
       every take): the walk of the dirty lines only, the FENCE.I completing once the walk of
       the lines dirty at its last execution ends before the next interrupt
     - ``irq_dc_fencei`` (program ``irq_dc_fencei``: six rounds of a store to each of 16 lines,
       FENCE.I, a marker store; round 1 without interrupts, then the level source 1 raised
       again 1,500, 1,000, 600, 300 and 150 cycles after each handler's last store; AXI memory
       as ``irq_dc_lat``)
     - each round's marker within the bound of the D-cache and interrupt chapters' rule (in the
       test's header); every take within 20 cycles; at each FENCE.I the AXI memory and the
       model hold the round's words and the handlers' count; model scoreboard; exit code
     - run
   * - AMO forward progress under handlers that would undo its read: interrupted while it waits
       for its line's refill (handler misses into its set) or for its exclusive read on
       non-cacheable memory (handler's uncached load and store of other words)
     - ``irq_amo_evict``, ``irq_amo_nc`` (programs of the same names: 16 AMOs; the source
       raised two cycles after each AR of the AMO's own read; AXI memory as ``irq_dc_lat``,
       with an exclusive monitor per ID for ``irq_amo_nc``)
     - each AMO completes within 20,000 cycles with one or two takes; every take within 20
       cycles; the AMO word checked by the program; model scoreboard
     - run
   * - Priority order, ties, nesting to the deepest level, ECALL in the deepest handler, WFI with
       MIE clear and set, timer, direct mode
     - ``prog:irq_nest``
     - self-checking program (expected order and running level from the interrupt chapter)
     - run
   * - Single-bit TCM or D-cache error corrected in line and scrubbed
     - ``ecc`` (program ``ecc``: load, AMO, byte store, fetch; AXI read and partial write; one
       flipped bit planted by backdoor), ``scrub``; TCM unit bench (write-back modelled)
     - results checked by the model; stored word clean afterwards; corrected event per word
     - run (TCM; D-cache: ``dc_ecc``)
   * - Double-bit error: precise load access fault; SLVERR on the slave port
     - ``ecc`` (load, LR, AMO, fetch, AXI read, AXI and store-buffer merges)
     - faults accepted by the model only at the planted words, mtval checked by the program;
       RRESP/BRESP SLVERR; merged words unchanged; uncorrected, fatal and latent events
     - run
   * - AXI response missing past its timeout: error, NMI within timeout + 16 cycles
     - ``fault_axi_d`` (data master: load refill, store refill, uncached load, device store B,
       write-back B, each answered 1500 cycles late), ``fault_axi_i`` (instruction master: fill
       one cycle after the expiry and 1500 cycles late), ``axi-ic_timeout``; ``fault_periph``
       (peripheral port); forced timeouts: ``fault_inject``
     - ``ib_fault_axi_tmo`` (per-ID timeout model of the master's pins, from the
       specification): every expiry, no start on an outstanding or quarantined ID, late
       responses ended; the master's events at the collector equal the expiries (kind, class
       per the D-cache and I-cache chapters, line); precise faults and imprecise cases by the
       programs and the scoreboard; one NMI per expiry, trap entry at most the limit + 16
       cycles after the transaction's last progress (worst: timeout + 5 on both masters, ftl)
     - run
   * - Every fault logged with address, syndrome and source
     - ``fault_log`` (program ``fault_log``: twelve single-bit and one double-bit DTCM error
       planted by backdoor, queue overflow, drops, records read and popped, action NMI and
       FAULT, lock), ``fault_periph``; ``ib_fault_checker`` in every test
     - ``ib_fault_checker`` (model of the log, counters, causes and actions written from the
       fault-collector chapter, fed with the events at the collector's event port): every page
       read (records, counters, STATUS, causes) and error answer; ``nmi_o``, ``fault_o``,
       ``safe_state_o``, ``reset_req_o`` each cycle; peripheral timeout events against the bus
       monitor's timeouts; timeout to NMI against the limit + 16 cycles
     - run
   * - Synthesized netlist: reset from the unknown start; one program (channel)
     - ``make netlist-xcheck`` (2,000 cycles after reset, fetch disabled; ``+NO_RESET`` as its
       own test), ``make netlist-test`` (program ``isa_alu`` loaded through the AXI slave
       port); Icarus on the netlist of ``make synth IB_CFG=channel``, not in ``make test-top``
     - every control output and RAM macro control known each cycle; the program's own
       self-check (``tohost`` = 1); no request on the ports the bench does not serve
     - run (``netlist-test`` fails, see :doc:`known_issues`)

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Feature
     - Tests
     - Checks and cover points
     - Status
   * - AXI4 slave into both TCMs: INCR, WRAP, FIXED, narrow, strobes, IDs, several outstanding,
       DECERR outside the TCMs
     - ``reset_traffic``, ``dma_tput``, ``dma_wait``, ``axi_load``
     - ``ib_axi_sva`` on ``s_axi``; ``ib_dma_scoreboard`` (responses, read data against the
       model, writes into the model)
     - run
   * - Programs loaded through the slave port, then executed
     - ``axi_load`` (program ``c_mix``)
     - the program runs under the scoreboard from what the bursts wrote
     - run
   * - Peripheral port: single-cycle request, late responses, errors as precise access faults
     - ``prog:periph`` (random latencies, error window)
     - ``ib_periph_sva``; device read data from the monitor; bus access against the record;
       error response against the trap
     - run
   * - Peripheral-port response timeout (``Cfg.PeriphTimeoutReset``, 256 cycles): precise load
       or store access fault, late response dropped, accesses before it answer an error without
       a bus cycle, the port works after it; a response in the cycle the counter expires is a
       normal response
     - ``periph_timeout`` (program ``periph_timeout``; per-access latencies 600, 256 and 257)
     - model with ``ib_ref_set_fault_injection`` only for an access the monitor saw time out or
       made while the port was quarantined; ``ib_periph_sva`` (late response legal, no request
       before it); two timeouts and two dropped responses on the monitor; expiry-cycle responses
       without error; fault causes and addresses; fault retired within 16 cycles of the expiry
     - run; the NMI of the timeout: ``fault_periph`` (timeout + 4 cycles)
   * - AXI4 instruction master: WRAP fills and single transfers, four outstanding reads with
       their own IDs, responses reordered by ID, SLVERR, DECERR, per-ID timeout with quarantine
     - every ``axi-*`` test; ``axi-ic_err``, ``axi-ic_timeout``
     - ``ib_axi_sva`` and ``ib_ifetch_monitor`` on ``m_axi_i``
     - run
   * - AXI4 data master: bursts, four outstanding reads, SLVERR, DECERR
     - agents self-test (``ib_agent_tb``); top-level tests with the D-cache
     - ``ib_axi_sva`` on ``m_axi_d``; ``ib_dc_checker`` on every request
     - run (``dc_*`` tests, ``rand``, agents self-test)
   * - APB4 debug port
     - ``idle`` (unmapped offsets answer PSLVERR); ``dbg_regs`` (register map, PSLVERR cases,
       accesses during a core reset, halt-on-reset); ``dbg_halt`` (halt and resume under a
       program with the scoreboard); ``dbg_step`` (single step: traps, compressed code,
       interrupts with STEPIE at random);
       ``dbg_ebreak`` (EBREAK into debug mode); ``dbg_abs_lat`` (abstract commands at halts
       of a program with the scoreboard: GPR, CSR, dpc, DTCM and peripheral-port round trips,
       POSTINC, every error code, sticky ERR, a resume waiting for a command; latency of each
       command kind); ``dbg_absdone`` (an abstract word write with the D-cache disabled and
       B 300 cycles after the last W, and one to a line not in the D-cache with R 300 cycles
       after AR: BUSY falls, and reads 0, only after the store's B and after the refill's last
       R beat, watched on the data master; the words in memory and read back; also in lock
       mode, ``TB_LS_TESTS``); in the cluster bench ``cl_dbgabs`` (abstract writes to a line
       Modified in the other core, to a missing line, uncached) and ``cl_dbgabs_mod`` (GPR,
       CSR, memory write and read commands with a halt-flushed load miss still refilling, the
       delay swept; each within its bound, the write performed before BUSY reads 0);
       ``dbg_regacc`` (every GPR, x0, CSRs with their effect on the program, missing and
       read-only CSRs, dpc, mcycle and minstret with STOPCOUNT 0 and 1, ERR 1, 5, sticky ERR);
       ``dbg_memacc`` (8, 16, 32 bits with POSTINC to ITCM, DTCM, a dirty D-cache line, AXI
       memory uncached, the AXI device region, the peripheral port, the core-local page;
       ERR 3 misaligned, unmapped and PMP-denied (a locked entry), ERR 4 SLVERR, DECERR, a
       peripheral error, a DTCM word with an uncorrectable ECC error (two bits flipped by
       backdoor) and an AXI device read answered only after the fault collector's AXI timeout
       (its reset value; the memory model's drop rule answers late), ERR 2,
       ERR 5, a resume while busy; a program AXI device store after the debugger's AXI device
       write, compared with its own bus write); ``dbg_trigger`` (see Units; at a halt in U-mode
       CSR and memory commands with M-mode privilege on a word a PMP entry denies to U-mode,
       also with ``mnstatus.NMIE`` and ``mstatus.MPRV`` set); ``dbg_rand``,
       ``dbg_rand_c200``, ``dbg_rand_dfast``, ``dbg_rand_trig`` (random halts, resumes and
       steps under random programs, NMIs held off while halted and while stepping, abstract
       register and data-window reads; core at 200 MHz, debug clock at 500 MHz; random
       triggers); ``dbg_run`` (STOPCOUNT, resume at a changed DPC,
       halt in the WFI wait, EBREAK in U-mode with and without EBREAKU); ``dbg_timeout``
       (the core clock stopped: APB timeout, quick PSLVERR until the late answer, accesses
       during core resets of random length; also at the clock ratios of ``dbg_rand_c200`` and
       ``dbg_rand_dfast``: ``dbg_timeout_c200``, ``dbg_timeout_dfast``)
     - ``ib_apb_sva``; assertions of ``ib_dbg_apb``, ``ib_dbg_regs``, ``ib_dbg_core``,
       ``ib_dbg_abs_regs``, ``ib_dbg_abs``; reference model with its debug hooks
       (:doc:`refmodel`, Debug mode): every record after the debugger's writes, every
       abstract read and ERR, every trigger hit
     - run (both configurations)
   * - Interrupt and NMI inputs
     - ``rand_sys`` (NMI at random cycles, densely during AMOs, and in the cycle of a
       peripheral request), ``irq_rand``
     - ``ib_sig_sva`` (no X); model scoreboard at every NMI entry and MNRET; no peripheral
       access without a retired instruction (an access performed twice is caught);
       ``ib_irq_checker``
     - run (NMI)
   * - Fault, safe-state and reset-request outputs
     - ``idle`` (low while no fault); fault tests
     - ``ib_sig_sva``
     - run (idle, ``fault_rwdt``, ``fault_wdt``, ``fault_tcm``)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Feature
     - Tests
     - Checks and cover points
     - Status
   * - Fetch: 64-bit fetch from ITCM, realignment buffer (32-bit instructions across fetch
       blocks, targets on any halfword), instruction queue flushed on redirect
     - ``prog:rvc``, ``rand`` (compressed mixes), all programs
     - ``cg_rvc``; model scoreboard
     - run
   * - Branch prediction: gshare, BTB, return stack, repair of history and return stack on
       mispredict and on a commit redirect
     - ``prog:calls`` (recursion deeper than the return stack, calls on mispredicted paths),
       ``prog:trap_ras`` (three returns popped on the wrong path behind an ECALL, predicted
       after MRET: fewer than one mispredict per iteration; 109 in 32 iterations without the
       restore, 13 with it, ftl), ``branch_perf`` (call loop: a random branch right before each
       return, whose wrong path returns and calls again over the top entry before it resolves;
       mispredicted returns at most 1/8 of the mispredicted branches, checked in both
       configurations; ftl: 0 of 1024 returns behind 256 mispredicted branches, channel: 30
       behind 347), ``rand``
     - ``cg_branch`` (direction, target direction, redirect, slot)
     - run
   * - Prediction state from power-up: no prediction from a return-stack entry or other state
       not written since reset; no instruction read outside the program
     - ``ras_reset``, ``ras_reset_s2``, ``ras_reset_s3``, ``ras_reset_s4`` (program
       ``ras_calls``, code in the ITCM: returns with the return stack empty, recursion deeper
       than it, a mispredicted branch before a return, returns in the handler of interrupts
       pulsed at random; random power-up state, four seeds)
     - ``ib_ifetch_region_monitor``: every AXI instruction-master read in a line of the image
       or the next line (so none for an ITCM image); exit code, at least 20 interrupts taken;
       model scoreboard. Lock mode: the lockstep row below
     - run (ftl, channel)
   * - Decode: RV32IMAC, Zba, Zbb, Zbs, Zbkb, Zicond, Zicsr, Zifencei, Zicbom; illegal
       encodings
     - ``prog:isa_alu``, ``prog:rvc``, ``prog:traps``, ``rand``
     - model scoreboard; ``cg_trap`` illegal
     - run
   * - Pairing rules: one memory operation, one multiply/divide, one control transfer, no
       divide behind a control transfer, serializing instructions alone, intra-pair RAW
     - ``rand`` (pairing patterns, pairs lined up behind a CSR read or a long divide),
       ``pipe_perf``, all programs
     - scoreboard pairing check on every pair retired together; ``cg_pair`` (illegal bins for
       branch or jump + divide)
     - run
   * - Dual issue
     - ``pipe_perf`` (independent ALU pairs 0.5 cycles per instruction), all programs
     - ``cg_pair``; dual-issue cycle count
     - run
   * - Forwarding from EX, ME and WB of both pipes; load-use and multiply latencies
     - ``pipe_perf`` (dependent chains), ``rand``
     - ``cg_fwd``, ``cg_hazard``; cycles per dependent instruction
     - run
   * - Execute: two ALU pipes, multiplier, early-out divider (division by zero, overflow)
     - ``prog:isa_alu``, ``pipe_perf`` (early out: small against large quotients),
       ``rand``
     - model scoreboard
     - run
   * - Load-store: alignment traps, region decode and access faults, sign extension, store
       buffer with forwarding and partial-overlap stall, ITCM data access
     - ``prog:memops``, ``prog:traps``, ``rand``
     - model scoreboard; ``cg_trap``
     - run
   * - Loads and stores whose base is in a TCM and whose address leaves it (region decode:
       the read on the base's port is not used); an uncorrectable error in the row such a read
       would address is not an error event
     - ``tcm_edge`` (program ``tcm_edge``: LW, LH, LHU, LB, LBU, SW, SH, SB from ITCM base + 8
       with -16, ITCM end - 8 with +16, DTCM end - 8 with +16, DTCM base + 8 with -16, ITCM
       base + 4 with -8, DTCM end - 4 with +4; C.LW and C.SW across the window ends; LR.W,
       SC.W, AMOADD.W at the last DTCM word and at the DTCM end; window sizes of the
       configuration); double-bit errors planted by backdoor in rows 0 and the last row of
       both TCMs
     - every trap against the reference model; no assertion (``a_addr_in_tcm``); no error
       event at the fault collector's input, and STATUS and the event counters read 0 by the
       program; the planted words still uncorrectable at the end
     - run
   * - Loads and stores whose base register and address lie in different regions, both offset
       signs: into the DTCM from unmapped bases below and above it, into the ITCM from an
       unmapped base above it and from the top of AXI memory (wrapping to 0), into AXI memory
       from an ITCM base and from an AXI-device base, into a core-local register from an
       unmapped base; access faults from a core-local base and a DTCM base into unmapped space,
       misaligned accesses into the DTCM from an unmapped base (LSU chapter, region decode)
     - ``prog:region_cross`` (program ``region_cross``, window sizes of the configuration; not
       compared with Spike)
     - model scoreboard; the program's checks of every loaded value against a load with a base
       in the address's region or the stored value, of each trap's mcause and mtval and of the
       trap count
     - run
   * - Core-local register block: access faults of U-mode accesses, addresses not word
       aligned, pages without a unit, offsets past the timer page's and the interrupt
       controller's tables
     - ``prog:local_faults`` (both configurations; the interrupt controller's second bitmap
       word is a fault in channel only)
     - the program's mcause and mtval checks; model scoreboard (the reference model predicts
       these faults; the offsets of the fault-collector, TCM and trace pages are not predicted)
     - run
   * - LR/SC, AMOs on DTCM, AMO outside DTCM faults, FENCE, FENCE.I
     - ``prog:atomics``, ``prog:impl_faults``, ``rand_sys`` (random AMOs, LR/SC, misaligned and
       out-of-DTCM AMOs)
     - model scoreboard
     - run
   * - DMA write into a reserved granule between LR and SC (requirements' corner case)
     - ``lr_sc_dma`` (program ``lr_sc_dma``; DMA write on the LR's retirement, SC after its B
       response)
     - DMA writes applied to the model when they reach the TCM (``ib_dma_write_monitor``); SC
       fails after a write to another word of the granule and to the reserved word, succeeds
       after a write to the next granule; model, retirement port and program agree
     - run
   * - DMA write into a reserved granule at every cycle around the SC (LSU chapter, LR and SC:
       a write granted before the SC's write fails it, one granted in its cycle or later does
       not)
     - ``lr_sc_dma_sweep`` (program ``lr_sc_dma_sweep``; 128 LR/SC pairs; the DMA master without
       gaps writes 0 to 31 cycles after each LR's retirement into the reserved word, another
       word of the granule in the other bank, another word in the same bank, or the next
       granule)
     - the test applies the DMA writes to the model in the chapter's order (a write reported
       after the SC's grant after the SC); expected result from the observed report, grant and
       retirement cycles; the test's own cover check: every offset of the write's report from
       the SC's check or grant cycle from -6 to +6 per target (+1 and +2 only for the other
       bank: the SC's deferred write takes its bank for two cycles)
     - run
   * - SC.W and AMOs on the DTCM performed once under interrupts and DMA (LR and SC; AMO;
       irq chapter, latency budget)
     - ``atomic_irq:lrsc_irq`` (LR/ADDI/SC/BNEZ increments), ``atomic_irq:amo_irq``
       (``amoadd.w`` and ``amomaxu.w``); 3,000 increments (2,000 in channel) with 0 to 3 loads
       of the same DTCM bank before and 0 or 1 between; level source 1 raised again 1 to 40
       cycles after each handler's store (handler ``sw x0`` to a peripheral register,
       ``mret``); back-to-back 8-beat DMA bursts into a 2 KiB window, half of the beats with
       one byte strobe; TCM_STARVE = 1
     - the counter (and the ``amomaxu.w`` word) equal the program's N; no assertion; model
       scoreboard; at least 100 takes and 100 bursts; the window read back through the slave
       port against the model (DMA scoreboard)
     - run
   * - AXI slave exclusive accesses into DTCM and ITCM: monitor per ID group, 32-byte granule,
       rules of the AXI4 specification ("Exclusive accesses")
     - ``axi_excl`` (core idle, one burst at a time; all 16 IDs, legal and rule-breaking
       exclusive reads and writes, normal writes and reads)
     - reference monitor and shadow memory in the test; cover counts (checked, more than 5
       each): EXOKAY writes (more than 20), OKAY after a clear by a normal write, by an
       exclusive write, by monitor replacement; violating reads and writes. Racing traffic:
       the next two rows
     - run
   * - AXI slave exclusive pairs from several IDs into DTCM and ITCM racing core stores, normal
       slave writes and each other; every answer checked against a reference monitor
     - ``axi_excl_race`` (program ``excl_race``: word, halfword and byte stores into a 128-byte
       window of each TCM; five pair lanes with IDs 1, 5, 13 and 2, 6 (two monitor groups in
       both configurations), one in ten breaking a rule, one in eight written to the next
       granule, one in sixteen written twice; a lane of exclusive writes without a read; a
       normal write and a normal read lane)
     - ``ib_excl_ref_monitor`` (written from the AXI4 rules and the TCM chapter; cycle stamps of
       the slave's handshakes, of its TCM write notifications and of the core's TCM write
       grants, ``ib_tcm_wr_if``): RRESP of every beat; OKAY required after a rule break, without
       the ID's read of that region, after a core write or another burst's beat in the region
       or another ID's exclusive read of the group between the read and the write; EXOKAY
       required when nothing touched the region or the group from the read's AR to the B;
       atomicity of every EXOKAY (no core write granted and no other beat in the region from the
       read's last beat to the write's first beat). Cover counts checked: more than 50 EXOKAY,
       more than 10 EXOKAY required, more than 3 each of OKAY required by a core write, a slave
       write, a monitor taken, a rule break, a write without its read, rule-breaking reads, races
       allowed either way
     - run (fails on the slave's exclusive-write race: known issues)
   * - Corner case: an exclusive write of the AXI slave racing a core SC to the same DTCM
       granule
     - ``axi_excl_sc`` (program ``excl_sc``: 200 LR/SC increments of word 0 of a granule, 0 to
       7 loop turns between LR and SC, plain stores to word 7; slave lanes incrementing word 0
       (ID 1), the word at byte 8 (ID 2) and the bus-wide word at byte 16 (ID 3) by exclusive
       pairs retried until EXOKAY)
     - ``ib_excl_ref_monitor`` on every answer; model scoreboard with the slave's writes applied
       when they reach the TCM (``ib_dma_write_monitor``, exclusive-aware: a failed exclusive
       write writes nothing), so each SC is predicted from the reservation; final counters read
       through the slave: word 0 = 200 + ID 1's EXOKAY writes, the others = their lanes' EXOKAY
       writes; more than 10 increments per lane, more than 2 failed slave writes on word 0,
       more than 2 SC failures, more than 2 OKAY required by a core write
     - run (fails on the slave's exclusive-write race: known issues)
   * - AXI exclusive accesses of the data master on non-cacheable AXI memory (D-cache disabled,
       and in a memory attribute region with the D-cache enabled): LR/SC and AMO counters with
       another master writing the same words and random exclusive failures; memory attribute
       regions (uncached loads and stores, no line fill, uncached fetch of one block at a time,
       the region-change software sequence)
     - ``axi_excl_mem`` (program ``excl_mem``: 40 LR/SC and 40 AMO increments per phase; the
       data master's memory model with a monitor per ID (``ib_axi_mem``), one exclusive write in
       ten failed at random, ``ib_axi_peer_ref`` incrementing a counter on one exclusive read
       in four)
     - model scoreboard (atomics on non-cacheable AXI memory; SC result from the bus; the other
       master's writes applied to the model); ``ib_dc_checker``: exclusive accesses on ID 3,
       one aligned word, INCR, AxCACHE 0011, every exclusive write after the EXOKAY exclusive
       read of its address (AXI4 pairing rule); counters = initial word + 40 + the other
       master's increments; no refill of a region line; instruction-master reads of the fetch
       region one 64-bit block each; data-region loads and stores uncached single transfers;
       random failures, other-master writes and SC failures in both phases happened
     - run (fails without the data master's exclusive accesses: known issues)
   * - Memory attribute regions with both caches enabled: the region-change sequence (a dirty
       line written back by it and read uncached), uncached word, halfword and byte loads and
       stores, a load of an initial word, an uncached fetch of code copied into a region, the
       regions disabled again (cacheable, line fill)
     - ``pma`` (program ``pma``)
     - model scoreboard and ``ib_dc_checker``; between the program's SYNC(1) and SYNC(2): no
       refill (ID 0, 1) of a region line, every data-region transfer a single uncached one
       (ID 3 read, ID 5 write), at least the program's 13 loads and 10 stores, every
       instruction-master read of the fetch region one 64-bit block; the program's checks
     - run (fails without the memory attribute regions: known issues)
   * - Exclusive retry limit (EXCL_RETRY), EXCL_FAILS, access faults and error events of the
       exclusive accesses: SLVERR, DECERR, an exclusive read answered OKAY (no monitor)
     - ``axi_excl_err`` (program ``excl_err``: every exclusive write failed with LIMIT 3 and 0;
       error rules on an exclusive read, an exclusive write, an AMO's read and an AMO's write;
       a word without a monitor)
     - exclusive attempts on the bus per phase (4, then 1); the program's mcause, mtval and
       EXCL_FAILS deltas (4 + 1, then 1); the model accepts each fault only where the bus
       answered it (``ib_dc_checker``); error events of the data master at every faulting word,
       syndrome 0x01 twice (retry limit) and 0x02 twice (no monitor), none at the other words;
       the AMO's word unchanged
     - run (fails without the data master's exclusive accesses: known issues)
   * - CSRs, M and U mode, counters, mcountinhibit, mcounteren, mtvec direct and vectored
     - ``prog:csr_priv``, ``prog:traps``, ``rand`` (CSR segments)
     - model scoreboard
     - run
   * - CSR writes without a refetch, back to back: write then read of mscratch, mepc, mcause,
       mtval, mnscratch, mnepc, mncause, mcounteren, mcountinhibit, mhpmevent3, mip, mstatus,
       minstret/minstreth (carry), mcycle; mepc then MRET; mtvec then ECALL (direct and
       vectored); MIE and MSIE set with a software interrupt pending (taken before the next
       instruction)
     - ``prog:csr_b2b`` (both configurations; not compared with Spike: Smrnmi CSRs)
     - model scoreboard (every retirement, the interrupt entries with their mepc); the
       program's own checks of the values the CSR chapter gives; the assertions of ``ib_issue``
       and ``ib_csr`` (no CSR read in ME behind a writing CSR instruction in WB)
     - run
   * - Take cost of the nesting interrupt handlers of ``irq_rand``
     - ``irq_cost`` (both configurations; the handlers without ``irq_rand``'s HIGHEST read)
     - ``ib_irq_checker`` take cost over isolated takes (minimum, median, mean, maximum),
       printed; at least 30 per handler; every take checked as in ``irq_rand``
     - run
   * - Precise synchronous exceptions from either slot, including an instruction access fault
       in slot 1 (32-bit instruction whose second half lies past the ITCM end)
     - ``prog:traps``, ``rand`` (fetch-fault stub at the ITCM end)
     - ``cg_trap`` (cause and slot)
     - run
   * - PMP (TOR, NA4, NAPOT, lock, U-mode default deny)
     - ``prog:pmp`` (match types, modes, NAPOT 8 B to 4 GiB, TOR with entry 0, boundaries of
       data and of fetches across granules and blocks, AMO/LR/SC, locks), ``prog:pmp_mprv``,
       ``rand_pmp`` (random entries: entry 0 over the code as TOR from 0 or NAPOT, the others
       OFF, TOR, NA4 or NAPOT from 8 bytes to 2 KiB, 4 GiB or all addresses over the data window,
       some locked; random permissions including W without R; M/U switches, MPRV with MPP = U,
       PMP rewrites); model unit tests (``make test-model``)
     - reference model with PMP (``dv/model/ib_ref_pmp.cpp``) predicting every access fault;
       cause, mtval and trap counts in the programs
     - run
   * - Smepmp: ``mseccfg`` (MML, MMWP, RLB; sticky bits; RLB frozen at 0 with an entry
       locked), every L/R/W/X encoding under MML in M and U mode for fetch, load and store,
       MML fetch without a match, MMWP without a match, locked entries rewritten under RLB,
       executable M-mode and locked shared-code rules refused under MML; fetch through the
       I-cache (``axi-`` layout)
     - ``prog:smepmp`` (the truth table of the Smepmp specification as a table in the program,
       entries 0 and 1 set to each encoding), ``prog:smepmp_mmwp`` (MMWP and RLB without
       MML), ``axi-prog:smepmp``, ``rand_pmp`` programs 4 to 7 (MML with RLB kept, MML + MMWP,
       MML with RLB cleared, MMWP alone; random ``mseccfg`` writes); Spike with its Smepmp ISA
       option on ``smepmp``, ``smepmp_mmwp`` and ``axi-smepmp`` (``make test-top-spike``)
     - reference model (``dv/model/ib_ref_pmp.cpp``: the truth table, ``ib_ref_csr.cpp``:
       ``mseccfg`` and the write rules) predicting every fault and CSR value; the programs'
       own checks against the specification's table; Spike's commit trace
     - run
   * - Smepmp in the reference model: the MML truth table (16 encodings, M and U mode, load,
       store and fetch), MML and MMWP without a match, MML and MMWP sticky, RLB set, cleared
       and refused with a locked entry (also a locked entry with A = OFF), locked entries
       rewritten under RLB, the ``pmpcfg`` writes ignored under MML without RLB, R = 0 / W = 1
       kept under MML only
     - model unit vectors ``dv/model/tests/test_smepmp.cpp`` (``make test-model``, group
       ``smepmp``: 76 vectors)
     - expected values typed from the Smepmp specification's truth table and rules
     - run
   * - Memory attributes and exclusive semantics in the reference model: atomics on AXI memory
       with the D-cache disabled, SC result from the bus, another master's write keeps the
       reservation (a DTCM write clears it), the memory-attribute page's map (ftl, channel),
       the region match rules
     - model unit vectors ``dv/model/tests/test_excl.cpp`` (``make test-model``, group
       ``excl``: 16 vectors)
     - expected values from the registers chapter and the architecture
     - run
   * - I-cache: programs from AXI memory (hits with the ITCM's timing, critical-word-first
       WRAP fills streaming to fetch, next-line prefetch, fills under hits, up to four reads
       with reordered responses), memory model at random latency with reordering and beat gaps
     - ``axi-prog:c_mix``, ``axi-prog:ftl_kernel`` (``ftl-axi`` / ``channel-axi`` layouts),
       ``axi-ftl_ipc``, ``axi-branch_perf``, every ``axi-ic_*`` test
     - model scoreboard on every instruction; ``ib_ifetch_monitor`` on every read (region,
       burst, length, size, ARCACHE, ARPROT, one read per ID, IDs of the fill buffers, no
       response without a read); ``ib_ifetch_region_monitor`` (every read in a line of the
       image or the next one); ``ib_axi_sva`` on ``m_axi_i``; Spike comparison of c_mix and
       ftl_kernel from AXI memory
     - run
   * - I-cache maintenance: FENCE.I, invalidate-all (``mcachectl`` operation 1), line
       invalidate (``micinval``), disable and re-enable; fetch ordered behind each
     - ``axi-ic_maint`` (program ``ic_maint``: the test rewrites the code in memory on the
       program's requests)
     - every call runs the rewritten code (model); five rewrites; single transfers while
       disabled
     - run
   * - Maintenance while a fill of the rewritten line is outstanding (fill buffers stale at
       invalidate-all and at a line invalidate: no answer, no allocation)
     - ``axi-ic_stale`` (program ``ic_stale``; memory data taken at the address handshake, the
       prefetch of the rewritten line slowed to 600 cycles)
     - the new code runs after FENCE.I and after micinval, also after the stale fill ended; a
       read of each line outstanding across its rewrite (scenario reached)
     - run
   * - Several fills outstanding across EX and decode redirects
     - ``axi-ic_mlp`` (program ``ic_mlp``; prefetches slowed to 300 cycles)
     - model scoreboard (wrong-path code never retires); three or more reads outstanding
     - run
   * - Random programs from AXI memory (up to 32 KiB of code, larger than the channel cache),
       memory latency 1 to 40 cycles with reordering, gaps and AR backpressure
     - ``ic_rand`` (three profiles of ``ib_rand_prog``, no exceptions and no loads of the code:
       both need loads from AXI memory, which need the D-cache)
     - model scoreboard; ``ib_ifetch_monitor``; ``ib_ifetch_region_monitor``
     - run
   * - I-cache capacity and conflict evictions (code larger than the cache; ways + 1 lines of
       one set)
     - ``axi-ic_evict`` (program ``ic_evict``)
     - line reads per phase: second pass >= block lines - cache lines, no read of ways warm
       lines of one set, >= 16 reads in 16 rounds over ways + 1 lines; after FENCE.I and the
       fills of every way, the miss after a fill does not evict the line filled (pseudo-LRU)
     - run
   * - Uncached fetch from the AXI device region (single transfers, no allocation)
     - ``axi-ic_uncached`` (program ``ic_uncached``: 32-bit and compressed code, a 32-bit
       instruction across two blocks, a loop)
     - every read a device single (ARCACHE 0000); at least calls x (function + iterations x
       loop) / bus width transfers
     - run
   * - No speculative instruction read: PMP-denied fetch and device fetch behind a mispredicted
       branch and behind a trapping instruction; device code still runs; device fetch rate
     - ``axi-ic_spec`` (program ``ic_spec``: two locked NAPOT entries without X over den1 and
       den2 in AXI memory, behind a cold taken branch and an ECALL; dev_wrong1 and dev_wrong2
       in the AXI device region behind the same two)
     - no AR into den1, den2, dev_wrong1 or dev_wrong2 (``ib_ifetch_monitor`` address log); at
       most one device read outstanding; the program's checks and the model scoreboard; the
       fetch rate of straight-line device code printed (cycles per instruction and per block)
     - run
   * - Fetch bus errors: SLVERR and DECERR on the critical beat, a later beat, a prefetch and a
       wrong-path fetch; a line with an error beat not allocated
     - ``axi-ic_err`` (program ``ic_err``; per-beat error windows with random data)
     - instruction access faults (cause, mtval) only where the newest beat of the block
       answered an error (scoreboard with ``ib_ifetch_monitor.fault_ok``), exactly three;
       every window answered an error beat; every function runs its real code after the
       windows are removed
     - run
   * - I-cache tag and data parity: invalidate and refetch, no visible effect, corrected event
     - ``axi-ic_parity`` (program ``ic_parity``; bits flipped through ``ib_ic_bd_if``:
       tag bit, valid bit, data bit, data parity bit)
     - model scoreboard; one event per flip (source, kind, class, block address, way, tag or
       data flag); the line read again
     - run
   * - Miss latency to the first instruction at a fixed memory latency
     - ``axi-ic_lat`` (program ``ic_lat``)
     - printed; fetch-port grant to response against the specification's t + 4 + m (ftl)
     - run
   * - Mispredict into the last block of a cached line whose next line is absent (double grant
       half missed): the lower block at the hit latency, the upper block as an ordinary miss
     - ``axi-ic_half`` (program ``ic_half``, four rounds, each a cold branch into its own line
       after a line invalidate of the next line; memory latency 20)
     - per round: the target block answered one cycle after its restart grant (fetch port);
       branch to target retirement less one at most 4; the next line read again
     - run
   * - I-cache reset under fetch traffic
     - ``axi-ic_reset`` (program ``c_mix``, three resets with reads outstanding)
     - the fourth run completes under the scoreboard; ``ib_ifetch_monitor``
     - run
   * - I-cache and instruction master alone (``ib_icache`` with ``ib_axi_imaster``): random fetch
       traffic with flushes, invalidate-all, line invalidates, ``ic_en`` changes, line rewrites
       and tag-injection arms; AXI reads answered with random latency, reordered and interleaved
       by ID, with SLVERR/DECERR beats and stalls past the timeout; two resets under traffic
     - ``make test-icache`` (``tb_icache``, both configurations, seeds 1 to 3, 60,000 cycles of
       traffic each)
     - every block against the reference memory image (old line allowed until its invalidate),
       err only where an error beat or expiry covers the block; grant order, one response per
       live request, flush, ``idle_o``; AR fields, ID reuse, uncached and demand reads only for
       the unflushed request in ``L``; error events on their detector's port against the
       injected errors (master: bus errors on port 0, the timeout of ID i on port 1 + i;
       I-cache: way w on port w; every injected error reported); injection handshake;
       fill-buffer, prefetch and maintenance states each reached (covergroups); a used double
       grant answered with both blocks or with the lower one alone (the upper then owed as the
       next response); directed after the traffic: a restart into the last block of a cached
       line with the next line absent answered one cycle after its grant (then both blocks with
       the next line cached), and a restart into a cached line in the cycle an allocation reads
       its tags and in the cycle it writes, each answered one cycle after its grant; part of
       ``make test``
     - run
   * - D-cache: loads, stores, AMOs and LR/SC on AXI memory; write-allocate, write-back,
       hit-under-miss, miss-under-miss, dirty evictions; uncached path with the D-cache
       disabled; AXI device loads and stores
     - ``dc_rand`` (four profiles; working set of aliasing windows and a linear region larger
       than the cache; memory model at random latency 1 to 40, reordering, backpressure and
       stalls), ``dc_reset``, ``dc_ftl_ipc``
     - model scoreboard with the AXI memory model's word for each AXI-memory read; after the
       final whole-cache flush every byte of the working set equals the model's;
       ``ib_dc_checker``: data-master requests by ID (refill WRAP line, write-back INCR line,
       single uncached and device transfers), AxCACHE, AxPROT, one transaction per ID, device
       stores against their AXI writes
     - run
   * - Zicbom by address and whole-cache clean, invalidate and flush (``mcachectl``, DC_BUSY);
       ``menvcfg.CBIE``/``CBCFE`` in U-mode; software coherence with DMA
     - ``dc_maint`` (program ``dc_maint``), ``dc_envcfg``
     - AXI memory contents and write bursts per line at each synchronization point: a clean
       writes a dirty line once and a clean line never, a flush writes it, an invalidate drops
       dirty data, the whole-cache operations likewise; data written behind the cache after an
       invalidate or flush is read back; every retired ``cbo.clean``/``cbo.flush`` of AXI
       memory is checked against memory; illegal-instruction traps from ``menvcfg``
     - run
   * - Completion of the whole-cache clean, flush and FENCE.I clean: DC_BUSY (FENCE.I) ends
       after the B of every write-back the operation made (a DMA read after the poll sees the
       cleaned data)
     - ``dc_clean_dma`` (program ``dc_clean_dma``: every way of the last two sets dirty, the
       operation, the DC_BUSY poll, the signal; slow write channel and B); ``make
       test-dcache`` (every clean and flush walk)
     - AXI memory holds the program's data and no write burst is unanswered in the cycle the
       program signals; the unit bench: bus memory equals the reference when ``dc_busy`` falls
       (writes land at B), no write-back in the 64 cycles after
     - run
   * - FENCE and FENCE.I order a posted uncached store (D-cache disabled) before a later
       peripheral-port write
     - ``dc_fence_wr`` (program ``dc_fence_wr``: four stores, each with a B 60 to 80 cycles
       late, FENCE or FENCE.I, peripheral write); ``make test-dcache`` (``wr_idle`` against
       the uncached stores in flight)
     - at each peripheral write: AXI memory holds the store and no write burst of the data
       master waits for its B; all four writes seen
     - run
   * - FENCE and FENCE.I order a posted uncached store (D-cache disabled) before a later
       core-local access: a core-local register write and read, a DTCM store and DTCM loads
     - ``dc_fence_local`` (program ``dc_fence_local``: six stores, each with a B 60 to 80
       cycles late, FENCE or FENCE.I, then at once MTIMECMPH written, MTIME read, a DTCM store
       or a DTCM load whose word the test writes through the AXI slave port while the B is
       owed)
     - at the core-local block's access and the DTCM's grant of the drained store: AXI memory
       holds the store and no burst of the data master waits for its B; each DTCM load
       retires with the slave port's word (its early read while the FENCE waits is replaced),
       after that write landed with the B still owed; all six accesses seen (a copy of the
       source whose FENCE does not wait for ``dc_wr_idle_i`` fails it at steps 0 to 3)
     - run
   * - Write-back buffer cost: store and load miss streams with clean and with dirty victims
     - ``dc_wb_stream``, ``dc_wb_stream_b20`` (program ``dc_wb_stream``, one miss per line over
       a cache's worth of lines, fixed memory latency 20, B latency 1 and 20)
     - cycles per miss printed (D-cache chapter); each dirty victim written back once, no clean
       victim written (write bursts per line)
     - run
   * - LR/SC reservation on a D-cache line: cleared by eviction and maintenance, kept by the
       hart's own stores and AMOs
     - ``dc_resv``
     - model scoreboard; SC results checked by the program
     - run
   * - ``.rl`` ordering of an AMO or SC on the DTCM behind a store not yet performed (LSU
       chapter, AMO and LR/SC: started only once every drained store is performed)
     - ``amo_rl_order`` (program ``amo_rl_order``): ``amoswap.w.rl`` and ``sc.w.rl`` behind an
       uncached store whose B comes 300 cycles after its W, and behind a store miss whose
       refill's R comes 300 cycles after its AR
     - the DTCM word read through the AXI slave port all along: the new word only from the
       older store's B or last refill beat + 3, the old word read between the store's start and
       that point; model scoreboard; the program's checks
     - run
   * - Corner case: a dirty eviction racing a clean-by-address of the same line; accesses and
       operations on a line in the write-back buffer
     - ``dc_evict`` (twelve sets, six variants, the target line cycling over the ways, slow
       write channel); ``dc_wbb`` (load, store, byte store and AMO to the victim while the
       write channels are held)
     - every line read back; memory equals the model; one write burst per dirty line (a second
       one only with new data); at least one cache-block operation waited for the write-back of
       its own line (``ib_dc_checker``; six per run in ftl and channel); ``dc_wbb``: see
       D-cache acceptance
     - run
   * - SLVERR and DECERR on every data path: refill (critical and later beat), AMO refill,
       uncached load, device load and store, write-back, refill for a store, uncached store
     - ``dc_err`` (one error rule per case), ``dc_err_resp`` (the other response per path)
     - precise faults accepted only at the access whose burst got the error (mcause, mtval by
       the program); every rule used; data-master error events (source, kind, class, line)
     - run
   * - D-cache SECDED single and double errors, tag parity (clean and dirty lines)
     - ``dc_ecc`` (bits flipped in the RAM models through ``ib_dc_bd_if``), ``dc_ecc_ops``
       (partial stores, AMOs, dirty-line copy, busy scrub register)
     - corrected data and scrub, precise fault, refetch; one D-cache error event per case with
       kind and class
     - run
   * - AXI data-master timeout per ID
     - ``fault_axi_d`` (drop rules of the memory model answering 1500 cycles late)
     - see the timeout row of the requirements table
     - run
   * - D-cache latencies: hit (a DTCM load's latency), miss at a fixed memory latency,
       hits under a miss; FTL kernel with its data in AXI memory (warm)
     - ``dc_perf`` (memory latency 20), ``dc_ftl_ipc``
     - hit chain cycles equal the DTCM chain's; hits after a miss not held by the fill;
       figures printed
     - run
   * - D-cache alone (``ib_dcache`` as the complex instances it): reads with flushed, denied and
       not-yet-oldest uops, drains, AMO, LR/SC, CBO clean/flush/inval, FENCE.I clean, whole-cache
       walks, dc_en changes, device accesses, bus errors and timeouts, injections, resets
     - ``make test-dcache`` (``tb_dcache`` in ``dv/dcache``, ftl and channel, seeds 1 and 2):
       directed smoke (with a line cleaned by a walk, dirtied again and evicted while its
       first write-back waits for a slow B), random traffic against an AXI slave with random
       latency and responses reordered by ID, directed bus errors and injections, resets under traffic
     - every read against the reference memory (stale-read window allowed), AMO old words, SC
       outcome against evict pulses (set-only pulses by set), bus memory after every
       clean/flush against the reference, AXI protocol and burst shapes per ID, event kinds per
       detector port, no two write-backs of one line in flight; MSHR, write-back-buffer (per
       line; in ftl also both lines held, a line's AW while the other waits for B, B out of
       order) and fill-buffer state coverage (every state required)
     - run
   * - Coherent D-cache alone (``ib_dcache_l1``, its memory side the coherent L1 interface of
       :doc:`coherence`): load and store misses, upgrades, clean and dirty victims, grants
       Shared, Exclusive and Modified, snoops to Shared and to Invalid racing fills, upgrades,
       evictions, write-back-buffer lines, clean and flush walks, AMOs and LR/SC; LRs (a miss,
       a hit of a Shared line); error and timeout answers, upgrades answered with errors (once,
       every upgrade of a line, the upgrade of a ReadShared holding stores); snoops while the
       request or response channel stalls; resets
     - ``make test-dcache-coh`` (part of ``make test-dcache``; ``tb_dcache_coh`` in
       ``dv/dcache``, ftl and channel, seeds 1 and 2, modes ``excl`` (the AXI bridge's
       grants, no snoop), ``mei`` (snoops, no Shared grant, a to-Shared snoop may take the
       line), ``shared`` and ``snoop``): directed smoke, directed requests, LRs, upgrade
       errors and errors, random core traffic (the agents of ``tb_dcache``) against an L2 agent with
       random latency, readiness, interleaved answers and grants, random snoops standing for
       another core (with its writes to words no store waits for)
     - every load against the reference memory; every datum leaving the L1 (snoop data,
       WriteBack beats) and every clean hand-over (Evict, clean snoop answer of a unique line)
       against the per-byte store history; L2 memory after every clean/flush/walk; request
       fields per operation, one transaction per ID and per line, the directory state a
       request may come in, request data in order with len + 1 beats, one acknowledge per
       fill after its last beat (also after an error answer), a store of a failed upgrade
       reported fatal, asked once and not performed, the snoop answer rules of the race table, an evict pulse for
       a line a snoop took, snoops accepted and answered within 200 cycles; handshake
       assertions (``ib_dc_coh_checker``); ``cg_snp`` (operation x state x race case),
       ``cg_core`` (operation x core activity), ``cg_req`` (operation x grant, operation x
       status), the snoop cases of ``check_cov`` required in mode ``snoop``
     - run: the 16 runs pass (``DCC_KNOWN_FAIL`` empty; the to-Shared snoop meeting a queued
       upgrade is reached by a directed sequence)
   * - Shared L2 alone (``ib_l2``): ReadShared, ReadUnique, CleanUnique, WriteBack, Evict,
       ReadOnce, ReadNoSnoop, WriteNoSnoop of two cores; snoops, upgrades losing their line,
       back-invalidations, dirty victims, AXI reads reordered by ID, SLVERR answers, whole-L2
       flush
     - ``make test-l2`` (``tb_l2`` in ``dv/l2``, ftl and channel; modes few and many with seeds 1,
       2 and 3, mode init with seed 1; 3,000 operations per core and run): two L1 agents with
       MESI reference caches, random snoop and acknowledge delays (fills answered with an error
       acknowledged too), AXI slave with random latency, reordering and SLVERR
     - every fill and ReadOnce against the reference line, uncached data and status, grants
       against the other core's state, error status only after a bus error, each request
       answered once with its beat count and no interleaving, a 20,000-cycle watchdog per
       transaction, no snoop before the acknowledge of the line's fill, burst shapes and IDs at
       the AXI master, each core's NoSnoop order, no array error or timeout event; after the
       flush no L1 copy left and memory equal to the reference
     - run: 14 runs passed; per run 1,660
       to 2,350 checked fills, 780 to 990 ReadOnce snapshots, 1,530 to 2,170 snoops, 110 to
       1,220 back-invalidations, 20,000 to 31,000 cycles
   * - FP unit (``ib_fpu``, RV32F arithmetic): every operation, the five rounding modes,
       subnormal inputs and outputs, tininess after rounding, canonical NaN, the flags; the
       chapter's latencies, acceptance, commit, kill and completion-order rules
     - ``make test-fpu`` (``tb_fpu`` in ``dv/fpu``, ftl only: channel has no FPU; seed 1,
       1,000,000 checked operations): operands biased to zeros, subnormals, the least and
       largest normals, infinities, quiet and signalling NaNs, and constructed rounding ties,
       overflow, underflow, cancellation and exact results; stream, mixed, one-at-a-time and
       stall phases; random gaps, commit delays, flushes, ``rsp_ready_i`` stalls and resets
       under traffic
     - every response against the reference model's RV32F arithmetic (result, fflags,
       dst_int, rd), matched by tag; no lost, duplicated or killed-but-answered operation;
       completion order; exact latency where the chapter makes it observable; acceptance
       rules both ways; ``rsp_valid_o``/``rsp_o`` held until taken; ``idle_o``; ``cg_fpu``
       (operation x rounding mode x operand class, operation x rounding mode x flags, classes
       of b and c, operand constructions): every bin required
     - run (ftl)
   * - FP unit in a configuration without F (channel, ``HasFpu`` off)
     - ``make test-fpu`` (``test-fpu-refuse``): ``ib_fpu`` and ``ib_fpu_regfile`` elaborated by
       Verilator in channel
     - elaboration stops with the unit's configuration error
     - run
   * - FP register file (``ib_fpu_regfile``): three read ports with write-through, two write
       ports
     - ``make test-fpu`` (``tb_fpu_regfile``, ftl, 200,000 cycles)
     - every read of a written register against an array model, write-through in the write
       cycle; port 1 over port 0 not run (the unit's assertion reports the collision)
     - run (ftl)
   * - Reference model RV32F arithmetic (``dv/model/ib_ref_fp``)
     - ``make test-model`` (group ``fp``)
     - vectors worked out by hand from the F chapter and IEEE 754-2008; 1,440,000 operations
       against the host's IEEE arithmetic in RNE, RTZ, RDN and RUP (RMM by the vectors only)
     - run
   * - TCM controller: SECDED encoding, banking, arbitration, read-modify-write, starvation
       counter, write select, data-port stale flag
     - ``dma_tput`` (backdoor decode of DMA-written words), ``dma_wait``, ``dma_hold``, all
       programs (byte and halfword stores); TCM unit bench (``make test-tcm``)
     - ``ib_dtcm_wait_monitor``; unit bench reference: every grant, the write data and byte
       enables at each bank's input against the write select, the stale flag every cycle, no
       event and no write-back from a dropped data-port read
     - run (the unit's own testbench is in ``dv/tcm``)
   * - Scrubber, ECC recovery
     - ``scrub`` (planted errors in both TCMs, DMA stream and core traffic), ``ecc``; TCM unit
       bench (write-back register, injection port)
     - planted errors found within the first pass and corrected; scrub counters; core DTCM
       wait with DMA and scrubbing
     - run
   * - Scrubber forward progress (starvation counter)
     - ``scrub_starve`` (FIXED DMA bursts taking one bank of each TCM every cycle); TCM unit
       bench (scrub starvation grants in the reference model)
     - every scrub read granted within the programmed limit + 6 cycles; longest wait printed
     - run
   * - Every detected error logged (one event port per detector)
     - ``fault_multi`` (three ITCM detectors and two DTCM detectors in one cycle, AXI slave
       read of a word with two bad halves), ``dc_ecc`` case 6 (both halves of a write-back
       copy row), ``axi-ic_parity`` marker 6 (two ways' tags in one lookup), ``fault_tcm``
     - every planted error has its record (address, syndrome from the testbench's SECDED
       model), one timestamp per cycle's group, no overflow; the program reads the records
     - run
   * - D-cache tag parity error: set and way in the event, reservation of the set cleared
     - ``dc_ecc`` case 7 (LR, tag bit of the dirty reserved line, SC)
     - the SC fails; the event's address holds the set, its syndrome the way and the tag flag
     - run
   * - Interrupt controller (priorities, level and edge, nesting stack, running level, ties to
       the lowest number, MRET pop, register reads)
     - ``irq_rand``
     - ``ib_irq_model`` (cycle model from the interrupt-controller chapter: synchronizer, edge
       latches, registered selection, check stage, level and stack) in ``ib_irq_checker``: the
       source of every external interrupt taken was presented by the model three edges before
       the record (one edge of tolerance), every page read matches the model
     - run (fails until the interrupt controller is in the RTL)
   * - NMI, fault collector, watchdogs; machine timer, debug
     - ``rand_sys``, ``fault_log``, ``fault_periph``; retire watchdog in WFI (timer wake) and
       in a debug halt: ``fault_rwdt_wfi``
     - see the rows above; ``fault_rwdt_wfi``: the runs without retirement of the WFI and the
       halt (over three limits each) give no expiry, the others give their length divided by
       the limit
     - run
   * - Error-injection registers on every target
     - ``fault_inject`` (ITCM, DTCM: one and two data bits, one and two check bits; I-cache tag;
       forced timeout on each master), ``fault_inj_dc`` (D-cache data one and two bits, tag on a
       clean and a dirty line)
     - corrections, precise faults, NMIs by the programs; every record popped against the
       expected list (source, kind, class, address, syndrome from the SECDED model)
     - run
   * - Debug triggers: execute, load and store address; exact, mask, range (chained) match;
       ACTION 0 and 1; slot 0 and slot 1 of a pair; M and U enables; priority over a
       misaligned and an access-faulting load; HIT; not firing while halted; a step onto a
       halting trigger; a chain mixing EXEC with LOAD (never fires)
     - ``dbg_trigger`` (program ``dbg_trig``); ``dbg_trig_halt``; ``dbg_rand_trig`` (random
       triggers under random programs)
     - reference model predicts every hit (breakpoint record or halt at DPC); HIT of all four
       triggers at every halt; trigger halts and breakpoint records counted against the
       program's segments; slot 1 hits
     - run (both configurations)

D-cache acceptance
------------------

The D-cache's acceptance list, line by line, with the tests that check each item. Every test
named runs in both configurations (``make test-top-ftl-<test>``, ``make test-top-channel-<test>``);
the status gives the result of each.

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Item
     - Tests
     - Checks
     - Status
   * - Random loads, stores, AMOs and LR/SC with data in AXI memory under the scoreboard; memory
       agent at random latency, ID reordering and backpressure on every channel
     - ``dc_rand`` (four profiles: balanced, eviction heavy, atomics heavy, maintenance heavy)
     - model scoreboard with the AXI memory model's word for each AXI-memory read; after the
       final flush the working set equals the model's; ``ib_dc_checker`` request checks. The
       memory model: latency 1 to 40 (R) and 1 to 30 (B), reordering by ID, AR 60 %, AW 60 %
       and W 70 % ready, R gaps 20 %, stalls of every channel (2 %, up to 30 cycles); the data
       master keeps RREADY and BREADY high, as its chapter specifies
     - run, ftl and channel
   * - Working sets larger than the cache, dirty evictions under hit-under-miss
     - ``dc_rand`` (aliasing windows of 2 x ways + 1 lines per set and a linear region of 1.5
       cache sizes)
     - at least ten write-backs per program; at least one AXI-memory load retired while a refill
       of another line and a write-back were both in flight (``ib_dc_checker``
       ``n_hit_under_evict``, printed per program)
     - run, ftl and channel
   * - Back-to-back loads on the path between the load-store unit and the D-cache: a load in EX
       behind an older load in ME that hits, misses or is answered from the fill buffer
       (dependent pointer chains, so each load's address is the previous load's data); loads of
       one set with other tags back to back (miss under miss, dirty evictions racing the loads);
       a store followed at once by a load of its word (full coverage, partial overlap, another
       byte of the word); a load held in EX for tens of cycles by a long divide or a multiply
       paired with it, behind a chain load in ME; loads whose read is in flight when a branch
       mispredict or a faulting load flushes them; AMO, LR/SC, ``cbo.clean``/``flush``/``inval``
       and FENCE between a store and a load of the block
     - ``dc_lsu`` (four programs, eight in channel, of ``ib_rand_prog`` with its dense
       load-store segments, weight 60 against 10 for the other AXI segments, pointer areas of
       256 bytes in every aliasing window; data-master memory per program: latency 1 to 3
       without backpressure, 1 to 40 with reordering, backpressure and stalls, 10 to 60 with B
       up to 40 and divide pairs, 1 to 12 with atomics and cache-block operations)
     - model scoreboard on every retired instruction (every load's value, with the AXI memory
       model's word for each AXI-memory read); after the final flush every byte of the working
       set (windows, pointer areas, linear region) equals the model's; per program at least
       1,000 instructions retired, 50 AXI reads and 10 write-backs; ``ib_dc_checker`` request
       checks and the assertions of the LSU and the D-cache. One-line faults planted by hand in
       a copy, each run in channel: the EX D-cache read requested without ``ex_adv_i`` (while EX
       holds), the ME load taking the D-cache answer without ``dc_rsp_valid_i``, the L0 lookup
       of a read that was not granted (``rd_valid_i`` for ``rd_take``), the ME load taking an
       answer while a dropped read is ahead, the ME load using a stale answer, a read left by
       its load before its answer not counted as dropped: each fails
       ``dc_lsu`` (model mismatch; the ungranted lookup: ``a_lr_answer`` of ``ib_dcache_ncpath``),
       and each also fails ``dc_rand``. A read grant without ``!l1_read_waits`` passes both
       (:doc:`known_issues`)
     - run, ftl and channel
   * - Interrupts arriving while loads wait for misses, fills and write-backs; a load in ME or in
       EX with its read in flight flushed by the take and executed again after the handler
     - ``dc_lsu_irq`` (the programs of ``dc_lsu`` without AXI device accesses; ``ib_irq_stim``
       on every source at rate 60, the controller set at random; plain and nesting handlers)
     - as ``dc_lsu``; ``ib_irq_checker``: every take against the controller model, the
       interrupted program's progress (20,000 cycles), latency of a source that could be taken
       at once within 20 cycles (requirement 3); at least 20 takes per program. A copy whose ME
       load takes an answer while a dropped read is ahead fails it (model mismatch, channel)
     - run, ftl and channel (fails in ftl: :doc:`known_issues`)
   * - Dirty eviction racing a clean-by-address of the same line
     - ``dc_evict``
     - see the corner-case row under Units; counted (``n_cbo_wbb``)
     - run, ftl and channel
   * - Accesses to a line still in the write-back buffer (load, store, byte store, AMO):
       served there or waiting, no dirty data lost or written twice
     - ``dc_wbb`` (the write channels held until the access is made: forced in each of 16
       iterations; in eight of them the victim is the only dirty line of its set, so the refill
       for the access could replace a clean line at once)
     - the access made while the buffer held the line (AW still pending: 16 of 16); a load or AMO
       retires after the write-back's B or before its AW; no read of the line starts before the
       B; the victim written once (load) or twice with different data (store, byte store,
       AMO), every other written line of the set once; final memory equals the model's;
       scoreboard on every value
     - run, ftl and channel
   * - Maintenance operations on a line in the write-back buffer
     - ``dc_evict``
     - as above; at least one operation waited for its line's write-back
     - run, ftl and channel
   * - Zicbom and whole-cache operations checked against the memory model's contents
     - ``dc_maint``, ``dc_envcfg``; ``ib_dc_checker`` in every test
     - block contents and write bursts per line at each synchronization point; after every
       retired ``cbo.clean``/``cbo.flush`` of AXI memory the memory model holds the model's block
     - run, ftl and channel
   * - Software coherence with DMA: clean, then a DMA read sees the data; DMA data written behind
       the cache is read after an invalidate or flush
     - ``dc_maint`` (steps 1 and 6: the AXI memory model is read when the program signals, which
       is what a DMA read of AXI memory returns; steps 4 and 5: data written behind the cache);
       every retired ``cbo.clean``/``cbo.flush`` (``ib_dc_checker``, at the retirement)
     - memory words against the values the program wrote; the program reads the data written
       behind the cache. The testbench has no second AXI master on AXI memory: the DMA read is a
       read of the memory model
     - run, ftl and channel
   * - SLVERR and DECERR on every path: load (critical and later refill beat), uncached load,
       device load and store, write-back (clean and eviction), refill for a store (every beat
       and a later beat), AMO refill, uncached store
     - ``dc_err`` (one response per path), ``dc_err_resp`` (the other response, the eviction
       write-back and the store refill's later beat)
     - precise faults only at the access whose burst got the error (cause and mtval checked by
       the programs); imprecise cases do not trap; every rule used; one or more data-master
       events per case with its class, no other event, none lost
     - run, ftl and channel
   * - Single- and double-bit errors and tag parity flipped in the RAM model
     - ``dc_ecc`` (load: single-bit with scrub, double-bit in a clean and a dirty line, tag
       parity of a clean and a dirty line), ``dc_ecc_ops`` (partial store over a single- and a
       double-bit error, AMO over a single- and a double-bit error, a double-bit error in a
       dirty line copied by ``cbo.clean``, eight back-to-back corrected loads with scrubs
       skipped behind a busy scrub register)
     - RAM code words against the testbench's SECDED model (merged, unchanged, scrubbed or
       skipped); AXI memory after the copy (written back as read); precise faults; error events
       by kind and class
     - run, ftl and channel
   * - Reset under traffic
     - ``dc_reset``
     - the program runs again to its end under the scoreboard after a reset with refills and
       write-backs in flight; final memory equals the model's
     - run, ftl and channel
   * - An access to a line being filled is served from the fill buffer once its word has
       arrived, or waits
     - ``dc_fill`` (fixed memory latency 20: a load right behind a miss of its line, its word in
       the last beat, in the next beat, wrapped, and after two instructions; four lines each)
     - data by the scoreboard; B retires max(1, rB - rA) cycles after A, one more allowed (rA,
       rB: R handshakes of their beats)
     - run, ftl and channel
   * - Load hit latency, hit-under-miss, miss latency at a fixed memory latency, FTL kernel IPC
       with data in AXI memory (warm)
     - ``dc_perf``, ``dc_ftl_ipc``
     - hit chain equal to the DTCM chain; hits after a miss not held by the fill; figures printed
       (:doc:`dcache`, measured)
     - run, ftl and channel
   * - AXI data-master timeout per ID
     - ``fault_axi_d`` (load refill, store refill, uncached load, device store's B, write-back's
       B; a refill whose first beat comes in the expiry cycle)
     - precise faults and fatal events per the D-cache chapter, the log records, the ID
       quarantined until its late response (dropped), timeout to NMI against timeout + 16
     - run, ftl and channel

Instruction trace
-----------------

The trace chapter (:doc:`trace`) is checked by a decoder written from it
(``dv/model/ib_trace_dec.cpp``: packets, layouts, the decoding walk over the program image,
periodic sync) and a model of the unit's filters and trace triggers
(``dv/model/ib_trace_cmp.cpp``); the decoded stream is compared event by event (instructions,
exceptions, interrupts and NMIs with cause and tval, halts with cause and DPC, resumes) with the
retirement stream (:doc:`verification`, *Instruction-trace checks*). Every test runs in both
configurations.

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Feature
     - Tests
     - Checks and cover points
     - Status
   * - Decoder and comparison on hand-made packet sequences
     - ``make test-model`` (``dv/model/tests/test_trace.cpp``)
     - every packet kind, short and long differences, branch maps of 1 to 22 bits, backward
       jumps, a wrapped buffer, periodic SYNC as a stop point; 19 layouts and streams the
       chapter forbids must fail; the comparison's alignment, filter stops, a missing or
       extra event; the filter model's ranges, privileges and trace chains
     - run
   * - Branch trace of programs: branch maps, indirect jumps, traps and trap returns, privilege
       changes, periodic SYNC
     - ``trace_prog`` with ``ftl_kernel``, ``c_mix``, ``traps``, ``irq_nest``, ``rvc``,
       ``trace_mix`` (and ``axi-trace_prog:trace_mix``: code in AXI memory and the AXI device
       region, long JUMP and RET differences); ``trace_rand`` (the four profiles of ``rand``,
       TRSYNC.PERIOD 0, 32, 64)
     - stop-when-full windows read over APB, decoded and compared instruction by instruction;
       one read while tracing per program; ``cg_trace`` packet kinds
     - run
   * - Interrupts with nesting, NMI
     - ``trace_irq`` (profiles 1 and 3 of ``irq_rand``, NMIs in the second program)
     - every take as a TRAP with cause and handler; ``ib_irq_checker``; nesting depth >= 2; an
       NMI taken
     - run
   * - Debug halt and resume, single step
     - ``trace_dbg:c_mix``
     - HALT (cause, DPC) and RESUME per halt, RESUME-SYNC-record-HALT per step, compared with
       the probe's halt and resume
     - run
   * - Filters: address ranges (include, exclude), privilege, trace-start and trace-stop
       triggers (exec and a chained store-address range), HIT of trace chains
     - ``trace_filter:trace_mix`` (seven configurations)
     - only records inside the filter expected; GAP (filter, stop trigger) checked against the
       filter model; TCTRL HIT against the model's fired chains; the last window matched up
       to the last traced record (records lost to an OVERFLOW that ends the stream accepted
       only when its PC is the first of them and they retired within 64 cycles of it: the
       chained store-address stop in configuration 6 fires on the store after the program's
       overflow loop)
     - run
   * - Overflow: input FIFO forced to fill; the decoder resynchronizes at the next SYNC
     - ``trace_ovf:trace_mix`` (TRSYNC.PERIOD 1, indirect-jump loop; stop-when-full and
       circular)
     - TRSTATUS.OVF, OVERFLOW packets, the comparison aligned again and matching after an
       overflow; buffer stopped full and wrapped (``trace_prog``, ``trace_ctrl``)
     - run
   * - No drop while the words written average below one a cycle (Overflow)
     - ``trace_tput`` (program ``trace_call``: six ADDI and a JAL to a function returning with
       RET, 200 times, TRSYNC.PERIOD 64, the reset settings; ``trace_addi``: 20 ADDI and a
       BNEZ, 200 times, PERIOD 1; circular mode, both privileges, code in the ITCM)
     - words written (wraps of TRWPTR read about every 50 cycles, times SIZE, plus the final
       TRWPTR) per cycle printed and below one; TRSTATUS.OVF clear at the end, no OVERFLOW
       packet, the stream complete to the last traced record, with no wrap every record from
       the first traced and matched (the wrapped channel buffer of ``trace_call``: its tail)
     - run
   * - Read-out through APB and the core-local page, during and after tracing
     - every trace test (APB); ``trace_local:trace_local`` (program reads through
       ``LPAGE_TRACE``)
     - words read while tracing decode as complete packets and match; the program's TRRDATAI
       values (checked by the scoreboard against the block) decode and match
     - run
   * - Registers and controls: reset values, TRINFO, PSLVERR, TRRADDR and TRRDATAI, CLEAR
       refused while enabled, FLUSH, core reset while tracing, circular wrap
     - ``trace_ctrl:c_mix``
     - register values; GAP (flush) followed by SYNC without loss; GAP (core reset) and the
       restart at the boot address; the wrapped buffer decoded from TRWPTR
     - run
   * - Performance: the trace never stalls the core; trace bandwidth of the FTL kernel
     - ``trace_ftl_ipc`` (``ftl_kernel`` with the trace off, then on, circular mode)
     - equal instruction and cycle counts of the kernel, IPC >= 1.25 (ftl); bits per retired
       instruction from TRWPTR polled over APB between the kernel's minstret reads
     - run

Verification and sign-off requirements
--------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Requirement
     - Tests
     - Checks
     - Status
   * - Random initial state, assertions on, fixed seeds, cycle watchdog
     - every test
     - ``--x-initial unique``, ``+verilator+rand+reset+2``, ``--assert``
     - run
   * - Reset under traffic
     - ``reset_traffic`` (core reset during a random program and random DMA traffic, with
       bursts queued across the reset); ``axi-ic_reset`` (line fills outstanding);
       ``cl_rst_traffic`` (cluster reset during coherent traffic of both cores, bursts
       outstanding on the L2's master)
     - program and DMA complete under both scoreboards; in the cluster the second run under
       both models and the coherence checker, the valids and fault outputs 0 in the reset
     - run
   * - Backpressure and errors
     - ``reset_traffic``, ``axi_load``, ``prog:periph``, agents self-test
     - protocol checkers, scoreboards
     - run
   * - Constrained-random instruction streams
     - ``rand`` (four profiles), ``rand_sys``, ``rand_pmp``, ``irq_rand``, ``reset_traffic``,
       ``dma_wait``
     - model scoreboard; all covergroups
     - run
   * - ISA simulator commit-trace comparison
     - ``test-top-spike``: every program except ``periph`` and ``impl_faults`` (ftl images);
       c_mix and ftl_kernel with their code in AXI memory (``ftl-axi`` images)
     - ``ib_spike_cmp.py``
     - run
   * - Core loads racing DMA writes into the DTCM
     - ``dma_wait``, ``reset_traffic``, ``lr_sc_dma``
     - DMA writes reach the model in the cycle the TCM takes them, before that cycle's checks
     - run
   * - Corner case: a DMA write to a reserved DTCM line between LR and SC
     - ``lr_sc_dma``, ``lr_sc_dma_sweep``
     - see the LR/SC rows above
     - run
   * - Corner case: a late response arriving in the same cycle its timeout fires
     - ``periph_timeout``, ``fault_periph`` (peripheral port: response in the expiry cycle, and
       one cycle after); AXI masters: ``axi-ic_timeout``, ``fault_axi_i``, ``fault_axi_d``
     - normal response in the expiry cycle, access fault one cycle later; no timeout event at the
       collector (``ib_fault_checker``: events equal the bus monitor's timeouts), so no record
       and no NMI (``nmi_o`` against the model); instruction master: ``axi-ic_timeout`` (first
       beat in the expiry cycle: normal; one cycle later: fault, late response dropped; 3000
       cycles later: fault, retry on another ID while the expired one is quarantined), the
       expiry modelled by ``ib_ifetch_monitor``; ``fault_axi_i`` the same with the NMI path (no
       event, no NMI for the beat in the expiry cycle); data master: ``fault_axi_d`` (a refill's
       first beat in the expiry cycle: normal, no event, no NMI; ``ib_fault_axi_tmo`` counts the
       handshake in the expiry cycle)
     - run
   * - Corner case: interrupt arriving around a faulting instruction followed by a store (the
       pairing rules never pair a store behind an instruction that can trap at WB, asserted in
       ``ib_core``, so the store is in the next issue group)
     - ``prog:irq_fault``
     - swept over 31 arrival offsets: one trap and one interrupt each, the store not performed
       before the trap and performed once after, both orders seen
     - run
   * - Corner case: dirty eviction racing a clean-by-address
     - ``dc_evict`` (cache-block operations on each way's line of a set while its eviction is in
       the write-back buffer), ``dc_maint``
     - memory contents checked by ``ib_dc_checker`` after every retired clean or flush; counted
       (6 per run)
     - run
   * - Corner case: a double-bit error on a wrong-path fetch, which must not trap
     - ``ecc`` (``wp_bad``: code after a jump that misses the branch target buffer)
     - no trap (model); latent ITCM event at the word
     - run

Split-lock
----------

Tests of ``ib_top_ls`` (:doc:`lockstep`) in the ``IB_TB_LS`` build of the testbench (lock mode,
port set 0 on the agents; ``ls_split`` and ``ls_split_*`` in split mode, the latter with each
port set under its own environment): ``make test-ls``, part of ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Requirement
     - Tests
     - Checks
     - Status
   * - Lock mode runs existing top-level tests with no mismatch and their checks
     - ``TB_LS_TESTS``: ``idle``, ``rand``, ``irq_lat``, ``dbg_halt:c_mix``, ``dbg_regacc``,
       ``fault_wdt``, ``fault_rwdt``, ``dma_tput``, ``axi-prog:c_mix``, ``dc_rand``,
       ``reset_traffic``, ``prog:ls_selftest``, ``dbg_absdone``
     - the test's own checks on complex 0 (reference model, scoreboards, protocol checkers);
       ``ib_ls_checker``: ``ls_err_o`` low throughout
     - run (ftl, channel)
   * - Lock mode from a random power-up state: no divergence of the complexes (no output
       depends on state not reset)
     - ``ras_reset``, ``ras_reset_s2``, ``ras_reset_s3``, ``ras_reset_s4`` in ``TB_LS_TESTS``
       (program ``ras_calls`` from the ITCM, both TCMs written first, interrupts pulsed at
       random; four seeds)
     - ``ls_err_o`` low and no divergence of the testbench's comparison (``ib_ls_inject``),
       checked by the test as it runs; ``ib_ls_checker``; exit code and model scoreboard on
       complex 0
     - run (ftl, channel)
   * - Comparator self-test passes at reset and on a software request, walking every bit
     - every lock-mode test; ``prog:ls_selftest`` (two requests by LS_CTRL)
     - ``ib_ls_checker``: after each reset release ST_DONE within LsDelay + CmpW + 4 cycles,
       every group seen, no failure, at least one self-test; every self-test busy CmpW + 1
       cycles (CmpW from the group list, computed in the testbench); the program's checks of
       LS_STATUS and LS_INFO
     - run (ftl, channel)
   * - Fault injection: detection within LsDelay + 2 cycles, status, safe state, NMI record
     - ``ls_inject`` (30 faults: random flop group of either complex, or a TCM word of one)
     - testbench comparison of both complexes' outputs (``ib_ls_inject``) against ``ls_err_o``,
       ``ERR_GROUPS``, ``p0_safe_state_o``, the ``ESRC_LOCKSTEP`` event and the NMI request
     - run (ftl, channel)
   * - Self-test fails with a stuck comparator (mutant)
     - mutant M31 (bit 5 of every group stuck at equal), ``test-ls-channel-idle``
     - ``ib_ls_checker``: the self-test fails (ST_FAIL, groups not seen)
     - run (channel): killed
   * - Split mode: two programs, two reference models, DMA into both TCMs, debug to both
     - ``ls_split``
     - complex 0: the environment's checks (model instance 0); complex 1: every retirement
       record against model instance 1, its results read by DMA; DMA read-back of complex 0's
       words; mhartid, DPC and a register of each complex by abstract command over the shared
       APB port; ``ib_ls_checker``: LOCK 0, no self-test, ``ls_err_o`` low
     - run (ftl, channel)
   * - Split mode: each port set as ``ib_top`` under its own environment at the same time
       (programs from ITCM and AXI memory, random streams, interrupts, DMA, D-cache, a core
       reset of one port set under traffic while the other runs)
     - ``ls_split_prog:c_mix``, ``axi-ls_split_prog:c_mix``, ``ls_split_prog_x:c_mix``,
       ``ls_split_rand``, ``ls_split_irq``, ``ls_split_dma``, ``ls_split_dc``,
       ``ls_split_reset0``, ``ls_split_reset1`` (``ib_test_ls_pair``: ``prog``, ``rand``,
       ``irq_rand``, ``dma_wait``, ``dc_rand``, ``reset_traffic`` on the port sets)
     - per port set: the test's own checks, the scoreboard on its model instance (hart ID
       ``hart_id_i`` / ``hart_id_i + 1``), DMA scoreboard, D-cache, instruction-master,
       interrupt and fault checkers, protocol checkers on its ports (``ib_tb_ls_bind`` for port
       set 1); more than 100 records checked on each; for the reset tests records retired by the
       running port set during the other's reset; ``ib_ls_checker`` in split mode
     - run (ftl, channel)

Single-precision floating point
-------------------------------

RV32F in ftl (``HasFpu``; architecture, floating-point section; :doc:`fpu`). The FP unit
alone is tested by ``make test-fpu`` (:doc:`verification`, *FP unit bench*); the tests below
run at the top level, in ftl unless noted (``TB_FTL_TESTS`` of ``dv/tb.mk``), under the
reference-model scoreboard, which checks every FP retirement field and every completion record
(``ib_fp_done_t``) against the model (:doc:`refmodel`, *RV32F instructions*). They need the
core's FP retirement interface: on an RTL without it (``IB_TB_FP_IFACE`` undefined) the FP
tests fail by design, and the other tests run with a model without F.

Run against the core with the FP integration (ftl; the two lines of development merged for the
run): every test of the table passed, with ``rand``, ``prog:c_mix``, ``dbg_regacc``,
``irq_rand``, ``irq_lat``, ``ftl_ipc``, ``branch_perf``, ``dma_tput`` and ``dma_wait`` beside
them; ``fp_rand`` retired 3,145 FP-unit ops (2,970 completion records matched), ``fp_irq``
1,074 (1,029) with 1,767 interrupts taken, worst latency 18 cycles; the FP cover points 270 of
270 bins over ``fp_rand``, ``fp_irq`` and the FP programs; Spike matched ``fp_arith`` (810
instructions), ``fp_c`` (15,423), ``fp_class`` (390) and ``fp_off`` (1,235) on their traces.
In channel ``rand``, ``prog:fp_off``, ``dbg_regacc`` and ``prog:c_mix`` passed. ``make
test-top`` as a whole was not run (its coverage check needs every test).

.. list-table::
   :header-rows: 1
   :widths: 28 30 30 12

   * - Requirement
     - Tests
     - Checks and cover points
     - Status
   * - Reference model: RV32F bit-exactly at the instruction level (rounding modes, dynamic
       rounding, flags, subnormals, NaNs, FS, fcsr, illegal cases, compressed FP loads and
       stores)
     - ``make test-model`` groups ``fp`` (arithmetic) and ``fexec`` (instructions)
     - vectors worked out by hand; the arithmetic also against the host's IEEE arithmetic
     - run
   * - Every RV32F instruction, rounding mode and flag with hand-computed results; FLW, FSW,
       C.FLW, C.FSW, C.FLWSP, C.FSWSP; fcsr, frm, fflags; FS Clean and Dirty, SD; reserved rm,
       DYN with a reserved frm, fmt D and FS Off illegal
     - ``prog:fp_arith``, ``prog:fp_c`` (compiled C), ``prog:fp_class`` (every operation with
       a first operand of each class; overflow, underflow and invalid through each FMA-pipe
       operation)
     - the programs' self-checks (also run on Spike to their pass code); model scoreboard;
       ``cg_fp_op``, ``cg_fp_rm``, ``cg_fp_cls``, ``cg_fp_flag``
     - run
   * - F illegal with FS Off (ftl) and always in channel; misa.F; FS not writable in channel
     - ``prog:fp_off`` (ftl and channel)
     - each instruction form traps with mtval = its encoding; with the FP unit the same forms
       retire with FS Initial; ``cg_fp_pipe`` FS-Off trap
     - run (ftl, channel)
   * - FP ops in the pairings and hazards: FP-to-FP, FP-to-integer, integer-to-FP, load-to-FP,
       FP-to-store, fflags reads behind FP ops, FDIV/FSQRT with FMA ops behind, FS Off and
       reserved-rm traps; at most one FP-unit op per pair, no intra-pair FP RAW
     - ``fp_rand`` (four profiles)
     - model scoreboard and completion records; pairing check; more than 2,000 FP-unit ops and
       1,000 completion records; ``cg_fp_*``
     - run
   * - Interrupts and NMIs with FP ops in flight: committed ops complete, interrupt latency
       unchanged
     - ``fp_irq``
     - completion records after the interrupt record; the interrupt checker's 20-cycle bound;
       ``cg_fp_pipe`` interrupt with records owed
     - run
   * - FMA throughput: independent FMADD stream one per cycle beside integer work; dependent
       chain one per FMA latency (5); dot product from DTCM, unrolled four ways, 0.5 FMADD per
       cycle
     - ``fp_tput:fp_tput``
     - slopes of ``mcycle`` over two lengths against the three targets; figures printed
     - run: stream 1.000 cycles per FMADD, chain 5.000, dot product 0.508 FMADD per cycle
   * - Debug: abstract access to f0 .. f31 (REGNO 0x1020 + n) and fcsr; ERR 3 with FS Off
     - ``dbg_fpreg:fp_dbgreg``
     - every ERR and read against the model; the program uses the written values
     - run
   * - Spike comparison with F on the commit log
     - ``make test-top-spike`` (``fp_arith``, ``fp_c``, ``fp_class``, ``fp_off``)
     - pc, encoding, integer and FP destination values, stores
     - run
   * - FTL IPC, branch costs, interrupt latency, DMA figures unchanged with the FP unit
     - the existing target tests in ftl (``ftl_ipc``, ``branch_perf``, ``irq_lat``,
       ``dma_tput``, ``dma_wait``)
     - their targets; run with the FP unit in: IPC 1.508, taken branch 0.391 bubbles,
       mispredict 3.992 cycles, interrupt latency 19 cycles, DMA 1.000 beats per cycle, the
       figures without it
     - run

Cover points
------------

The covergroups of ``ib_coverage`` sample the retired stream of every top-level test. Every bin
below belongs to built RTL and must be hit in each configuration by ``make test-top``, which
fails otherwise and names the bins not hit (``ib_cov_report.py --check``, result line
``<config> coverage``). ``cg_dbg`` (``ib_dbg_cov``) samples the debug unit through the probe
interface every core cycle; besides it the debug tests count what they must hit (trigger halts
and breakpoint records per kind, a hit in slot 1, halts at slot 1 of a pair, NMIs held during
halts and steps, halts per program) and fail when a count is not reached.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Covergroup
     - Bins
   * - ``cg_pair``
     - the 35 class pairs (slot 0, slot 1) the pairing rules allow, retired in one cycle: ALU with
       ALU, branch, jump, load, store, multiply, divide; branch with ALU, load, store, multiply;
       jump with ALU, load, store, multiply; load with ALU, branch, jump, multiply, divide; store
       with ALU, branch, jump, multiply, divide; multiply with ALU, branch, jump, load, store;
       divide with ALU, branch, jump, load, store. Illegal (a hit stops the test): branch +
       divide and jump + divide, since a divide is not paired behind a control transfer or a
       predicted-taken slot 0
   * - ``cg_hazard``
     - RAW distance 0, 1, 2, 3 instructions x producer ALU, jump link, load, multiply, divide,
       CSR (24)
   * - ``cg_fwd``
     - forwarding source ME slot 0, ME slot 1, WB slot 0, WB slot 1, register file x consumer
       slot 0, 1 (10)
   * - ``cg_branch``
     - conditional branch taken or not x forward or backward target; x redirect or not; x slot
       0 or 1
   * - ``cg_trap``
     - instruction access fault in slot 0 and slot 1, illegal instruction in slot 0 and 1,
       breakpoint (slot 0), load and store misaligned and access fault in slot 0 and 1, ECALL
       from U and from M mode (slot 0)
   * - ``cg_rvc``
     - compressed or not x slot 0, 1
   * - ``cg_sys``
     - AMO, LR, SC success, SC failure; NMI taken at the instruction after a device access, after
       an AMO (it waited for the performed access), elsewhere. Ignored bins until the interrupt
       controller and the PMP checks are in the RTL: external interrupt, nested external
       interrupt, interrupt ending WFI, U-mode fetch, load and store access faults, MPRV
   * - ``cg_lsu_dc``
     - AXI-memory loads against the instruction retired before them (program order): a load
       whose base register is the previous AXI-memory load's destination (chain) and any other
       load behind an AXI-memory load, each retired within two cycles of it (a chain of hits:
       the load-use distance) or eight or more cycles later (4); a load of the word the previous
       store wrote, all its bytes written by it or only some (2); a load retired in one cycle
       with a divide, either slot; a load of the word of the AMO, LR or SC before it; a load of
       the block of the ``cbo.*`` before it; a load retired at a pc before which an interrupt
       was taken (10 in all; ``dc_lsu`` and ``dc_lsu_irq`` hit them)
   * - ``cg_smepmp``
     - under mseccfg.MML, the L/R/W/X encoding of the entry deciding an access (16) x privilege
       (M, U) x access kind (load, store or AMO, fetch), allowed or denied: 96 bins, index
       6 * LRWX + 3 * U + kind (``ib_smepmp_cov``, from the reference model's state before the
       record)
   * - ``cg_smepmp_nomatch``
     - an access no entry matches, M-mode: under MML a load and a store retired and a fetch
       denied; under MMWP a load and a store denied
   * - ``cg_ifetch``
     - events of the AXI instruction master seen by ``ib_ifetch_monitor``: line fill, uncached
       transfer from the AXI device region, uncached transfer from AXI memory (I-cache
       disabled), error on the critical beat, error on a later beat, a response before that of
       an older read of another ID (reordering), two or more reads outstanding, expiry, first
       beat in the cycle the counter expires, late response ended
   * - ``cg_fp_op``, ``cg_fp_rm``, ``cg_fp_cls``, ``cg_fp_flag``, ``cg_fp_pipe`` (ftl only)
     - the 24 FP-unit operations; operation x rounding mode for the 13 that round (65);
       operation x class of the first FP operand (zero, subnormal, normal, infinity, quiet NaN,
       signalling NaN) for the 21 with an FP first operand (126); operation x each flag it can
       raise (44); pipeline events: FP op in slot 0 and in slot 1 of a pair, paired with FLW or
       FSW, FP-to-FP, FP-to-integer, load-to-FP and FP-to-store dependences within 3, an
       fflags/frm/fcsr access within 3 of an FP op, an F instruction trapped illegal, an
       interrupt with completion records owed, a completion record behind a younger retirement
       (11; a record in its retirement cycle is an ignored bin: the core never reports one
       then). Sampled by ``ib_fp_cov`` (:doc:`verification`)
   * - ``cg_dbg``
     - halt cause EBREAK, trigger, halt request, step, halt on reset (5); abstract command kind
       at the engine's start: GPR read, GPR write, CSR read, CSR write, memory read and memory
       write of 8, 16 and 32 bits (10); ABSSTATUS.ERR 0 at the end of a command without an
       error, 1 to 5 when ERR becomes that code (6); trigger kind exec, load, store x action
       breakpoint exception, halt x WB slot 0, 1 of the stopped instruction (12). Ignored bins
       (no directed test hits them; pair cases in ``dbg_trig`` are planned): load and store x
       breakpoint exception x slot 1
   * - ``cg_trace``
     - packet kinds: SYNC start and periodic, BMAP, JUMP short and long, RET short and long,
       TRAP exception, interrupt and NMI, PRIV, HALT, RESUME, OVERFLOW, GAP filter, stop
       trigger, flush, disable and core reset (19); filter hits: a record kept by an include
       range and removed by an exclude range for ranges 0 and 1, removed by the privilege filter
       in M and in U mode, a trace-start and a trace-stop chain fired, a record not traced
       before the start (9); an OVERFLOW followed by matched events, the buffer stopped full, a
       wrapped buffer decoded (3); read-out over APB after and while tracing, through the
       core-local page after and while tracing (4). Sampled by the trace checks after each
       decoded window (``ib_trace_cov``). Ignored bins until a run of this source hits them
       (:doc:`known_issues`)
