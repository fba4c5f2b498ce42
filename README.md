# Ibadan-CPU

A dual-issue, in-order, seven-stage RV32IMAC real-time core complex with Zba, Zbb, Zbs, Zbkb,
Zicond, Zicsr, Zifencei and Zicbom, in hand-written SystemVerilog, for the firmware of SSD
controllers. Target: ASAP7, core clock 425 MHz.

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
  up in F1, restored on an EX mispredict and on a commit redirect; eight-halfword realignment
  buffer and six-entry instruction queue; dual decode with RVC expansion; pairing rules,
  scoreboard and forwarding from ME and WB of both pipes; two ALUs with Zba, Zbb, Zbs, Zbkb and
  Zicond; two-stage pipelined multiplier; early-out radix-2 divider; precise exceptions at WB
  across both slots; M and U modes; counters and eight event counters; Smrnmi NMI; retirement
  port; WFI with core clock gating.
- Load-store unit: alignment and region checks, store buffer with byte-wise forwarding, LR/SC
  reservation cleared by DMA writes and D-cache evictions, AMOs on the DTCM and on D-cache
  lines, fences, Zicbom with menvcfg.CBIE/CBCFE, device accesses when oldest.
- PMP: 16 regions (4 in channel), OFF, TOR, NA4 and NAPOT, R/W/X, lock, lowest match, U-mode
  default deny, 4-byte granularity, mstatus.MPRV/MPP; fetch checked per 4-byte granule in F1
  and applied in F2, data matched in EX and checked in ME; precise faults with mtval in either
  slot.
- I-cache: 32 KiB 4-way (4 KiB 2-way in channel), 32-byte lines, pseudo-LRU, tag and data
  parity with invalidate and refetch, hits with the ITCM's timing, tag initialization walk,
  critical-word-first WRAP fill streaming to fetch, four line fill buffers, next-line prefetch,
  invalidate-all, line invalidate and enable by CSR, FENCE.I, uncached fetch from the AXI
  device region.
- D-cache: 32 KiB 4-way (4 KiB 2-way in channel), 32-byte lines, write-back, write-allocate,
  pseudo-LRU, SECDED per word, tag parity, two MSHRs (one in channel) with critical-word-first
  refill, hit-under-miss and miss-under-miss, loads served from the fill buffer once their word
  has arrived, write-back buffer, Zicbom clean, flush and invalidate by address, whole-cache
  clean, invalidate and flush by CSR, FENCE.I clean, AMOs and LR/SC in the cache, uncached path
  (AXI device region; AXI memory while disabled).
- AXI4 instruction and data masters: 64-bit (32-bit in channel), 4-bit IDs, INCR and WRAP, up to
  four reads outstanding, responses reordered by ID, SLVERR and DECERR handling, per-ID timeout
  with quarantine of late responses.
- Fetch after a restart reads two 64-bit blocks at once (the two ITCM banks) and looks both up
  in the predictor, so a target late in its block still gives decode a full pair.
- ITCM and DTCM: SECDED (39,32) per 32-bit word, two banks interleaved on 64-bit words,
  read-modify-write of partial writes, core priority with a starvation counter for the AXI
  slave, write-back of corrected words, background scrubber per TCM, error injection; RAMs on
  ASAP7 fakeram macros through the RAM wrapper.
- AXI4 slave into both TCMs: INCR, WRAP and FIXED bursts, narrow transfers, IDs, DECERR and
  SLVERR, one beat per cycle.
- Interrupt controller: 64 sources (16 in channel), level or rising edge, 8 priority levels,
  registered selection tree, running level with an 8-entry nesting stack, vectored or direct
  entry; machine timer with prescaler, mtimecmp and MSIP.
- Fault collector: error events of every source with class actions (NMI, fault output, safe
  state, reset request), a log queue with per-class counters and overflow, NMI cause,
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
- Core-local register block (0x2000_0000: interrupt controller, timer, fault collector, TCM
  configuration), register header and drivers in `sw/`.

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
| FTL kernel IPC, code in AXI memory through the I-cache, warm (ftl / channel) | - | 1.531 / 1.441 | `make test-top` (`axi-ftl_ipc`) |
| FTL kernel IPC, data in AXI memory through the D-cache, warm (ftl / channel) | - | 1.482 / 0.519 (the channel D-cache, 4 KiB, is smaller than the kernel's mapping table) | `make test-top` (`dc_ftl_ipc`) |
| predicted-taken branch, ITCM (ftl / channel) | <= 1 bubble | 0.391 / 0.453 bubbles | `make test-top` (`branch_perf`) |
| predicted-taken branch, I-cache (ftl / channel) | <= 1 bubble | 0.422 / 0.289 bubbles | `make test-top` (`axi-branch_perf`) |
| mispredict, ITCM (ftl) | <= 4 cycles | 3.996 cycles (the test's figure from the random and alternating runs; its per-branch trace estimate gives 4.045) | `make test-top` (`branch_perf`) |
| mispredict, I-cache (ftl) | <= 4 cycles | 4.490 cycles: missed, see Known issues | `make test-top` (`axi-branch_perf`) |
| DMA into DTCM, 64-bit, core idle | >= 0.9 beats/cycle | 1.000 (4096 beats in 4097 cycles) | `make test-top` (`dma_tput`) |
| core DTCM wait under DMA (random program; with both scrubbers running) | <= 4 cycles | 2; 0 | `make test-top` (`dma_wait`; `scrub`) |
| interrupt latency, pin to the handler's first instruction (ftl / channel) | <= 20 cycles | 19 / 18 (worst over 242 takes, behind AMOs, device accesses, divides, fence drains and from WFI) | `make test-top` (`irq_lat`) |
| preemption by a higher-priority source (ftl / channel) | <= 20 cycles | 14 / 14 (worst over 60) | `make test-top` (`irq_lat`) |
| peripheral-port timeout to NMI | <= timeout + 16 | timeout + 4 | `make test-top` (`fault_periph`) |
| AXI timeout to NMI, from the transaction's last progress (data / instruction master) | <= timeout + 16 | timeout + 6 / timeout + 5 (worst; ftl and channel) | `make test-top` (`fault_axi_d`, `fault_axi_i`) |
| D-cache load hit, dependent loads (ftl / channel) | a DTCM load's latency | 2.00 / 2.00 cycles per load, the same as a DTCM load (2.00) | `make test-top` (`dc_perf`) |
| D-cache miss at memory latency 20, dependent loads (ftl / channel) | - | 28.0 / 37.8 cycles per load | `make test-top` (`dc_perf`) |
| D-cache hits under a miss (ftl / channel) | - | 1.12 / 1.12 cycles per hit (1.06 without the miss) | `make test-top` (`dc_perf`) |
| I-cache miss to the first instruction, memory first beat 21 cycles after the address (ftl / channel) | - | 25 / 26 cycles (hit: 1) | `make test-top` (`axi-ic_lat`) |
| debug halt: registered halt request to halted (typical / worst) | - | 1 / 5 cycles | `make test-top` (`dbg_halt`) |
| debug resume: registered resume request to the first retirement (typical / worst) | - | 8 / 17 cycles | `make test-top` (`dbg_halt`) |
| debug abstract command, BUSY high: GPR / CSR / TCM read / TCM write / peripheral read / AXI memory read (hit / miss, ftl) | - | 8 / 12 / 14 / 15 / 17 / 14 / 27 cycles | `make test-top` (`dbg_abs_lat`) |
| RTL line and branch coverage, every top-level test of both configurations | >= 90% | 98.9% of line points, 96.9% of branch points, no exclusion | `make coverage` |
| core clock (ftl, after synthesis, before placement) | 425 MHz (2353 ps) | met: setup slack +9.3 ps (WC, 426.7 MHz; from inputs +859.1 ps), hold +28.7 ps (BC); 249,356 cells and 92 macros; no layout run | `make synth` |
| core clock (ftl, unit hierarchy kept, before placement) | 425 MHz (2353 ps) | missed: setup slack -586.4 ps (WC, 340.2 MHz; 2626 failing endpoints, all but 39 on the commit-redirect to fetch-RAM-address chain); from inputs +895.1 ps; hold +27.9 ps (BC) | `make synth-hier` |

## Build and test

Tools: Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys, gcc for
riscv64-unknown-elf (Debian package), Spike (the PyPI package `spike`, which installs the Spike
binary; Debian does not package it) with the device-tree compiler.

```
make lint        # Verilator -Wall and slang on both configurations, Verible format check
make elab        # Yosys: no latch, combinational loop, undriven or multiply driven net
make test        # reference-model, common-cell, TCM and top-level tests, both configurations
make coverage    # RTL line and branch coverage of the last make test (>= 90%), both configurations
make formal      # SymbiYosys proofs of the FIFO, the arbiters and the trigger comparator
make synth       # OpenROAD flow synthesis and timing of ftl (not part of CI)
make synth-hier  # the same with the unit hierarchy kept (not part of CI)
```

The test command CI runs is `.ci/run`: it installs the packages above, then runs `make lint`,
`make elab`, `make test`, `make coverage` and `make formal`. The mutants stage (30 planted
faults) is not part of CI yet (doc/mutants.rst).

## Layout

- `rtl/`: `pkg` (configuration, structs, encodings), `common` (RAM wrappers and macro models,
  SECDED, FIFO, arbiters, synchronizers, the AXI ID timeout), `fetch`, `icache`, `decode`,
  `exec`, `lsu`, `dcache`, `csr` (with PMP), `core`, `tcm`, `irq`, `fault`, `debug`, `top`;
  `top.f` is the file list.
- `dv/`: reference model (`model`), agents, environment, generator, tests and programs
  (`tests/cases`), the common-cell, TCM and I-cache unit benches, formal proofs.
- `doc/`: specification in reStructuredText (start at `doc/index.rst`).
- `syn/`: constraints and flow settings. `lint/`: waivers and the elaboration script.
  `sw/`: register header and small drivers (CSRs, interrupt controller, fault log).

## Known issues

See `doc/known_issues.rst` for the full list. In short: the mispredict cost from the I-cache
measures above its four-cycle target (from the ITCM it is met); 425 MHz is met by the flat
synthesis but missed with the unit hierarchy kept; the mutants stage and the layout are not
part of CI and no layout has been run; the random interrupt test does not finish one of its
programs in ftl; the I-cache reads for fetches before the PMP result.
