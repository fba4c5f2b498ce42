Known issues
============

Every failing test, missed target, feature not yet built and known weakness, a line each with its
reason. The README's list is this one.

Failing tests and missed targets
--------------------------------

* ``branch_perf`` (ftl) fails: it measures 4.52 cycles per mispredict against the four-cycle
  target. The redirect brings every mispredicted branch's target into EX four cycles later, as
  specified (the target retires five cycles after the branch); the extra cycle comes when the
  successor sits at halfword 1 or 3 of its 64-bit fetch block, so the first block after the
  redirect gives decode one instruction instead of two. Fetching both banks' blocks on a
  redirect would remove it; not done. The test stays in the suite and is listed in
  ``TB_KNOWN_FAIL`` of ``dv/tb.mk``, so ``make test-top`` prints it as KNOWN-FAIL.
* ``branch_perf`` in channel prints its figures without checking them: the 64-entry gshare does
  not learn the benchmark's reference pattern, so the mispredict cost is not measurable there.

Features not built
------------------

* I-cache and the AXI4 instruction master: a fetch outside the ITCM completes with a bus error
  and the instruction carries an instruction access fault. The master never requests.
* D-cache, the uncached path and the AXI4 data master: loads from AXI memory take a load access
  fault, stores to AXI memory a store access fault; accesses to the AXI device region answer an
  error (access fault). The master never requests. Zicbom operations are no-operations.
* Interrupt controller and machine timer: ``irq_i`` is not used, no maskable interrupt is raised,
  ``time`` reads zero. The interrupt-latency target (20 cycles) is not measured. The core has the
  acknowledge outputs the controller will use.
* Core-local registers (interrupt controller, timer, fault collector, TCM and scrubber
  configuration): accesses answer an error (access fault). The TCM starvation limit is its reset
  value from the configuration.
* Run-control debug: the APB port completes every access with PSLVERR; no halt, step or
  abstract access; EBREAK always traps.
* Fault collector and watchdogs: error events of the TCMs are produced but not logged; the
  peripheral-port timeout completes the access with an error but raises no NMI; there is no
  AXI timeout, retire watchdog or windowed watchdog; ``fault_o``, ``safe_state_o`` and
  ``reset_req_o`` stay low.
* PMP: the CSRs hold their values; no access is checked.
* TCM background scrubber and the write-back of a corrected word: a single-bit error is
  corrected in the read data only.
* WFI retires as a no-operation.

Weaknesses
----------

* Planted faults that the top-level tests miss (see :doc:`mutants`): taking an NMI before an
  already performed device access or AMO (no test drives the NMI input during device accesses
  or AMOs); reserved SYSTEM encodings decoded as legal (no test executes them); predictor
  training and history faults that only cost cycles (``branch_perf`` does not bound the
  mispredicts of its learnable loop). One further survivor is argued equivalent, not proved.
* The random instruction stream generates no AMO, LR/SC or NMI; those are covered by directed
  programs only.

* Return-stack entries overwritten on a wrong path are not restored, only the pointer.
* Timing at 425 MHz is met after synthesis only (ideal clocks, no wires; ``make synth``, see
  :doc:`implementation`); no layout has been run (``make pnr`` is written, not run). The
  channel configuration is likely above the 40,000 cells where the layout goes unit by unit,
  and a synthesis that keeps the unit boundaries failed on paths that cross units
  combinationally (``fetch_enable_i`` into the F1 lookup, -241 ps; the commit redirect through
  fetch restart into the ITCM arbitration, -112 ps).
* The stages coverage, formal, mutants (30 planted faults) and the layout (``make pnr``) are not
  part of CI yet; the formal proofs of the FIFO and arbiters run with ``make formal``.
