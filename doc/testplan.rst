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
     - ``pmp``
     - model with PMP
     - not built
   * - I-cache, D-cache (refill, write-back, maintenance operations, parity and SECDED)
     - cache tests
     - AXI masters under ``ib_axi_sva``
     - not built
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
     - run (``dc_rand`` fails: :doc:`known_issues`)
   * - Zicbom by address and whole-cache clean, invalidate and flush (``mcachectl``, DC_BUSY);
       ``menvcfg.CBIE``/``CBCFE`` in U-mode; software coherence with DMA
     - ``dc_maint`` (program ``dc_maint``), ``dc_envcfg``
     - AXI memory contents and write bursts per line at each synchronization point: a clean
       writes a dirty line once and a clean line never, a flush writes it, an invalidate drops
       dirty data, the whole-cache operations likewise; data written behind the cache after an
       invalidate or flush is read back; every retired ``cbo.clean``/``cbo.flush`` of AXI
       memory is checked against memory; illegal-instruction traps from ``menvcfg``
     - run
   * - LR/SC reservation on a D-cache line: cleared by eviction and maintenance, kept by the
       hart's own stores and AMOs
     - ``dc_resv``
     - model scoreboard; SC results checked by the program
     - run
   * - Corner case: a dirty eviction racing a clean-by-address of the same line; accesses and
       operations on a line in the write-back buffer
     - ``dc_evict`` (twelve sets, six variants, slow write channel)
     - every line read back; memory equals the model; one write burst per dirty line (a second
       one only with new data)
     - run (the pseudo-LRU victim decides whether the operation meets the write-back buffer;
       not counted)
   * - SLVERR and DECERR on every data path: refill (critical and later beat), AMO refill,
       uncached load, device load and store, write-back, refill for a store, uncached store
     - ``dc_err`` (one error rule per case)
     - precise faults accepted only at the access whose burst got the error (mcause, mtval by
       the program); every rule used; data-master error events (source, kind, class, line)
     - run (fails: :doc:`known_issues`)
   * - D-cache SECDED single and double errors, tag parity (clean and dirty lines)
     - ``dc_ecc`` (bits flipped in the RAM models through ``ib_dc_bd_if``)
     - corrected data and scrub, precise fault, refetch; one D-cache error event per case with
       kind and class
     - run (fails: :doc:`known_issues`)
   * - AXI data-master timeout per ID
     - ``dc_err`` extension with drop rules of the memory model (planned)
     - 
     - not built (the timeout cell is not connected)
   * - D-cache latencies: hit (a DTCM load's latency), miss at a fixed memory latency,
       hits under a miss; FTL kernel with its data in AXI memory (warm)
     - ``dc_perf`` (memory latency 20), ``dc_ftl_ipc``
     - hit chain cycles equal the DTCM chain's; hits after a miss not held by the fill;
       figures printed
     - run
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
       a store; dirty eviction racing a clean-by-address; double-bit error on a wrong-path
       fetch
     - ``corner_*``
     - 
     - not built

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
