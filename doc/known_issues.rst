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
* ``irq_rand`` (ftl) fails: a generated program does not finish within the test's watchdog of
  1.5 M cycles (``make test-top-ftl-irq_rand``: program 2, 630,612 instructions and 20,072
  interrupts taken). Run by hand with three other seeds, two fail the same way in the
  vectored nesting profile at the default request rate, with nearly the same counts (about
  22,900 takes at 26 instructions a take: nothing but handler code retires), which points to a
  take repeated without end rather than to random overload; every take matched the
  interrupt-controller model. Not analysed further. Listed in ``TB_KNOWN_FAIL``; the channel run
  passes.
* ``branch_perf`` in channel prints its figures without checking them: the 64-entry gshare does
  not learn the benchmark's reference pattern, so the mispredict cost is not measurable there.
* Core clock with the unit hierarchy kept (``make synth-hier``, ftl, before placement): missed,
  worst setup slack -586.4 ps at the slow corner (340.2 MHz), 2626 failing endpoints, all but 39
  on one chain: the registered commit redirect qualifies the EX redirect, the decode flush and
  the decode redirect in series, the fetch unit's restart decides the F1 request, and the F1
  next-pc selection drives the I-cache and ITCM RAM addresses (:doc:`implementation`). The other
  39 run from the PMP entry registers into the D-cache lookup enable (-126.3 ps). Second attempt
  at this target: the first run measured -931.2 ps and an intermediate source -504.7 ps (best
  worst slack; the final source has a quarter of its failing endpoints and of its TNS). Decoding
  the redirect levels in parallel in fetch and duplicating the redirect valid per destination
  are the changes these paths call for; not made. The flat synthesis of the same source
  (``make synth``) meets 425 MHz before placement (+9.3 ps).
  No layout has been run (``make pnr`` is written, not run).

Features not built
------------------

* A unit testbench of the I-cache alone; formal proofs of their control and of
  ``ib_axi_id_timeout`` (SVA only).
* The mutants stage (30 planted faults, :doc:`mutants`: 13 drawn and run, on an older source
  whose line numbers have moved) and the layout (``make pnr``) are not part of CI; CI runs lint,
  elab, test, coverage and formal.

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
* D-cache: ``dc_busy`` falls with the last step of a clean or flush walk, before the write-backs
  of the dirty lines its last steps found have been sent: in the unit bench (``make
  test-dcache``, seeds 1 and 2) bus writes went on up to 46 cycles after ``dc_busy`` fell
  (channel; 35 in ftl). A DMA master that polls DC_BUSY may read memory older than the clean.
  The specification says only that the bit is high while the walk runs. The core's own
  uncached reads and stores of such a line wait for its write-back (the bench disables the
  cache right after a clean walk and checks every read).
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
* Trigger compares and the second predictor read of the double-width fetch are timed only as
  part of the synthesis runs above.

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
* While a load to a TCM is held in EX its read is repeated every cycle (except during a drain
  wait): the fetch (ITCM, same bank), the AXI slave and the scrubber lose those bank cycles to
  it under the TCM's priorities and starvation counters; no measured figure changed. The
  dropped-read input of the TCM (no ECC action for a dropped read) is tied off in the TCM unit
  bench and exercised only at the top level.
* Modules past the guideline of about 600 lines of logic (lines that are neither blank nor
  comments): ``ib_complex`` (1084, mostly instance wiring), ``ib_dcache`` (910, mostly the wiring of
  its submodules), ``ib_dcache_ctrl`` (703), ``ib_core`` (700), ``ib_tcm_ctrl`` (633) and
  ``ib_icache`` (603).
