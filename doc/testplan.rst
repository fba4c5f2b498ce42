Test plan
=========

Every feature of the requirements with the tests that check it and their cover points. Tests
named ``prog:<name>`` run the program ``dv/tests/cases/<name>`` under the reference-model
scoreboard; the other tests are classes in ``dv/tests`` (see :doc:`verification`). All
top-level tests run in both configurations unless noted; ``make test-top`` runs them. Status:
**run** (the test exists and runs in ``make test-top``; see :doc:`known_issues` for those that
fail), **not built** (the RTL of the feature is not built yet; the test is planned), **planned**
(the RTL exists, the test is not written yet).

Cover points are the covergroups of ``ib_coverage`` (``cg_pair``, ``cg_hazard``, ``cg_fwd``,
``cg_branch``, ``cg_trap``, ``cg_rvc``; their bins are listed under Cover points below), the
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
       direction, slot and successor offset. Target checked in ftl, printed in channel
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
   * - Interrupt reaches its handler within 20 cycles; preemption by a higher priority
     - ``irq_latency``
     - rising edge at ``ib_top`` to retirement of the handler's first instruction
     - not built
   * - Single-bit TCM or D-cache error corrected in line and scrubbed
     - ``ecc`` (program ``ecc``: load, AMO, byte store, fetch; AXI read and partial write; one
       flipped bit planted by backdoor), ``scrub``; TCM unit bench (write-back modelled)
     - results checked by the model; stored word clean afterwards; corrected event per word
     - run (TCM; D-cache not built)
   * - Double-bit error: precise load access fault; SLVERR on the slave port
     - ``ecc`` (load, LR, AMO, fetch, AXI read, AXI and store-buffer merges)
     - faults accepted by the model only at the planted words, mtval checked by the program;
       RRESP/BRESP SLVERR; merged words unchanged; uncorrected, fatal and latent events
     - run
   * - AXI response missing past its timeout: error, NMI within timeout + 16 cycles
     - ``axi_timeout`` (memory-model slave with a dropped burst)
     - NMI trap entry cycle
     - not built
   * - Every fault logged with address, syndrome and source
     - ``fault_log``
     - log records against the injected faults
     - not built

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
     - run (the NMI of the fault collector: not built)
   * - AXI4 instruction and data masters: bursts, four outstanding reads, SLVERR, DECERR
     - agents self-test (``ib_agent_tb``); top-level tests with the caches
     - ``ib_axi_sva`` on ``m_axi_i`` and ``m_axi_d`` (idle today: checked for no request)
     - not built (caches); agents run
   * - APB4 debug port
     - ``idle`` (unmapped offsets answer PSLVERR); ``dbg_regs`` (register map, PSLVERR cases,
       accesses during a core reset, halt-on-reset); ``dbg_halt`` (halt and resume under a
       program with the scoreboard); ``dbg_step`` (single step: traps, compressed code,
       interrupts with STEPIE at random);
       ``dbg_ebreak`` (EBREAK into debug mode)
     - ``ib_apb_sva``; assertions of ``ib_dbg_apb``, ``ib_dbg_regs``, ``ib_dbg_core``
     - run; abstract commands and triggers not built
   * - Interrupt and NMI inputs
     - ``irq_latency``, ``nmi``
     - ``ib_sig_sva`` (no X)
     - not built
   * - Fault, safe-state and reset-request outputs
     - ``idle`` (low while no fault); fault tests
     - ``ib_sig_sva``
     - run (idle); not built (fault collector)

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
       restore, 13 with it, ftl), ``branch_perf``, ``rand``
     - ``cg_branch`` (direction, target direction, redirect, slot)
     - run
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
   * - LR/SC, AMOs on DTCM, AMO outside DTCM faults, FENCE, FENCE.I
     - ``prog:atomics``, ``prog:impl_faults``
     - model scoreboard
     - run
   * - DMA write into a reserved granule between LR and SC (requirements' corner case)
     - ``lr_sc_dma`` (program ``lr_sc_dma``; DMA write on the LR's retirement, SC after its B
       response)
     - DMA writes applied to the model when they reach the TCM (``ib_dma_write_monitor``); SC
       fails after a write to another word of the granule and to the reserved word, succeeds
       after a write to the next granule; model, retirement port and program agree
     - run
   * - CSRs, M and U mode, counters, mcountinhibit, mcounteren, mtvec direct and vectored
     - ``prog:csr_priv``, ``prog:traps``, ``rand`` (CSR segments)
     - model scoreboard
     - run
   * - Precise synchronous exceptions from either slot, including an instruction access fault
       in slot 1 (32-bit instruction whose second half lies past the ITCM end)
     - ``prog:traps``, ``rand`` (fetch-fault stub at the ITCM end)
     - ``cg_trap`` (cause and slot)
     - run
   * - PMP (TOR, NA4, NAPOT, lock, U-mode default deny)
     - ``prog:pmp`` (match types, modes, NAPOT 8 B to 4 GiB, TOR with entry 0, boundaries of
       data and of fetches across granules and blocks, AMO/LR/SC, locks), ``prog:pmp_mprv``,
       ``rand_pmp``
     - model with PMP; cause, mtval and trap counts in the programs
     - run
   * - I-cache, D-cache (refill, write-back, maintenance operations, parity and SECDED)
     - cache tests
     - AXI masters under ``ib_axi_sva``
     - not built
   * - TCM controller: SECDED encoding, banking, arbitration, read-modify-write, starvation
       counter
     - ``dma_tput`` (backdoor decode of DMA-written words), ``dma_wait``, all programs (byte and
       halfword stores)
     - ``ib_dtcm_wait_monitor``
     - run (the unit's own testbench is in ``dv/tcm``)
   * - Scrubber, ECC recovery
     - ``scrub`` (planted errors in both TCMs, DMA stream and core traffic), ``ecc``; TCM unit
       bench (write-back register, injection port)
     - planted errors found within the first pass and corrected; scrub counters; core DTCM
       wait with DMA and scrubbing
     - run
   * - Interrupt controller, machine timer, NMI, debug, fault collector, watchdogs
     - ``irq_latency``, ``nmi``, ``debug``, ``fault_log``
     - 
     - not built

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
       bursts queued across the reset)
     - program and DMA complete under both scoreboards
     - run
   * - Backpressure and errors
     - ``reset_traffic``, ``axi_load``, ``prog:periph``, agents self-test
     - protocol checkers, scoreboards
     - run
   * - Constrained-random instruction streams
     - ``rand`` (four profiles), ``reset_traffic``, ``dma_wait``
     - model scoreboard; all covergroups
     - run
   * - ISA simulator commit-trace comparison
     - ``test-top-spike``: every program except ``periph`` and ``impl_faults`` (ftl images)
     - ``ib_spike_cmp.py``
     - run
   * - Core loads racing DMA writes into the DTCM
     - ``dma_wait``, ``reset_traffic``, ``lr_sc_dma``
     - DMA writes reach the model in the cycle the TCM takes them, before that cycle's checks
     - run
   * - Corner case: a DMA write to a reserved DTCM line between LR and SC
     - ``lr_sc_dma``
     - see the LR/SC row above
     - run
   * - Corner case: a late response arriving in the same cycle its timeout fires
     - ``periph_timeout`` (peripheral port: response in the expiry cycle, and one cycle after);
       AXI masters: ``axi_timeout``
     - normal response in the expiry cycle, access fault one cycle later
     - run (peripheral port); not built (AXI timeouts)
   * - Corner cases: interrupt while the older instruction of a pair faults and the younger is
       a store; dirty eviction racing a clean-by-address
     - ``corner_*``
     - 
     - not built
   * - Corner case: a double-bit error on a wrong-path fetch, which must not trap
     - ``ecc`` (``wp_bad``: code after a jump that misses the branch target buffer)
     - no trap (model); latent ITCM event at the word
     - run

Cover points
------------

The covergroups of ``ib_coverage`` sample the retired stream of every top-level test. Every bin
below belongs to built RTL and must be hit in each configuration by ``make test-top``, which
fails otherwise and names the bins not hit (``ib_cov_report.py --check``, result line
``<config> coverage``). Cover points of features not built (interrupts, NMI, debug, caches, PMP,
ECC recovery, fault collector) have no covergroup yet; they are listed with those features
above.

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
