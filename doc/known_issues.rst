Known issues
============

Every failing test, missed target, feature not yet built and known weakness, a line each with its
reason. The README's list is this one. Tests listed in ``TB_KNOWN_FAIL`` of ``dv/tb.mk`` run in
``make test-top`` and print KNOWN-FAIL without failing the suite.

Failing tests and missed targets
--------------------------------

* ``axi-branch_perf`` (ftl) fails: 4.490 cycles per mispredict with the code in AXI memory,
  against the four-cycle target (``make test-top-ftl-axi-branch_perf``); from the ITCM the same
  benchmark measures 3.996 (``branch_perf``, passes). The benchmark's not-taken successor is in the
  last 64-bit block of its 32-byte line; the I-cache reads one set per cycle from single-port
  arrays, so it grants the double-width fetch of a restart one block only. Removing this needs
  the I-cache arrays split by set parity (adjacent lines in different RAMs) and a response whose
  second block may come later; not done. Second attempt at this target: the miss is listed here
  with its best figure. Listed in ``TB_KNOWN_FAIL``.
* The ITCM mispredict figure has little margin (3.996 against 4): the taken mispredicts of the
  benchmark's inner ``bnez`` (10 per run, successor at halfword 1 of its block) still cost five
  cycles, not analysed; a change in pairing or layout of the benchmark can move it over 4.
* ``branch_perf`` in channel prints its figures without checking them: the 64-entry gshare does
  not learn the benchmark's reference pattern, so the mispredict cost is not measurable there.
* Core clock with the unit hierarchy kept (``make synth-hier``, ftl, before placement): worst
  setup slack -931.2 ps at the slow corner (304.5 MHz on register-to-register paths): the D-cache
  response valid (from the R channel and from the lookup) runs through the ME stall, the EX
  advance and the LSU's EX request into the ITCM arbitration and the AXI slave's state in one
  cycle (:doc:`implementation`). First measurement with the caches; not fixed.
  The flat synthesis (``make synth``) of the same source meets 425 MHz before placement (+114.0
  ps).
  No layout has been run (``make pnr`` is written, not run).

Features not built
------------------

* Run-control debug: abstract register and memory access and the four triggers are specified in
  :doc:`debug` and not built; their offsets answer PSLVERR. Halt, resume, single step,
  halt-on-reset and EBREAK into debug mode are built.
* A unit testbench of the I-cache or the D-cache alone; formal proofs of their control and of
  ``ib_axi_id_timeout`` (SVA only).
* The stages coverage, formal, mutants (30 planted faults) and the layout (``make pnr``) are not
  part of CI yet; the formal proofs of the FIFO and arbiters run with ``make formal``.

Weaknesses
----------

Core and fetch

* Return-stack entries overwritten on a wrong path are not restored, only the pointer (the
  commit redirect and the EX mispredict restore the pointer and the history).
* Planted faults that the top-level tests miss (see :doc:`mutants`): reserved SYSTEM encodings
  decoded as legal (no test executes them); predictor training and history faults that only
  cost cycles. One further survivor is argued equivalent, not proved.
* ``mcycle`` and the event counters do not count while WFI gates the core clock.

Caches and AXI masters

* PMP and fetch: the I-cache issues reads (uncached from the AXI device region too) for fetches
  the PMP denies or that lie on a wrong path; the PMP result is applied to the fetched block in
  F2, after the bus read. Fetch from the device region is speculative.
* D-cache: a wrong-path load may still start a refill (a miss allocates before the load's
  branch resolves); a bus error on that refill is reported by the data master (event, no trap).
* D-cache: an uncached read of AXI memory (cache disabled) waits until its load is the oldest;
  an interrupt taken before the load commits makes it read again.
* D-cache: after a write timeout the next write on the same ID waits for the late B
  (quarantine); a slave that never answers stops the write-backs (the NMI reports it).
* D-cache: a waiting read replays conservatively; the write-back buffer holds one line and the
  write channel one transaction at a time.
* D-cache: the completion of a timed-out write with W beats still owed is not exercised by any
  test (``fault_axi_d`` times out B with the W beats accepted); the injection hooks are tested
  on a store hit's word and a fill's tag, not on a fill, scrub or AMO word.
* D-cache: a tag parity error on a dirty line invalidates it (fatal event) and its address is
  lost, so a reservation on it is not cleared by address; with the cache disabled, uncached
  reads do not see dirty data still in the cache (software cleans before disabling).
* The store-buffer drain carries ``user = 0`` (AxPROT[0]); stores are PMP-checked before they
  enter the buffer.
* An I-cache fill buffer whose ID is quarantined after a timeout is unusable until the late
  response ends; four hung reads stop I-cache misses until the fault collector's NMI redirects
  fetch.

Debug

* The APB port has no timeout of its own: an access that has started crossing waits for the
  core-domain answer, which needs the free-running core clock.
* Not tested: STOPCOUNT (counters are not readable over APB without abstract commands), EBREAK
  from U-mode, NMI held off while halted or stepping, a resume from a DPC the debugger changed,
  clock ratios other than 100 MHz against 425 MHz, halts under the random instruction streams;
  no debug cover points.

TCMs, PMP, interrupts, fault collector

* ITCM double read after a fetch restart: a read-ahead word whose error event collides with
  another event in the same cycle is not reported (it ranks lowest; the lost-event flag is
  set), and a single-bit error of it is corrected without its event; a double read whose first
  block is not granted reads the other bank for nothing.
* A TCM write-back of a corrected word is cancelled by any write to its 64-bit word and dropped
  when its bank's register is full; those errors wait for the scrubber's next pass. The scrubber
  uses idle bank cycles only and has no forward-progress bound under a requester that takes a
  bank every cycle.
* The core-local page reads of the TCM page are checked only by its unit bench; the reference
  model does not predict core-local access faults (unmapped offsets).
* Interrupt service rate: a take with the handler of ``irq_rand`` costs about 75 cycles (entry,
  the claim read and five serializing CSR writes), so requests arriving faster starve the
  interrupted program: at request rates of one per 25 and 32 cycles (``irq_rand``'s densest
  profile before) the ftl program retired only handler code for over a million cycles, every
  take matching the model. The profile now runs at one per 40 cycles; a core-side measure
  (cheaper CSR writes in handlers) is not made.
* Interrupt latency margin is one cycle (worst 19 of 20); a device slower than the peripheral
  port's single-cycle response adds its response time. A level source can be taken up to two
  cycles after its synchronized level drops (a spurious entry, as :doc:`irq` states); more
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
  counts one per lost-event pulse.
* Modules past the 600-line guideline: ``ib_tcm_ctrl`` (724 lines with comments and
  assertions) and ``ib_lsu``.
