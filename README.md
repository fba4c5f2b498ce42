# Ibadan-CPU

A dual-issue, in-order, seven-stage RV32IMAC real-time core complex with Zba, Zbb, Zbs, Zbkb,
Zicond, Zicsr, Zifencei and Zicbom (and F in the ftl configuration), in hand-written
SystemVerilog, for the firmware of SSD controllers. Target: ASAP7, core clock 425 MHz.

```
                 +-------------------------------------------------------------+
 APB4 debug ---->| run-control debug (own clock domain)                        |
 irq_i, nmi_i -->| interrupt controller, machine timer                         |
                 | +------------------------ ib_core ------------------------+ |
                 | | F1 F2: fetch, branch prediction, PMP                    | |
                 | | DE IS: dual decode, pairing, scoreboard                 | |
                 | | EX ME WB: 2 ALU, MUL, DIV, LSU with PMP, commit, CSR    | |
                 | +---+------------------+------------------+-----------+---+ |
                 |     | fetch            | loads, drain     | device    |     |
                 |  +--v------+---------+ +-v------+---------+ +---------v---+ |
 AXI4 slave ---->|->| ITCM    | I-cache | | DTCM   | D-cache | | dev bridge, |-|--> peripheral
 (DMA)           |  | SECDED, |         | | SECDED,| SECDED, | | core-local  | |    port
                 |  | scrub   |         | | scrub  | MSHRs   | | registers   | |
                 |  +---------+----+----+ +--------+----+----+ +-------------+ |
                 |                 |                    |                      |
                 |   AXI4 instruction master    AXI4 data master               |--> m_axi_i, m_axi_d
                 |   fault collector, watchdogs, error injection               |--> fault, safe
                 +-------------------------------------------------------------+    state, reset
```

## Features (built)

- Seven-stage pipeline, two slots, in order: gshare, set-associative BTB and return stack looked
  up in F1, restored (history, return-stack pointer and top entry) on an EX mispredict and on a
  commit redirect; redirect valids registered once per destination and decoded in parallel in
  fetch; eight-halfword realignment
  buffer and six-entry instruction queue; dual decode with RVC expansion; pairing rules,
  scoreboard and forwarding from ME and WB of both pipes; two ALUs with Zba, Zbb, Zbs, Zbkb and
  Zicond; two-stage pipelined multiplier; early-out radix-2 divider; precise exceptions at WB
  across both slots; M and U modes; counters and eight event counters; Smrnmi NMI; retirement
  port; WFI with core clock gating.
- Load-store unit: alignment and region checks, store buffer with byte-wise forwarding, LR/SC
  reservation cleared by DMA writes and D-cache evictions, AMOs on the DTCM and on D-cache
  lines, fences (FENCE and FENCE.I also wait for the B of every posted uncached store), Zicbom
  with menvcfg.CBIE/CBCFE, device accesses when oldest; a TCM load held in EX keeps its bank
  read instead of repeating it.
- PMP: 16 regions (4 in channel), OFF, TOR, NA4 and NAPOT, R/W/X, lock, lowest match, U-mode
  default deny, 4-byte granularity, mstatus.MPRV/MPP; fetch checked per 4-byte granule in F1
  and applied in F2, data matched in EX and checked in ME; precise faults with mtval in either
  slot; Smepmp (mseccfg/mseccfgh with MML, MMWP and RLB, the machine-mode and shared-region
  rules of its truth table for fetch and data).
- I-cache: 32 KiB 4-way (4 KiB 2-way in channel), 32-byte lines, pseudo-LRU, tag and data
  parity with invalidate and refetch, hits with the ITCM's timing, tag initialization walk,
  critical-word-first WRAP fill streaming to fetch, four line fill buffers, next-line prefetch,
  invalidate-all, line invalidate and enable by CSR, FENCE.I, uncached fetch from the AXI
  device region; two tag copies and data in two halves, so a restart reads the last block of a
  line and the first of the next in one cycle (double grant), the lower block answered at hit
  latency on its own when the upper one misses; no bus read for a PMP-denied
  fetch (prefetch included); device fetches only when nothing older is in flight, one at a
  time.
- D-cache: 32 KiB 4-way (4 KiB 2-way in channel), 32-byte lines, write-back, write-allocate,
  pseudo-LRU, SECDED per word, tag parity, two MSHRs (one in channel) with critical-word-first
  refill, hit-under-miss and miss-under-miss, loads served from the fill buffer once their word
  has arrived, write-back buffer of two lines with two writes outstanding (one line in
  channel), Zicbom clean, flush and invalidate by address, whole-cache clean, invalidate and
  flush by CSR (DC_BUSY high until every write-back of the operation has its B; the walks
  visit only the sets with a dirty or valid way), FENCE.I clean,
  AMOs and LR/SC in the cache, uncached path (AXI device region; AXI memory while disabled or
  in a memory attribute region).
- Memory attribute regions (doc/registers.rst, page 5; 4 in ftl, 2 in channel): base, size and
  enable marking blocks of AXI memory non-cacheable; loads and stores there take the uncached
  path with the D-cache on, fetches read one block at a time without a line fill or prefetch;
  matched on registered addresses in the D-cache's L1 and the I-cache's L stage.
- AXI exclusive accesses on the data master (doc/dcache.rst): LR.W to non-cacheable AXI memory
  is an exclusive read, SC.W an exclusive write (EXOKAY success, OKAY failure), an AMO an
  exclusive read, the AMO ALU and an exclusive write repeated up to the retry limit
  (EXCL_RETRY), then a store/AMO access fault and an error event; failed exclusive writes
  counted in EXCL_FAILS.
- AXI4 instruction and data masters: 64-bit (32-bit in channel), 4-bit IDs, INCR and WRAP, up to
  four reads outstanding, responses reordered by ID, SLVERR and DECERR handling, per-ID timeout
  with quarantine of late responses.
- Fetch after a restart reads two 64-bit blocks at once (the two ITCM banks, or the I-cache's
  double grant) and looks both up in the predictor, so a target late in its block still gives decode a full pair.
- ITCM and DTCM: SECDED (39,32) per 32-bit word, two banks interleaved on 64-bit words,
  read-modify-write of partial writes, core priority with a starvation counter for the AXI
  slave, write-back of corrected words, background scrubber per TCM with its own starvation
  counter (a forward-progress bound), error injection; RAMs on ASAP7 fakeram macros through
  the RAM wrapper.
- AXI4 slave into both TCMs: INCR, WRAP and FIXED bursts, narrow transfers, IDs, DECERR and
  SLVERR, one beat per cycle; exclusive accesses (ARLOCK/AWLOCK) with an exclusive monitor per
  ID (4 in ftl, 2 in channel, IDs mapped by their low bits), 32-byte granule, the AXI4 burst
  rules, cleared by other IDs' writes and core stores; an exclusive write is decided with its
  first beat's TCM grant, with no core write to its region granted in between or in the same
  cycle (assertion `a_excl_atomic`).
- Interrupt controller: 64 sources (16 in channel), level or rising edge, 8 priority levels,
  registered selection tree, running level with an 8-entry nesting stack, vectored or direct
  entry; machine timer with prescaler, mtimecmp and MSIP.
- Fault collector: error events of every source, one event port per detector (no event of a
  cycle lost at its source), with class actions (NMI, fault output, safe state, reset
  request), a log queue with per-class counters and overflow, NMI cause,
  programmable AXI and peripheral timeouts, retire watchdog, windowed watchdog on its own clock,
  error-injection registers, locks.
- Run-control debug over APB4 in its own clock domain: halt, resume, single step, halt-on-reset,
  EBREAK into debug mode per privilege, counters stopped while halted; abstract commands while
  halted (GPR, CSR, PC and memory access of 8, 16 or 32 bits with auto-increment, run as short
  instruction sequences through the pipeline, so memory commands reach every region by the
  load-store unit's own paths, the D-cache coherently; errors in a sticky field); four triggers
  (execute address before execution, load and store address before the access; exact, mask,
  greater-or-equal and less-than matches, chained ranges, M and U enables; breakpoint exception
  or halt, precise in either slot of a pair); a timeout on the APB port (PSLVERR after 256 debug
  cycles without an answer).
- Instruction trace (`doc/trace.rst`): a branch-trace encoder on the retirement port (two
  records a cycle, never stalls the core; a full input FIFO drops and writes an overflow
  packet), sync, branch-map, indirect-jump, trap-return, trap, privilege, debug halt and resume
  and gap packets; two address ranges, an M/U filter and trace start/stop actions of the debug
  triggers; an 8 KiB trace buffer (1 KiB in channel), circular or stop-when-full, read through
  the APB debug port and the core-local page 0x2000_4000.
- Core-local register block (0x2000_0000: interrupt controller, timer, fault collector, TCM
  configuration, trace, memory attributes and the exclusive retry limit), register header and
  drivers in `sw/`.
- Split-lock pair `ib_top_ls` (doc/lockstep.rst): two shells, two core complexes and a lockstep
  unit; `ls_lock_i` selects split mode (two cores, hart IDs `hart_id_i` and `hart_id_i + 1`,
  the debug port's address bit 12 selects the complex) or lock mode (complex 1 runs complex 0's
  synchronized inputs delayed by `LsDelay` = 2 cycles; eight compare groups, payloads under
  their valids, registered compare; sticky `ls_err_o`, forced safe state, a fatal event to
  complex 0's fault collector; status on the lockstep page of the core-local block). Any reset
  of port set 0 reaches both complexes at once without a clock, only complex 1's release is
  delayed; the comparator self-test walks a forced difference across every bit of every group
  (707 cycles) at reset release and on request, the real compare running meanwhile.
- Single-precision floating point RV32F in ftl (doc/fpu.rst; channel has none): the FP unit
  `ib_fpu` (fused multiply-add pipe, five cycles, one op a cycle; radix-4 divide and square
  root, 16 cycles; conversions, moves, sign injection, min/max, compares and classification,
  two cycles; all rounding modes, subnormals in hardware, exact flags) beside the two integer
  pipes; F and the compressed FP loads and stores decoded in both slots, at most one FP-unit
  operation per pair, FP scoreboard with results that complete after commit, `fcsr`,
  `mstatus.FS`/`SD`, `misa.F`, FP fields on the retirement port and FP completion records,
  abstract debug access to f0-f31; `sw/include` has the FP CSR fields and a small FP driver.

- Coherent L1 interface (doc/coherence.rst): channels, transactions, MESI states, ordering,
  deadlock rules and races, with their encodings and payload structs. The D-cache speaks it
  (`ib_dcache_l1`: requests, request data, responses, completion acknowledges, a snoop port,
  Evicts of clean lines) with the four MESI line states (ReadShared, ReadUnique, CleanUnique);
  `ib_dside` bridges it to the AXI4 data master, exclusive variants included. The I-cache
  speaks it too (`ib_icache_l1`: ReadOnce line fills, ReadNoSnoop uncached fetches) and
  `ib_iside` bridges it to the AXI4 instruction master.

Built and tested as a unit, not yet in a top (Known issues):
- Shared L2 `ib_l2` (doc/l2.rst): inclusive of both D-caches, two banks by line address, a
  directory per line, a transaction table per bank, MSHRs toward one AXI4 master, a write-back
  buffer, back-invalidation, SECDED data, tags and directory, control by address and whole; 256 KiB
  8-way with ftl complexes, 32 KiB 4-way with channel ones; tested alone by `make test-l2`.
- Two-core cluster `ib_cluster` (doc/cluster.rst): two complexes (`InCluster`: their L1s'
  coherent channels as ports), the shared L2, a cluster register block (shared mtime, mtimecmp
  and MSIP per core, halt groups, L2 control, event counters) and a cluster fault collector;
  lint, elab, the cluster bench (`make test-cluster`: each core's reference model, a coherence
  checker and a model of the cluster page; coherent, non-cacheable, uncached and device
  accesses, the timer and MSIP, pin interrupts during coherent traffic, L2 control and
  counters, halt groups over the debug APB port, bus errors of the L2's line reads and
  write-backs, the L2's data and single-bit tag error injection, the cluster collector's log and
  NMI, a cluster reset under traffic; not AXI timeouts or DMA) and a smoke test
  (`make test-cluster-smoke`). Cluster targets: L2 hit and upgrade latency measured (the
  upgrade missed in channel), streaming missed, two-core IPC met (table below).

What is not built yet is listed under Known issues below.

## Configurations

| field | ftl (main) | channel |
|---|---|---|
| AXI data width | 64 | 32 |
| I-cache / D-cache | 32 KiB 4-way / 32 KiB 4-way | 4 KiB 2-way / 4 KiB 2-way |
| ITCM / DTCM | 128 KiB each | 8 KiB each |
| PMP regions | 16 | 4 |
| interrupt sources | 64 | 16 |
| gshare / BTB / return stack | 1024 / 64 / 4 | 64 / 8 / 2 |
| store buffer / D-cache MSHRs | 4 / 2 | 2 / 1 |

`ib_top` takes `parameter ib_pkg::ib_cfg_t Cfg`; the default is ftl, or channel with the define
`IB_CFG_CHANNEL`. It is a shell (reset and input synchronizers, debug APB domain, windowed
watchdog) around the core complex `ib_complex`, which runs on the core clock alone.

## Measured results

All in core cycles at the top level, ftl unless noted, from `make test` (the top-level part is
`make test-top`; one test is `make test-top-<cfg>-<test>`); the targets are the requirements'
figures.

| figure | target | measured | make target |
|---|---|---|---|
| FTL kernel IPC, code in ITCM, data in DTCM (ftl / channel) | >= 1.25 | 1.508 / 1.373 | `make test-top` (`ftl_ipc`) |
| FTL kernel IPC, code in AXI memory through the I-cache, warm (ftl / channel) | - | 1.531 / 1.454 | `make test-top` (`axi-ftl_ipc`) |
| FTL kernel IPC, data in AXI memory through the D-cache, warm (ftl / channel) | - | 1.482 / 0.519 (the channel D-cache, 4 KiB, is smaller than the kernel's mapping table) | `make test-top` (`dc_ftl_ipc`) |
| FTL kernel IPC with the instruction trace on (ftl / channel) | the same as with it off | 1.508 / 1.373, the same as off (54,503 / 6,523 instructions in 36,144 / 4,752 cycles either way) | `make test-top` (`trace_ftl_ipc`) |
| trace bandwidth of the FTL kernel (ftl / channel) | - | 0.082 / 0.064 bits per retired instruction (139 / 13 buffer words) | `make test-top` (`trace_ftl_ipc`) |
| predicted-taken branch, ITCM (ftl / channel) | <= 1 bubble | 0.391 / 0.453 bubbles | `make test-top` (`branch_perf`) |
| predicted-taken branch, I-cache (ftl / channel) | <= 1 bubble | 0.422 / 0.500 bubbles (ftl 0.418 before this work's merges) (channel measured 0.289 before the I-cache's double grant; from the ITCM it is 0.453; the change is not analysed) | `make test-top` (`axi-branch_perf`) |
| mispredict, ITCM (ftl / channel) | <= 4 cycles | 3.992 cycles (ftl, the test's figure from the random and alternating runs); per mispredict from the retirement trace (branch to successor, less the branch's redirect cycle): worst 4, mean 4.000 over 289 mispredicts (ftl); worst 4, mean 4.000 over 507 (channel) | `make test-top` (`branch_perf`) |
| return-stack restore: returns mispredicted behind mispredicted branches (call loop, ftl / channel) | - | 0 of 1024 returns behind 256 mispredicted branches / 30 of 1024 behind 347 (checked: at most one in eight) | `make test-top` (`branch_perf`) |
| mispredict, I-cache (ftl / channel) | <= 4 cycles | 3.992 cycles (ftl); per mispredict worst 4, mean 4.000 over 290 (ftl); worst 4, mean 4.000 over 507 (channel, printed) | `make test-top` (`axi-branch_perf`) |
| DMA into DTCM, 64-bit, core idle | >= 0.9 beats/cycle | 1.000 (4096 beats in 4097 cycles) | `make test-top` (`dma_tput`) |
| AXI slave exclusive accesses: random exclusive and normal reads and writes from 16 IDs into DTCM and ITCM, each answer against a reference monitor (ftl / channel) | - | 3,000 operations each; 281 / 217 exclusive writes EXOKAY, OKAY after clears by normal writes, exclusive writes and monitor replacement, violating bursts | `make test-top` (`axi_excl`) |
| DMA into DTCM, 64-bit, core stalling TCM loads in EX (back-to-back divides and device accesses) | >= 0.9 beats/cycle | 0.974 beats/cycle (0.541 while a held load repeated its bank read; channel 0.974 on its 32-bit port) | `make test-top` (`dma_hold`) |
| core DTCM wait under DMA (random program; with both scrubbers running) | <= 4 cycles | 2; 0 | `make test-top` (`dma_wait`; `scrub`) |
| scrub read wait under a DMA stream taking its bank every cycle (`TCM_SCRUB_STARVE` 8; ftl / channel) | a bound (limit + 6 = 14) | 8 / 8 cycles (ITCM and DTCM; DMA at 0.901 beats/cycle meanwhile) | `make test-top` (`scrub_starve`) |
| interrupt latency, pin to the handler's first instruction (ftl / channel) | <= 20 cycles | 18 / 18, from the edge that samples the pin to the edge at which the record is on `retire_o` (interrupt chapter, latency budget; the test's monitor counts one more: 19 / 19; worst over 241 takes, behind AMOs, device accesses, divides, fence drains and from WFI) | `make test-top` (`irq_lat`) |
| preemption by a higher-priority source (ftl / channel) | <= 20 cycles | 18 / 18 in the same count (monitor 19 / 19; worst over 60; 13 / 13 while every CSR write refetched: the handler's AMO after its `csrsi mstatus` now comes first, see Known issues) | `make test-top` (`irq_lat`) |
| interrupt take cost of `irq_rand`'s nesting handlers, vectored / direct (median; ftl / channel) | - | 47 / 51; 49 / 50 cycles (71 / 74 in ftl while every CSR write refetched) | `make test-top` (`irq_cost`) |
| peripheral-port timeout to NMI | <= timeout + 16 | timeout + 4 | `make test-top` (`fault_periph`) |
| AXI timeout to NMI, from the transaction's last progress (data / instruction master) | <= timeout + 16 | timeout + 6 / timeout + 5 (worst; ftl and channel) | `make test-top` (`fault_axi_d`, `fault_axi_i`) |
| interrupt latency behind D-cache sequences, AXI memory latency 20, B 10 cycles after the last W: AMO on a line not in the D-cache / CBO.FLUSH of a dirty line / FENCE.I with 2 / with 16 dirty lines (ftl; channel) | <= 20 cycles | 13 / 15 / 13 / 13; 13 in every case (in the count of the latency row; the test's monitor counts one more) | `make test-top` (`irq_dc_lat`) |
| FENCE.I behind 16 dirty lines, the interrupt raised again 20 cycles after each handler's return (ftl / channel) | completes | each FENCE.I completes, in 241 cycles with 6 takes / 502 to 544 cycles with 12 or 13, every take within the bound | `make test-top` (`irq_dc_load`) |
| FENCE.I under handlers that make a line dirty at every take (16 dirty lines per round, AXI memory latency 20, B 10; the interrupt raised again 1,500 down to 150 cycles after each handler's last store; ftl / channel) | completes within the bound of the D-cache and interrupt chapters (a walk of the dirty lines, then a walk of the handlers' lines before the next interrupt) | every round completes: 232 to 330 cycles from the last line store to the marker (bounds 768 to 2,594) / 534 to 681 (bounds 708 to 2,534); every take within 20 cycles | `make test-top` (`irq_dc_fencei`) |
| AMO interrupted while it waits for its line's refill / its exclusive read on non-cacheable memory, by handlers that miss into its set / use the uncached path (ftl / channel) | completes at its first execution after the handler | 16 of 16 AMOs, one take each, in both cases / the same | `make test-top` (`irq_amo_evict`, `irq_amo_nc`) |
| interrupt latency behind an AMO or SC on non-cacheable AXI memory (exclusive accesses), B 10 cycles after the last W (ftl / channel) | <= 20 cycles | missed: 30 / 30 in the count of the latency row (the exclusive write holds the interrupt until its B; takes during the AMO's exclusive read are within the bound) | `make test-top` (`irq_dc_xlat`, known failing) |
| trace input at the reset settings, a call loop (six ADDI, JAL, RET) / TRSYNC.PERIOD 1 with a 20-ADDI loop (ftl / channel) | nothing dropped below one word a cycle | no OVERFLOW packet, every record traced: 430 words in 1,281 cycles / 67 in 2,496 (ftl); 431 in 1,280 / 67 in 2,433 (channel) | `make test-top` (`trace_tput`) |
| D-cache load hit, dependent loads (ftl / channel) | a DTCM load's latency | 2.00 / 2.00 cycles per load, the same as a DTCM load (2.00) | `make test-top` (`dc_perf`) |
| D-cache miss at memory latency 20, dependent loads (ftl / channel) | - | 28.0 / 37.8 cycles per load | `make test-top` (`dc_perf`) |
| D-cache hits under a miss (ftl / channel) | - | 1.12 / 1.12 cycles per hit (1.06 without the miss) | `make test-top` (`dc_perf`) |
| D-cache miss streams with dirty victims, memory latency 20, B 20 cycles after the last W beat: store misses / load misses (ftl / channel) | - | 17.50 / 27.10 cycles per miss with two write-back lines (33.99 / 34.03 with one) / 38.95 / 39.20 (one line; 37.96 / 38.20 with B after 1 cycle) | `make test-top` (`dc_wb_stream_b20`, `dc_wb_stream`) |
| bus writes of a clean or flush walk after DC_BUSY falls (ftl / channel) | none | 0 / 0 (up to 37 / 55 cycles of them before the change) | `make test-dcache` |
| I-cache miss to the first instruction, memory first beat 21 cycles after the address (ftl / channel) | - | 25 / 26 cycles (hit: 1) | `make test-top` (`axi-ic_lat`) |
| I-cache restart whose lower block hits and upper block misses (mispredict into the last block of a cached line, next line absent) | the hit latency | target answered 1 cycle after the restart's grant, the hit latency (26 cycles before the change); mispredict 3 cycles (ftl), 3 or 4 (channel) | `make test-top` (`axi-ic_half`) |
| fetch from the AXI device region (non-speculative, one read at a time), straight-line code, random memory latency (ftl / channel) | - | 9.94 / 15.88 cycles per instruction (19.88 / 31.76 per 64-bit block; channel: two 32-bit transfers a block); ftl read speculatively before: 6.09 | `make test-top-<cfg>-axi-ic_spec` |
| debug halt: registered halt request to halted (typical / worst) | - | 1 / 5 cycles | `make test-top` (`dbg_halt`) |
| debug resume: registered resume request to the first retirement (typical / worst) | - | 8 / 17 cycles | `make test-top` (`dbg_halt`) |
| debug abstract command, BUSY high: GPR / CSR / TCM read / TCM write / peripheral read / AXI memory read (hit / miss, ftl) | - | 8 / 14 / 16 / 17 / 19 / 16 / 32 cycles (all but GPR 2 more than while every CSR write refetched: see Known issues) | `make test-top` (`dbg_abs_lat`) |
| independent FMADD stream beside integer work (ftl) | 1 FMADD per cycle | 1.000 cycles per FMADD (65 cycles for 64, 193 for 192) | `make test-top-ftl-fp_tput-fp_tput` |
| dependent FMADD chain (ftl) | 1 per FMA latency (5 cycles) | 5.000 cycles per FMADD (slope over 32 and 96) | `make test-top-ftl-fp_tput-fp_tput` |
| dot product from DTCM, unrolled four ways (ftl) | 0.5 FMADD per cycle | 0.508 FMADD per cycle (slope over 16 and 48 iterations of 8 FLW and 4 FMADD) | `make test-top-ftl-fp_tput-fp_tput` |
| split-lock, lock mode: existing top-level tests on `ib_top_ls` (ftl / channel) | no mismatch | 18 of 18 / 18 of 18 pass (the lock-mode tests of `TB_LS_TESTS`: `dbg_halt:c_mix` in channel, `prog:ls_selftest`, the four `ras_reset` seeds and `dbg_absdone` included) with no mismatch and the self-test passing after every reset | `make test-ls` |
| split-lock: fault injection, detection from the divergent output (ftl / channel) | <= LsDelay + 2 = 4 cycles | 4 / 6 of 30 injections reached an output, all detected within 4 cycles (one in each configuration during a self-test); 26 / 24 reached no output | `make test-ls` (`ls_inject`) |
| split-lock comparator self-test (every bit of every group) | - | 707 cycles (CmpW + 1; ftl, `prog:ls_selftest`; 611 before the RV32F retirement fields), after every reset and on request; a comparator bit stuck at equal (planted, M31) fails it | `make test-ls` |
| split-lock, split mode: two programs, each checked by its own reference model instance, DMA and debug access to both (ftl / channel) | no mismatch | 2,737 / 2,726 instructions on complex 0, 3,131 / 2,893 records on complex 1, all matched | `make test-ls` (`ls_split`) |
| split-lock, split mode: each port set under its own environment at once (program pairs from ITCM and AXI memory, random programs, interrupts, DMA, D-cache, a core reset of one port set while the other runs; ftl / channel) | no mismatch | 9 of 9 / 9 of 9 pass | `make test-ls` (`ls_split_*`) |
| lockstep unit alone, before placement (ftl / channel) | 425 MHz | 12,561 / 11,646 cells; setup slack +608.9 / +609.1 ps (WC), hold +30.8 ps (BC); with the former unit port budget (outputs due 30 % before the next edge), not run with the present one | `make synth-unit IB_UNIT=ib_lockstep` |
| FP unit bench: operations checked against the RV32F reference model | >= 1,000,000 a run, every rounding mode | 1,000,007, no mismatch; 1,372 of 1,372 cover bins (operation x rounding mode x operand class, x flags) | `make test-fpu` |
| cluster: L1 D-cache miss that hits in the L2, from the miss to the critical word answered to the core (ftl / channel) | <= 14 cycles | 9 / 9 (7 / 7 from the coherent request's handshake to the critical beat), 16 per core | `make test-cluster-ftl-cl_l2lat`, `-channel-cl_l2lat` |
| cluster: store to a line Modified in the other core, from its L1 miss to the answer that makes the line unique (ftl / channel) | <= 40 cycles | 35 / missed: 44 (31 of 32 stores 43; known issue), 16 per core | `make test-cluster-ftl-cl_upg`, `-channel-cl_upg` |
| cluster: both cores streaming L2 hits, cycles per line per core (ftl / channel) | 4 / 8 | missed: 10.47 / 20.59 (each L1 keeps at most its MSHRs' requests outstanding; known issue) | `make test-cluster-ftl-cl_stream`, `-channel-cl_stream` |
| cluster: two cores running dc_ftl_ipc with private data through the L2, IPC per core against one core alone in the same bench (ftl / channel) | >= 90 % of one core | 100.0 % and 100.0 % (1.482 of 1.482; no L1 miss in the kernel) / 100.0 % and 99.9 % (0.774 of 0.774; 267 L1 misses per core) | `make test-cluster-ftl-cl_ipc`, `-channel-cl_ipc` |
| L2 unit bench (`ib_l2` alone): two L1 agents with MESI reference caches on few and many lines, AXI slave with reordering, SLVERR and a per-ID exclusive monitor, flush by address and whole (ftl / channel) | no mismatch | 88 of 88 runs pass: seeds 1 to 3 per random mode and configuration and one run from a random initial state each (3,000 operations per core: 1,663 to 2,351 / 1,750 to 1,927 checked fills a run, 20,000 to 31,000 cycles), the directed flush, exclusive-pair and victim-selection modes, 34 short runs from random initial states per configuration | `make test-l2` |
| FP unit alone, before placement (ftl) | 425 MHz | 17,915 cells (2,213.9 um2); setup slack +351.7 ps from inputs, +1058.2 ps register to register, +493.3 ps to outputs (WC); hold +30.8 ps (BC); with the former unit port budget, not run with the present one | `make synth-unit IB_UNIT=ib_fpu` |
| EX stage, CSR file, debug triggers and decode/issue alone, before placement, with the unit port budgets (channel) | 425 MHz, every port within its budget | met: `ib_ex_stage` worst +47.8 ps (the load/store trigger results into their register; the WB result into the multiplier +423.1 ps), `ib_csr` +6.4 ps (`instret_i` into `minstret`), `ib_dbg_trig` +126.4 ps, `ib_idu` +25.4 ps (the issue event behind `ex_ready_i`; the take 192 ps after it, due at 83 %) (WC); the LSU's feed-through ports behind them missed (doc/known_issues.rst) | `make synth-unit IB_UNIT=<unit> IB_CFG=channel` |
| RTL line and branch coverage, every top-level test of both configurations | >= 90% | 98.1% of line points, 96.7% of branch points, no exclusion | `make coverage` |
| planted one-line RTL faults killed (30 drawn and one directed, doc/mutants.rst) | each killed or proved equivalent, at most two waived | 29 killed (M12 and M24 by unit proofs), 1 waived (M05); the directed stuck-comparator fault M31 killed too (M16 by the D-cache hold's assertion since the sequenced port's "again" answer); the stage took 778 s of a 34-minute `.ci/run` (2,014 s) on a clean clone of 4d97d25 (test 1,033 s: top level 415 passed and 2 known failing, cluster bench 49 passed and 3 known failing, L2 bench 88 passed, coherent D-cache bench 16 passed); each fault's build folder is removed once it is judged | `make mutants` |
| core clock (ftl, after synthesis, before placement; source before the redirect rework, not rerun) | 425 MHz (2353 ps) | met: setup slack +9.3 ps (WC, 426.7 MHz; from inputs +859.1 ps), hold +28.7 ps (BC); 249,356 cells and 92 macros; the source of this release not synthesized (its run did not finish) | `make synth` |
| core clock (ftl, unit hierarchy kept, before placement) | 425 MHz (2353 ps) | missed: on the source of 56735df -584.4 ps (WC, 340.4 MHz; 1,101 failing endpoints; hold +15.3 ps WC, +21.1 ps BC; 437,120 cells and 109 macros): worst the ME stage's PMP denial through the LSU's DTCM sequence request, the AXI slave's write request and the ITCM's bank arbitration into fetch's double grant and `room_q`, then the I-cache RAM pins behind the debug halt flag through fetch's PC (-297.9 ps); the TCM arbitration, issue's take and fetch's room check were restructured after that source, which was not synthesized whole again; -742.8 ps on the earlier merged source, -397.6 ps before that merge (doc/known_issues.rst) | `make synth-hier` |
| core clock (channel, unit hierarchy kept, before placement) | 425 MHz (2353 ps) | missed: -472.9 ps (WC, 353.9 MHz; one failing endpoint, fetch's room check behind the I-cache response; every other endpoint +1.7 ps or more), 287,315 cells and 41 macros, on the same source as the ftl row; -616.9 ps and 3254 failing endpoints before the third set of changes | `make synth-hier IB_CFG=channel` |
| core clock (channel, flat, before placement) | 425 MHz (2353 ps) | missed on an earlier source (before the subsystem splits): -39.9 ps (WC, 4 failing endpoints), hold +20.5 ps (BC); 230,322 cells and 41 macros | `make synth IB_CFG=channel` |
| channel layout, unit by unit, with the unit port budgets, port hold delays and crossing bounds (routed, WC setup / BC hold) | every unit routed, no DRC, no negative slack | 20 units routed and met: with the port delays taken from the unit's own register clock (RTL of 4c34a3c) `ib_irq_ctrl` +132.9 / +30.6 ps, `ib_me_stage` +1.0 / +32.4 ps and `ib_fault` +38.1 / +15.0 ps (25,041 cells), and (RTL of 56735df, the LSU's load result entered at 21 %) `ib_commit` +5.6 / +32.4 ps, the I-cache's `ib_icache_maint` +433.2 / +22.1, `ib_icache_plru` +48.0 / +51.6, `ib_icache_prefetch` +22.6 / +19.8 and `ib_icache_lookup` +9.7 / +77.9 (combinational: virtual clock) and `ib_icache_lfb` +8.8 / +41.1 (10,279 cells) with their new entries, `ib_csr` +15.2 / +26.4 (12,809 cells, RTL of 4586c08), no hold buffer in any; `ib_dbg_trig` +21.1 / +65.9 (no register: ideal virtual clock; its load/store check due at 95 %, RTL of this source); with the earlier ideal-clock reference `ib_mtimer` +67.9 / +16.2 ps (laid out with an earlier budget table; +232.6 ps timed with that one), `ib_dev_bridge` +163.8 / +20.0, `ib_local_regs` +35.9 / +32.4, `ib_tcm_regs` +134.4 / +10.7, `ib_dbg_regs` +44.1 / +11.5, `ib_dbg_apb` +258.7 / +14.4, `ib_fault_wdt` +356.9 / +21.3, `ib_axi_imaster` +126.6 / +13.5, `ib_axi_slave` +49.7 / +21.4 (RTL of b853c88; with its TCM grant inputs at 93 % and the beat register's registered removal it meets every entry before placement, +6.9 ps, not laid out again); 0 unrouted, 0 DRC; failing: `ib_lsu` routed (RTL of 7f3265f, equivalent to the present; 9,602 cells, 0 unrouted, 0 DRC) with -33.6 ps setup at WC on 19 endpoints (the ITCM grant into the kept-read flags, ME-stage outputs; its EX region decode, -88.8 ps in the run before, meets) and +27.6 ps hold at BC, missed after three attempts; `ib_dcache` routed (RTL of e7bbc85, equivalent to the present; 30,456 cells, 4 macros, 0 unrouted, 0 DRC) with -264.2 ps setup at WC on 3,334 endpoints (the read's speculative valid into the flop tags' read registers) and +28.0 ps hold at BC, missed after two attempts; `ib_tcm_ctrl` routed (RTL of e7bbc85, equivalent to the present; 12,511 cells, 8 macros, 0 unrouted, 0 DRC) with -121.3 ps setup at WC on 256 endpoints (the core requests at 81 % into the macros' address and enable pins, registers and grants) and +10.2 ps hold at BC, missed (first layout with its entries); `ib_ex_stage` (RTL of 0532bd0) -29.4 ps after global routing (37 endpoints, the load/store trigger results), its detailed routing not finished; the other units not laid out with these constraints (doc/implementation.rst) | `make pnr-<unit>`, `make synth-unit IB_UNIT=ib_axi_slave IB_CFG=channel` |
| channel netlist: every control output known after reset from an unknown start; a program from the ITCM on the netlist | pass | reset check passes (2,000 cycles after reset; also on `ib_top_ls`, lock and split mode); the program test's failure from an unknown start is the gate simulation's pessimism (proved on a netlist, see Known issues); with its registers without reset started from a seed (`NL_INIT=1`) the program test passes | `make netlist-xcheck`, `make netlist-test` |

## Build and test

Tools: Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys, gcc for
riscv64-unknown-elf (Debian package), Spike (the PyPI package `spike`, which installs the Spike
binary; Debian does not package it) with the device-tree compiler.

```
make lint        # Verilator -Wall and slang on both configurations, Verible format check
make elab        # Yosys: no latch, combinational loop, undriven or multiply driven net
make test        # reference-model, common-cell, TCM, I-cache, D-cache, FP and L2 unit benches,
                 # the top-level tests of both configurations and the split-lock tests
make coverage    # RTL line and branch coverage of the last make test (>= 90%), both configurations
make formal      # SymbiYosys proofs: FIFO, arbiters, trigger comparator, SECDED pair, AXI ID
                 # timeout, interrupt selection tree, store buffer; their SVA in a Verilator run
make mutants     # 30 planted one-line RTL faults, each built in a copy and run against its test
make synth       # OpenROAD flow synthesis and timing of ftl (not part of CI)
make synth-hier  # the same with the unit hierarchy kept (not part of CI)
make synth-hier IB_CFG=channel  # either one for the channel configuration
make synth-unit IB_UNIT=<module> # one unit synthesized and timed alone (not part of CI)
make pnr         # layout of channel unit by unit (make pnr-<unit>; not part of CI)
make netlist-xcheck  # channel netlist in Icarus: control outputs known after reset (not CI)
make netlist-test    # channel netlist in Icarus: a program from the ITCM (not part of CI)
```

The test command CI runs is `.ci/run`: it installs the packages above (and ccache, for the
Verilator C++ builds), then runs `make lint`, `make elab`, `make test`, `make coverage`,
`make formal` and `make mutants` (doc/mutants.rst) and prints the time of each stage.

## Layout

- `rtl/`: `pkg` (configuration, structs, encodings), `common` (RAM wrappers and macro models,
  SECDED, FIFO, arbiters, synchronizers, the AXI ID timeout), `fetch`, `icache`, `decode`,
  `exec`, `lsu`, `dcache`, `csr` (with PMP), `core`, `tcm`, `irq`, `fault`, `debug`, `trace`,
  `lockstep`, `fpu`, `l2`, `top`, `cluster`;
  `top.f` is the file list of `ib_top` and `ib_top_ls`, `l2_unit.f` of `ib_l2`, `cluster.f` of
  `ib_cluster`.
- `dv/`: reference model (`model`), agents, environment, generator, tests and programs
  (`tests/cases`), the common-cell, TCM, I-cache, D-cache and FP unit benches, the netlist
  tests (`netlist`), formal proofs, planted faults (`mutants`).
- `doc/`: specification in reStructuredText (start at `doc/index.rst`).
- `syn/`: constraints and flow settings. `lint/`: waivers and the elaboration script.
  `sw/`: register header and small drivers (CSRs, interrupt controller, fault log).

## Known issues

See `doc/known_issues.rst` for the full list. In short: 425 MHz is not met before placement:
with the unit hierarchy kept -742.8 ps in ftl on the merged source (the coherent D-side's
response path and one FP completion path), -397.6 ps in ftl and -472.9 ps in channel before the
merge of the FP integration, the attribute regions and the coherent sides (the D-side's
response path and the FP unit's acceptance are registered since, measured by `make synth-unit`
only); the channel layout has run for 23 of its units with the current port budgets (20 met,
`ib_me_stage`, `ib_fault`, `ib_dbg_trig`, `ib_commit`, `ib_csr` and five I-cache units among
them; `ib_lsu` (-33.6 ps), `ib_tcm_ctrl` (-121.3 ps) and `ib_dcache` (-264.2 ps) miss setup at
WC after layout on the LSU's EX address chain and its grants), not for the rest of the core's;
both caches speak the
coherent L1 interface (the D-cache with the MESI states), and the two-core cluster is built and
run by its bench (`make test-cluster`), where streaming of L2 hits (10.47 / 20.59 cycles per
line, targets 4 / 8) and, in channel, the upgrade latency (44 cycles, target 40) miss their
targets (`cl_stream`, `cl_upg`, known failing) and the two-core IPC meets its (`cl_ipc`);
in split mode each port set runs under its own environment (`ls_split_*`); one planted fault
(M05) is waived; an interrupt waits for the B of an SC's or AMO's exclusive write on
non-cacheable AXI memory (33 cycles with B 10 cycles after the last W: `irq_dc_xlat`, known
failing).
