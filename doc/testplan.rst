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
``cg_branch``, ``cg_trap``, ``cg_rvc``), the protocol checkers of ``ib_top_bind`` and the checks
of the scoreboards.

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
     - random against alternating directions, same instructions; mispredicts from
       mhpmcounter3; predictor-defeat check (25..75% mispredicted)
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
     - ``ecc_single`` (raw code words with one flipped bit by the backdoor loader)
     - load result correct, word rewritten, event logged
     - not built
   * - Double-bit error: precise load access fault; SLVERR on the slave port
     - ``ecc_double``
     - mcause 5 with mtval; RRESP SLVERR; memory unchanged
     - not built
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
   * - AXI4 instruction and data masters: bursts, four outstanding reads, SLVERR, DECERR
     - agents self-test (``ib_agent_tb``); top-level tests with the caches
     - ``ib_axi_sva`` on ``m_axi_i`` and ``m_axi_d`` (idle today: checked for no request)
     - not built (caches); agents run
   * - APB4 debug port
     - ``idle`` (every access completes with PSLVERR while the debug unit is not built)
     - ``ib_apb_sva``
     - run (protocol); debug functions not built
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
       mispredict
     - ``prog:calls`` (recursion deeper than the return stack, calls on mispredicted paths),
       ``branch_perf``, ``rand``
     - ``cg_branch`` (direction, target direction, redirect, slot)
     - run
   * - Decode: RV32IMAC, Zba, Zbb, Zbs, Zbkb, Zicond, Zicsr, Zifencei, Zicbom; illegal
       encodings
     - ``prog:isa_alu``, ``prog:rvc``, ``prog:traps``, ``rand``
     - model scoreboard; ``cg_trap`` illegal
     - run
   * - Pairing rules: one memory operation, one multiply/divide, one control transfer,
       serializing instructions alone, intra-pair RAW
     - ``rand`` (pairing patterns), ``pipe_perf``, all programs
     - scoreboard pairing check on every pair retired together; ``cg_pair``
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
   * - DMA write into a reserved granule between LR and SC
     - ``lr_sc_dma``
     - SC fails
     - planned
   * - CSRs, M and U mode, counters, mcountinhibit, mcounteren, mtvec direct and vectored
     - ``prog:csr_priv``, ``prog:traps``, ``rand`` (CSR segments)
     - model scoreboard
     - run
   * - Precise synchronous exceptions from either slot
     - ``prog:traps``, ``rand``
     - ``cg_trap`` (cause and slot)
     - run
   * - PMP (TOR, NA4, NAPOT, lock, U-mode default deny)
     - ``pmp``
     - model with PMP
     - not built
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
     - ``ecc_single``, ``ecc_double``
     - 
     - not built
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
   * - Corner cases: interrupt while the older instruction of a pair faults and the younger is
       a store; dirty eviction racing a clean-by-address; double-bit error on a wrong-path
       fetch; late AXI response in the cycle its timeout fires
     - ``corner_*``
     - 
     - not built
