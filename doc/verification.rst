Verification environment
========================

This chapter describes the top-level verification environment of ``ib_top`` in ``dv/``: the
testbench, its agents, scoreboards, coverage, the instruction-stream generator, the bare-metal
programs and the comparison with an ISA simulator. The reference model it calls is described in
:doc:`refmodel`; the features and their tests are listed in :doc:`testplan`.

Running
-------

``make test-top`` builds the Verilator testbench once per configuration (ftl, channel; every
test of a configuration runs on that one simulator), builds the programs of ``dv/tests/cases``
for both memory layouts, runs every test with a fixed seed, checks per configuration that every
cover point was hit (see Coverage), then compares the commit traces with Spike and runs the
agent self-test. Each test prints one line ``PASS <config> <test>`` or
``FAIL <config> <test>: <reason>``; the run ends with ``top-level: N passed, M failed`` and fails
when M is not zero. Jobs run in parallel (``make -j`` with ``nproc``). Single tests:
``make test-top-ftl-rand``, ``make test-top-channel-prog-traps``; the simulator alone:
``make tb-ftl``. Logs, coverage data and traces are in ``build/tb/<config>/``. ``make cov-top``
prints the covergroup summary of the last run.

Every simulation is built with ``--timing --assert --x-initial unique --x-assign unique`` and run
with ``+verilator+rand+reset+2`` (random initial state of every flop and RAM word) and
``+verilator+seed+<n>`` (a fixed seed per test, from a checksum of its name). Every test has a
cycle watchdog. A test that cannot run (tool, program or model missing) fails.

Structure
---------

===================  =========================================================================
folder               contents
===================  =========================================================================
``dv/tb``            top ``ib_tb``, interfaces (``ib_axi_if`` is the one AXI interface of every
                     AXI agent, also used by the TCM unit bench), protocol checkers and their
                     bind file, TCM and I-cache RAM backdoors, hierarchical paths
                     (``ib_tb_paths.svh``), agent self-test top ``ib_agent_tb``, file list
                     ``ib_tb.f``
``dv/agents``        one folder (and package) per agent: ``axi`` (burst transaction, monitor),
                     ``axi_mem``, ``axi_dma``, ``periph``, ``irq``, ``apb``
``dv/env``           environment, scoreboards, DMA write monitor, coverage, loader, SECDED
                     model, program image, DTCM wait monitor, branch monitor
``dv/gen``           machine-code encoder and constrained-random program generator
``dv/tests``         one test class per file, the test selector ``ib_test_select`` (its
                     ``create(name)`` returns the test named by ``+TEST=``); ``cases/``:
                     programs, start-up code, linker script
``dv/scripts``       Spike trace comparison, coverage summary
``dv/tb.mk``         build and run rules; ``dv/sw.mk``: program build rules
===================  =========================================================================

Testbench top
-------------

``ib_tb`` generates the core clock (2.352 ns, the 425 MHz target rounded to the picosecond
grid), the debug clock (100 MHz) and the watchdog clock (50 MHz), instantiates ``ib_top`` with
the build's configuration (``IB_CFG_CHANNEL`` selects channel), connects every port to an
interface and starts the test named by ``+TEST=``. The AXI interfaces are 64 bits wide; the
channel build connects their low 32 bits and sets ``bus_bytes`` to 4. ``ib_probe_if`` carries the
static inputs (hart id, boot address, fetch enable) and what the testbench observes inside
``ib_top``: the core's retirement port ``u_complex.u_cpu.u_core.retire_o``, its DTCM port handshake
(``dtcm_valid_o``/``dtcm_gnt_i``), its interrupt input, and the AXI slave port's TCM write
notification (``u_axi_slave.dma_wr_valid_o``/``dma_wr_o``, the cycle after a write beat's grant,
with the 64-bit word address) with the TCMs' uncorrectable-merge flags of that beat. Every
hierarchical path is in ``dv/tb/ib_tb_paths.svh``; the build always includes the probes and the
TCM backdoor.

At power-on each reset is driven high for 10 ps, then low, so that every flop with an
asynchronous reset sees the edge while its initial value is random.

Protocol checkers
-----------------

``dv/tb/ib_top_bind.sv`` binds checkers to every interface of ``ib_top``:

* ``ib_axi_sva`` on the instruction master (read channels), the data master and the slave port:
  no X on valid, ready and payload; valid held and payload stable until ready on all five
  channels; burst legality (WRAP lengths and alignment, size within the bus, INCR inside a 4 KiB
  page); WLAST on exactly the last beat (W may lead AW); RLAST on the last beat per ID; no R beat
  and no B without an outstanding request of that ID; B only after the burst's last W beat; at
  most four outstanding reads on each master (``AxiMaxReads``).
* ``ib_periph_sva`` on the peripheral port: single-cycle request, one access outstanding, no
  response without a request, known payload and response. With the port's response timeout
  (``Cfg.PeriphTimeoutReset`` cycles): a request without a response in the cycles of the timeout
  has timed out (a response in the last of them is a normal one); its late response is then
  legal, and no request may appear until it has come.
* ``ib_apb_sva`` on the debug port: setup then access phase, penable only with psel, request
  stable until pready, penable low after completion, known response.
* ``ib_sig_sva`` on the interrupt inputs, NMI, static inputs and fault outputs: no X after reset.
* ``ib_lsu_sb_sva``, bound into every ``ib_lsu`` (inside the core, so in both complexes of
  ``ib_top_ls`` too): a valid store in the WB stage that owns a store-buffer entry finds a
  speculative entry in the store buffer (``a_wb_entry_held``; a WB stage left valid after a
  reset with a stale owner flag fails it).

Sequence properties use only ``|->``, ``|=>`` and ``$stable``; burst counting is procedural with
immediate checks (Verilator does not check ``or``, ``within`` or ``[->N]``).

Agents
------

Each agent has a driver, a monitor and a virtual interface; drivers change outputs right after a
rising edge with non-blocking assignments, monitors sample at the edge. Idle drivers and monitors
sleep until a valid or the reset changes, which keeps the simulation at about 40,000 cycles per
second.

* **AXI memory-model slave** (``axi_mem``, on both masters, sharing one sparse memory): accepts
  up to four outstanding reads and writes, answers after a random latency, keeps the order per ID
  and reorders different IDs at random, inserts random gaps between beats and random
  backpressure, injects SLVERR and DECERR per burst (random or by address window; with
  ``err_per_beat`` a window answers only the beats whose address lies in it, and with
  ``err_junk`` error beats carry random data) and can drop a burst entirely (missing response,
  for timeout tests). ``add_addr_latency`` gives the next read of a 32-byte block a fixed
  latency (first beat latency + 1 cycles after the address handshake when the R channel is
  free); with ``data_at_ar`` read data is taken from the memory at the address handshake.
  Strobes outside a beat's lanes are flagged. Bytes never written read as a fixed function of the
  address. Error rules answer the next bursts that touch a window with SLVERR or DECERR (on every
  beat or on one read beat); drop rules leave them unanswered or answer them late; stalls hold
  every channel for up to ``stall_max`` cycles; a fixed-latency mode serves the latency
  measurements. It logs error and dropped bursts (``err_log``), write bursts per 32-byte line
  (``line_writes``) and, on request, every burst with its write data (``keep_log``); its memory
  is the tests' backdoor. Exclusive accesses (``excl_en``; AMBA AXI4, "Exclusive accesses"):
  a monitor per ID in the memory (``ib_axi_mem``: the byte range, size and length of the ID's
  last legal exclusive read; every byte written by either port or the backdoor clears the
  monitors holding it); a legal exclusive read answered without error sets it and answers
  EXOKAY, an exclusive write is decided at its first W beat (EXOKAY and written while the
  monitor holds, else OKAY and nothing written); ``excl_fail_pct`` fails that share of the
  exclusive writes whose monitor holds; ``excl_none_base`` / ``excl_none_size`` is a window
  without exclusive support (OKAY, no monitor). Without ``excl_en`` an exclusive access is a
  normal one (OKAY). ``ib_axi_mem_peer`` is another master on the memory: when an exclusive read
  of one of its words is accepted it increments the word (with ``pct`` percent) before the read
  data is sent, so that pair's exclusive write fails; ``ib_axi_peer_ref`` passes its writes to
  the reference model.
* **DMA master** (``axi_dma``, on the slave port): queues of write and read bursts presented in
  order with up to eight outstanding per direction; W beats follow from the cycle their AW is
  presented, back to back; random valid gaps and B/R backpressure, or the zero-wait mode (valid as
  soon as queued, ready always high) for throughput. ``ib_axi_dma_seq`` makes random INCR, WRAP
  and FIXED bursts, full or narrow beats, full or random strobes, inside a window and a 4 KiB
  page, and exclusive bursts (``excl_burst``; ``rand_excl_read``: legal by the AXI4 rules or,
  with a given share, breaking one); ``wait_done`` waits for one burst, so that several lanes
  (one ID each) can run exclusive read/write pairs at once.
* **Peripheral-port slave** (``periph``): a 256-word register file; responses after the nominal
  one cycle or, for a configurable share, 2 to 20 cycles later, or after latencies listed per
  request (``lat_q``, which can withhold a response past the port's timeout); errors at random
  or in the window ``0x4f00_0000``–``0x4fff_ffff``. Its monitor pairs requests and responses and
  hands device read values to the scoreboard. It models the timeout of ``ib_top``: a request
  without a response within ``Cfg.PeriphTimeoutReset`` cycles is completed at the expiry with an
  error (``timed_out``); the late response is counted and dropped; from the expiry until it
  comes the port is quarantined (``quarantined_near``).
* **Interrupt and NMI driver** (``irq``): set, clear, pulse and random toggling of the sources;
  its monitor records the cycle of each rising edge (start of a latency measurement).
* **APB debug master** (``apb``): setup and access phases on the debug clock with random idle
  cycles, a bound on wait states (a transfer without pready is marked timed out).

The AXI memory-model slave and the DMA master are also run against each other in ``ib_agent_tb``
(64-bit and 32-bit buses, errors, reordering) under ``ib_axi_sva``, with every written burst read
back and compared: the data master of ``ib_top`` carries no traffic until the D-cache is built.

**Instruction-master checker** (``ib_ifetch_monitor``, on ``m_axi_i``), written from the memory
map and the I-cache chapter: every read goes to AXI memory (a WRAP fill of one line of
full-width beats starting at a fetch block, ARCACHE 1111; or, with the I-cache disabled, a
single INCR transfer, ARCACHE 0011) or to the AXI device region (single INCR transfer, ARCACHE
0000); ARPROT[2:1] = 10; IDs below ``Cfg.AxiMaxReads``; one read per ID; no R beat without a
read; RLAST on the last beat. It models the per-ID timeout at ``Cfg.AxiTimeoutReset`` cycles
without a handshake (a beat in the expiry cycle is a normal response), counts late beats, and
checks that no read uses an ID whose late response has not ended. For the scoreboard it keeps,
per 8-byte fetch block, whether the newest beat covering it answered an error or expired. It
counts reads per region, error beats (critical, later, uncached), reordered responses,
expiries, late responses and the largest number of reads outstanding, and logs every read's
address and cycle.

**Instruction-master region monitor** (``ib_ifetch_region_monitor``, on ``m_axi_i``, used by
``ras_reset`` and, through ``ib_test_base``'s ``region_check``, by the tests with their code in
AXI memory: ``axi-prog``, ``axi-ftl_ipc``, ``axi-branch_perf``, ``axi-trace_prog``, the I-cache
tests and ``ic_rand``): every read address lies in a 32-byte line that the program image
occupies or in the line after one (the I-cache chapter's next-line prefetch is the only read the
I-cache makes of its own); for an image in the TCMs no read at all (checked in ``ras_reset``;
``region_check`` checks only images whose entry point is in AXI memory). Further ranges can be
allowed per test.

Scoreboards
-----------

``ib_scoreboard`` checks every retired instruction of both slots against the reference model.
When fetch is first enabled after a reset it resets the model to the boot address; every cycle it
passes the interrupt inputs the core sees (``ib_ref_set_irq``), then the slot 0 and slot 1 records
with a kind other than ``RET_NONE`` to ``ib_ref_check``. The first mismatch fails the test with
the model's message and stops checking. Device loads take their data from the bus monitors
(peripheral port; AXI data master for the AXI device region), never from the core; for each
device access the scoreboard also checks that the bus access matches the record (word address,
byte lanes, write data) and that an error response or a response timeout gives a precise access
fault at the same address (the model accepts that fault only for such a record, through
``ib_ref_set_fault_injection``). While the peripheral port is quarantined after a timeout (and
16 cycles after), a peripheral access fault without a bus cycle is accepted the same way. An
instruction access fault at an address in AXI memory or the AXI device region is accepted when
the instruction-master checker saw the newest beat of that fetch block answered with an error
or expired. On every pair retired in one cycle it checks the pairing rules: at most one memory
operation, one
multiply or divide and one control transfer, no divide behind a control transfer, no
serializing instruction, and slot 1 not reading slot 0's destination. It watches the store to
``tohost`` (program end) and the result area (``tb_result``), counts dual issue, and optionally
writes the retirement trace (``+TRACE=``).

FP records (the retirement interface of :doc:`fpu`): the FP fields of each record
(``frd_we``, ``frd``, ``frd_wdata``, ``fp_late``, ``fp_tag``, ``fflags``) go to the model with
the record (``ib_ref_set_fp_record``). For a record with ``fp_late`` the scoreboard queues the
completion record the model expects (``ib_ref_fp_done``: FP register, value, flags) under the
record's ``fp_tag``. Every cycle, after that cycle's retirement records, an ``ib_fp_done_t``
record of the core (probe ``fp_done_*``, path ``IB_TB_FP_DONE``) must match a queued record of
its tag: the oldest with the same register, value and flags (a tag can be shared by an op
committed long ago and a younger one after a flush renumbered the unit's operations); it is then
removed. A completion record with no queued record of its tag, one that matches none of them, a
queued record older than 2,000 cycles (``FpDoneMaxAge``), X on the record, and at the end of
the test (``drain_fp``, up to 200 cycles after the program's end) a queued record left over
fail the test; a reset drops the queue (the ops in flight are killed). The pairing check adds:
at most one FP-unit operation per pair, and slot 1 not reading an FP register slot 0 writes.
The trace has the FP fields as six more columns and a line ``<cycle> D <tag> <frd> <value>
<flags>`` per completion record. The probe's FP fields are connected where ``ib_pkg`` defines
``ib_fp_done_t`` (``dv/tb.mk`` then defines ``IB_TB_FP_IFACE``); without it they are zero and
the testbench gives the model no FP unit (``ib_ref_set_fpu(0)``: F instructions are illegal
there as in that RTL), so the other tests run unchanged on such an RTL.

``ib_dma_write_monitor`` applies the slave port's writes to the model in the cycle they reach
the TCM. From the AW and W handshakes it builds every beat's address, lanes, data and strobes in
AW order (W may lead AW); a burst that does not lie in one TCM has no TCM beats. Each TCM write
notification of ``ib_top`` (probe ``dma_wr_valid``) takes the oldest TCM beat with data: the
word addresses must agree, and the strobed bytes go to the model (``ib_ref_dma_write8``, which
also clears an LR/SC reservation on the granule); a beat whose read-modify-write found an
uncorrectable word leaves memory unchanged. At each B response every TCM beat of the oldest
burst of that ID must have been notified. The scoreboard calls it every cycle before that
cycle's checks, so a core load that reads a word in the cycles around a DMA write is checked
against the memory of that cycle, within the model's window for loads racing a DMA write
(:doc:`refmodel`, 16 cycles).

``ib_dma_scoreboard`` checks the bursts completed on the slave port: OKAY when every beat lies in
one TCM, DECERR otherwise; OKAY read bytes are compared with the model's memory, except bytes
that a write burst in flight at the same time could have written (either value is legal).

``ib_dtcm_wait_monitor`` measures, for every core request on its DTCM port, the cycles from the
first cycle of valid to the grant.

``ib_dc_checker`` (D-cache and data master, called by the scoreboard around each record):
before the check of an AXI-memory read it passes the AXI memory model's word to the model
(``ib_ref_set_backing32``), so that a byte whose dirty copy may have been dropped is checked
against both values; it matches AXI device stores with their AXI writes (leaving out the writes
whose AW is taken while the core is halted: an abstract command's, since a program's device
store is performed before it retires); it accepts an access
fault at an AXI address only when the memory model logged an error or a missing response for
that line (or a test expects one, ECC); after a ``cbo.clean`` or ``cbo.flush`` of AXI memory
retires, the block in the AXI memory model must equal the model's. Every cycle it checks the
data master's AR and AW requests by ID (refills, write-backs, uncached and device transfers),
their AxCACHE and AxPROT, and one transaction per ID (``+DC_DEBUG`` prints them); it counts
the AXI-memory loads that retire while a refill of another line and a write-back are both in
flight (hits under a miss with a dirty eviction on the bus; ``dc_rand`` requires one or more).
The D-cache tests (base class ``ib_test_dc_base``) synchronize with their programs through
``ib_dc_asm.h`` (SYNC: a store to ``dc_sync`` seen on the retirement port, the answer written
into ``dc_ack`` by the DMA master, optionally with an argument word that the program reads at
``dc_ack + 4``), collect the error events through ``ib_dc_probe_if`` and match them against
the expected ones (source, kind, class, line; a tag parity event by its set), and flip RAM bits
through ``ib_dc_bd_if``. Tests with their own stimulus: ``dc_wbb`` holds the data master's AW
and W channels (ready 0 %) while a miss evicts a dirty line, so that the program's access to
the victim meets it in the write-back buffer, and takes the victim's address from the pending
AW; ``dc_fill`` records the R beat handshakes of every refill at a fixed memory latency and the
retirement of the loads behind a miss; ``dc_ecc_ops`` checks RAM code words against the
testbench's SECDED model (``ib_secded_model``).

``ib_branch_monitor`` (branch microbenchmarks) records, for every conditional branch retired in
a measured window (from the retirement of one pc to that of another), its direction, slot, the
offset of its successor in the 8-byte fetch block, and the cycles from its retirement to that of
its successor and of the next branch. A mispredict redirects fetch from EX, so its successor
retires at least five cycles after it, while a predicted branch's successor retires within two:
a gap of four or more counts a mispredict, independently of the core's counter.

Memory loading
--------------

``ib_tcm_loader`` loads an image by backdoor: every 32-bit word is encoded with the testbench's
own SECDED model (``ib_secded_model``, built from the Hsiao column definition of
:doc:`common_cells`: the weight-3 columns in ascending order without 0x07, 0x38 and 0x43, not
copied from the RTL package) and written as a 39-bit word into the RAM macro model through
``ib_tcm_bd_if``. The same bytes go to the reference model. Before a load both TCMs are cleared
to zero words with valid check bits, in the RAMs and in the model. The loader also reads and
decodes words (used to check DMA writes) and can write raw code words (error injection).
Programs can also be written through the slave port by the DMA master (test ``axi_load``).

Coverage
--------

``ib_coverage`` samples the retired stream (``--coverage-user``; plain coverpoints and crosses,
read from the coverage data file by ``dv/scripts/ib_cov_report.py``):

* ``cg_pair``: one bin per pair of instruction classes the pairing rules allow (35 pairs of ALU,
  branch, jump, load, store, multiply, divide), for pairs retired in one cycle; branch + divide
  and jump + divide are illegal bins (a divide is not paired behind a control transfer: it holds
  EX while it iterates), and a hit stops the test;
* ``cg_hazard``: RAW distance 0 to 3 instructions x producer class (ALU, jump link, load,
  multiply, divide, CSR);
* ``cg_fwd``: forwarding source (ME and WB of slot 0 and slot 1, register file) x consumer slot,
  inferred from the retirement cycles of producer and consumer (exact when the back end does not
  stall between them);
* ``cg_branch``: direction x target direction, direction x redirect (a gap of at least three
  cycles to the next retirement), direction x slot;
* ``cg_trap``: synchronous exception cause and slot;
* ``cg_rvc``: compressed or not x slot;
* ``cg_ifetch``: events of the AXI instruction master, sampled by ``ib_ifetch_monitor`` (line
  fill, uncached transfer from the device region and from AXI memory, error on the critical and
  on a later beat, reordered response, two or more reads outstanding, expiry, first beat in the
  expiry cycle, late response ended).
* ``cg_lsu_dc``: AXI-memory loads against the instruction retired before them: a pointer
  chain (base register written by the previous AXI-memory load) and any other load behind one,
  each within two cycles (the load-use distance of a chain of hits) or eight or more cycles
  later; a load of the previous store's word, fully or partly written by it; a load paired with
  a divide; a load of the word of the AMO, LR or SC before it, of the block of the ``cbo.*``
  before it; a load executed again at a pc before which an interrupt was taken.
* ``cg_sys``: AMO, LR, SC success and failure, NMI taken right after a device access or an AMO
  (it waited for the performed access) or elsewhere; external, nested external and WFI-ending
  interrupts and U-mode PMP faults as ignored bins while their RTL is not in this tree.
* ``ib_fp_cov`` (built only with the FP unit and its retirement interface, so channel has no
  bins of it), sampled by the scoreboard from the model's view of every FP-unit op that retired
  and matched: ``cg_fp_op`` the 24 operations; ``cg_fp_rm`` operation x resolved rounding
  mode for the 13 operations that round (65); ``cg_fp_cls`` operation x class of the first FP
  operand (zero, subnormal, normal, infinity, quiet and signalling NaN) for the 21 operations
  with an FP first operand (126); ``cg_fp_flag`` operation x each flag raised, over the flags
  each operation can raise (NV, OF, UF, NX of the FMA group without UF for FADD and FSUB, whose
  tiny sums are exact; the five of FDIV; NV and NX of FSQRT and FCVT.W[U].S; NX of FCVT.S.W[U];
  NV of FMIN, FMAX and the compares: 44); ``cg_fp_pipe`` events: an FP-unit op in slot 0 and in
  slot 1 of a pair, paired with FLW or FSW, FP-to-FP, FP-to-integer, load-to-FP and FP-to-store
  dependences at distance 3 or less, an fflags/frm/fcsr access within 3 instructions of an FP
  op, an F instruction trapped as illegal, an interrupt taken with completion records owed, a
  completion record behind a younger retirement (11), and as an ignored bin a completion record
  in its op's retirement cycle (the interface allows it; this core reports every one later).
* ``cg_dbg`` (``ib_dbg_cov``, sampled every core cycle from the probe interface, since the
  retired stream does not show the debug unit): halt cause at each entry into debug mode
  (EBREAK, trigger, halt request, step, halt on reset); abstract command kind at the command
  engine's start (GPR read and write, CSR read and write, memory read and write of a byte, a
  halfword and a word; the dpc command completes in the register block and is not counted);
  ABSSTATUS.ERR 0 (a command ended without an error) and 1 to 5 (ERR became that code); trigger
  kind (exec, load, store) x action (breakpoint exception, halt) x WB slot of the instruction
  the trigger stopped. The kind is load (store) when a fired trigger has kind LOAD (STORE) and
  the instruction is a load (store; an AMO is both), exec otherwise, so a trigger with EXEC and
  LOAD set that fires on a load counts as a load trigger. Store x breakpoint exception x slot 1
  and load x breakpoint exception x slot 1 are ignored bins: no directed test stops a load or a
  store in slot 1 with a trigger of ACTION 0 (``dbg_trigger``'s slot-1 load and store cases
  halt); the random triggers of ``dbg_rand_trig`` gave one such load in ftl, none in channel,
  and no such store. They become bins with pair cases (ALU + load, ALU + store, ACTION 0) in
  the program ``dbg_trig``.

``ib_cov_report.py --check`` adds the bin counts of every test of a configuration and fails,
listing them, when a bin other than an illegal or ignored one was not hit; ``make test-top``
runs it per configuration and counts its result (``PASS <config> coverage``) with the tests. A
test that did not end normally writes no coverage data; the report lists its file as missing and
its bins count as not hit.

RTL line and branch coverage (``make coverage``, run by CI after ``make test``): the testbench is
built with ``--coverage-line`` as well, so every top-level test writes the RTL's line points (one
per block of procedural statements; continuous assignments carry none) and branch points (one
per arm of an ``if``, ``case`` item or conditional) into its data file. ``verilator_coverage --write-info`` merges the files of every test
of both configurations, and ``dv/scripts/ib_line_cov.py`` counts the lines and branch arms of the
files under ``rtl/`` that any test hit, per unit and in total, and fails when either total is
below 90%. Ranges that do not count are listed in ``dv/cov_exclusions.txt``, each with its reason;
an exclusion that matches no instrumented line fails the check. A missing data file fails it too,
except for a test listed in ``TB_KNOWN_FAIL``. The report, with every line and branch not hit, is
``build/tb/linecov/report.txt``.

Instruction-stream generator
----------------------------

``ib_rand_prog`` writes machine code directly (``ib_insn_enc``, the base and RVC formats) into an
image at the ITCM base, with ``$urandom`` (``randomize()`` is too slow in Verilator). The program
jumps over a trap handler that skips the trapping instruction (2 or 4 bytes, from the halfword at
``mepc``), sets ``mtvec``, the base registers and every pool register, then emits random
segments with weights per segment kind: ALU dependency chains (RAW distance 0 to 3, base, Zba,
Zbb, Zbs, Zbkb, Zicond), DTCM loads and stores with load-use and store-to-load forwarding, ITCM
loads, multiplies with an immediate consumer, divides with zero, overflow, small and large
operands, forward branches with random conditions, bounded backward loops, calls and returns
nested through x1 and x5, indirect jumps, compressed mixes, CSR accesses, exceptions (ECALL,
EBREAK, C.EBREAK, illegal 16- and 32-bit encodings, misaligned loads and stores, load and store
access faults), pairing patterns, and pairs lined up in IS: behind a CSR read, which issues
alone, a load or store with a divide and a store with a multiply enter IS together; behind a
long divide, which holds EX, a jump waits in IS slot 0 until its target (a multiply or a store)
joins it in slot 1. For an instruction access fault in slot 1 a stub in the last 16 bytes of
the ITCM holds a long divide, a compressed move that reads its quotient (so it waits in IS slot
0) and the first half of a 32-bit instruction whose second half lies past the ITCM end; the
fault (mtval = its pc + 2) pairs behind the move, and the handler resumes at a return address
the calling segment left in x28. It ends with the store to ``tohost``. With an AXI-memory base set
(test ``dc_rand``) it adds segments of loads, stores, AMOs, LR/SC, cache-block operations,
fences and AXI device accesses on a working set of windows that alias onto the same D-cache
sets plus a linear region larger than the cache, whole-cache operations with the DC_BUSY poll
and stretches with the D-cache disabled; the working set is initialized in the image, and the
program ends with a whole-cache flush.
With pointer areas (``axi_ptrs`` bytes in every aliasing window, after its data window; every
word holds the address of a doubleword of some pointer area) and the weight ``w_axi_dense``
(tests ``dc_lsu`` and ``dc_lsu_irq``) it adds dense load-store segments: 4 to 12 steps with no
filler between them on two pointer registers and two data windows that map to the same sets
(hot lines most of the time): pointer chains ``lw p, 0(p)`` (one chain or two interleaved), a
chain load with a data load and a load through the new pointer behind it, loads of one offset
in both windows back to back, a store and at once a load of its word (same size, narrower,
partial overlap, another byte), a pointer stored into an area and loaded back, a chain load
followed by a CSR read (which issues alone) and a data load paired with a long divide or a
multiply, loads behind a branch of random direction and at its target, a misaligned or
access-faulting load with AXI loads behind it, AMOs and LR/SC on pointer words (pointer
operands only, so the areas keep pointers) and on data words with loads of the word and line
right behind, and a store, a cache-block operation or FENCE and loads of the block. Only
pointer values are written into the pointer areas; the other segments do not touch them.

FP in the random stream (``fp_en``, tests ``fp_rand`` and ``fp_irq``, ftl): ``mstatus.FS``
set to Initial, ``frm`` and all 32 FP registers loaded at the start with values drawn by class
(signed zeros, subnormals, infinities, quiet and signalling NaNs with random payloads, tiny
and huge normals whose products underflow and overflow, random exponents near 1, random bits,
and a table of corners: the smallest and largest normals, values next to 1, ties for the
conversions, 2^31 and 2^24); f24 to f31 hold such values and are sources only (reloaded by
their own segments); a source is one of the last four FP destinations, one of f24 to f31 or any
other register; segments: FP-to-FP chains of every FP-destination op with static or dynamic rounding beside integer work
(pairs), FDIV or FSQRT with FMA-pipe ops behind it and an optional reader of its result,
FP-to-integer results with an integer consumer behind and integer-to-FP sources forwarded from
an ALU result, FLW into an FMUL, FP results into FSW and a load of the word, C.FSW/C.FLW on x8,
fflags/frm/fcsr reads and writes right behind FP ops, FP registers reloaded with special values,
and (with exceptions allowed) an F instruction or fflags access with FS Off, a reserved rm, and
DYN with ``frm`` 5 to 7. Without ``fp_en`` no random number is drawn for them.

System features in the random stream
------------------------------------

Knobs of ``ib_rand_prog``, all off in the four profiles of ``rand`` (whose programs are
unchanged): AMOs and LR/SC on words of the data window (with an own store to the reserved
word, an SC to another address, an SC without LR, misaligned AMOs and AMOs on the ITCM or an
unmapped address); peripheral-port loads and stores of every size and lane; an NMI handler
(MNRET) at ``NmiVector`` with ``mnstatus.NMIE`` set; random PMP entries (entry 0 over the program
as TOR from 0 or NAPOT with R and X, the others OFF, TOR, NA4 or NAPOT from 8 bytes to 2 KiB, 4 GiB
or all addresses over the data window, random R, W, X including the reserved W without R, some
NA4 and NAPOT entries locked inside the data window), switches from M to U mode by MRET (an ECALL
from U returns in M, the trap handler sets MPP), MPRV with MPP = U around loads and stores, and
PMP rewrites; interrupts: the interrupt-controller registers written at the start (mode,
priority, enable per source, master enable), mie.MEIE and mstatus.MIE set, direct or vectored
``mtvec`` (a jump table), a handler that saves ``mepc`` and ``mstatus`` on a stack (x25) and
re-enables MIE for a few instructions so that a higher priority preempts it, register writes
(source 0, the wake-up source, keeps its enable, mode and priority), register reads (into x0:
the testbench checks the value on the bus), MIE off and on, WFI. Tests: ``rand_sys`` (AMOs,
LR/SC, device accesses, NMIs from ``ib_nmi_stim`` at random cycles, densely, or in the cycle of
a peripheral request), ``rand_pmp`` (the same with PMP and privilege), ``irq_rand`` (interrupts
from ``ib_irq_stim``). ``rand_sys`` and ``rand_pmp`` check at the end of each program that no
peripheral access seen on the bus is left without a retired instruction: an access performed
twice, for example replayed after an NMI that should have waited for it, leaves one.

Interrupt-controller and fault-collector models
-----------------------------------------------

``ib_irq_model`` is a cycle model of the interrupt controller written from its chapter
(two-flop synchronizer, edge latches with set winning over clear, registers with byte enables,
the registered selection: stage 1, stage 2, check stage against the running level, the running
level with its eight-entry stack, VECTOR, HIGHEST, LEVEL). ``ib_irq_checker`` feeds it every
core clock edge with the pins of ``ib_top``, the core-local block's access to the interrupt page
(through ``ib_irq_if``'s view of the device bridge) and the entries and returns on the
retirement port (the controller acts at the end of the cycle of the record). At every external
interrupt taken, the model must have presented that source three edges before the record (one
edge of tolerance); every page read must match the model. Its latency monitor arms a source
whose pin is sampled high (E0) while it can be taken at once (enabled, above the running level,
not already pending, no eligible source that beats it, and the reference model's
``mstatus.MIE`` or U-mode, ``mie.MEIE`` and ``mnstatus.NMIE``) and disarms it on anything that
may rightly delay it (a trap or NMI, a page write, a dropped level, the core closing, a better
source). An armed source must be taken within 20 cycles; the latency is counted from E0 to the
cycle in which the handler's first instruction is on the retirement port, separately for takes
nested in another handler (preemption).

``ib_fault_ref`` models the fault collector's log from its chapter (input cycle, class counters
saturating at 0xFFFF, one slot per source, a round-robin arbiter into the eight-record queue,
drops with CNT_DROP and OVERFLOW, lost events, NMI and FAULT causes with set winning over a W1C
clear, the class and timeout actions, the watchdog actions, safe state and reset request,
CTRL.LOCK and WDT_CTRL.LOCK with LOCK_VIOL, the other registers). ``ib_fault_checker`` runs it in
every test on the events at the collector's event port (the log's input) and checks every page
read (data and error), the error answer of every write, ``nmi_o``, ``fault_o``,
``safe_state_o`` and ``reset_req_o`` every cycle (the model's value of that cycle or the one
before), that the peripheral timeout events equal the timeouts the bus monitor saw (a response
in the expiry cycle gives no event, so no record and no NMI), and measures the peripheral
timeout to NMI, from the request cycle to the NMI on the retirement port, against the programmed
limit + 16 cycles.

Exclusive accesses
------------------

Written from the AMBA AXI4 specification ("Exclusive accesses"), the TCM chapter (slave port)
and the D-cache chapter (data master), not from the RTL:

* ``ib_excl_ref_monitor`` (``env.excl_ref``, run by the slave-port exclusive tests) judges
  every answer of the slave port from cycle stamps of the port's handshakes, of the slave's TCM
  write notifications and of the core's TCM write grants (``ib_tcm_wr_if``: the DTCM and ITCM
  data ports and the store-buffer drain at the TCM subsystem's ports). Per exclusive write: OKAY
  is required after a rule break, without the ID's exclusive read of that region, or when
  between that read's last R beat and the write's AW the region was written (core write grant,
  another burst's beat) or another ID of the monitor group completed an exclusive read; EXOKAY
  is required when nothing touched the region or the group from the read's AR to the B; in
  between either answer is allowed (the decision's exact cycle is the design's), but an EXOKAY
  must be atomic: no core write granted and no other beat in the region from the read's last
  beat to the cycle the write's first beat was granted.
* ``ib_dma_write_monitor`` follows exclusive writes: a notification at the first beat's word
  decides an exclusive burst written, one at another word decides it failed (its beats are
  dropped); the B must agree (EXOKAY written, OKAY not).
* ``ib_dc_checker`` on the data master: AxLOCK only on single INCR transfers of an aligned word
  in AXI memory on ID 3 with AxCACHE 0011, each exclusive write after the EXOKAY exclusive read
  of its address with no other exclusive read between (the AXI pairing rule); it accepts an
  access fault at the word of an exclusive read answered OKAY or with an error, of an
  exclusive write answered with an error, or after ``excl_limit`` + 1 exclusive writes of the
  word answered OKAY in a row (the test sets ``excl_limit`` as its program sets EXCL_RETRY).
* The reference model: atomics on AXI memory also with the D-cache disabled; in AXI memory an
  SC failure reported by the DUT is accepted (the bus answer), a success needs the
  reservation; another master's write into AXI memory (``ib_ref_dma_write8``) does not clear
  the reservation; the memory attribute regions follow the stores into page 5
  (``noncacheable``), so non-cacheable stores do not mark a block dirty.

Directed tests with their own stimulus
--------------------------------------

Most tests run a program (generated or from ``dv/tests/cases``) under the scoreboards; some
also drive the ports in step with the program (the features and checks are in :doc:`testplan`):

* ``periph_timeout`` (program ``periph_timeout``): the peripheral agent's latency list withholds
  one load's response for 600 cycles (precise load access fault at the timeout, late response
  dropped, the next accesses fault without a bus cycle until it comes, then the port works
  again), answers a load and a store in the cycle the counter expires (normal responses) and a
  store one cycle after it (store access fault). The test counts the timeouts and dropped
  responses on the monitor, checks the responses at the expiry cycle, the fault causes and
  addresses in program order and that each timed-out fault retired within 16 cycles of the
  expiry.
* ``lr_sc_dma`` (program ``lr_sc_dma``): on the retirement of each LR.W the DMA master writes
  into the reserved granule (another word, then the reserved word) or into the next granule,
  waits for the B response and then writes the flag word the program waits on before its SC;
  the model, which sees the write when it reaches the TCM, expects the SC to fail, succeed and
  fail, and the test checks the three SC results on the retirement port.
* ``lr_sc_dma_sweep`` (program ``lr_sc_dma_sweep``): 128 LR/SC pairs on one DTCM word; the DMA
  master, without gaps or backpressure, writes one beat 0 to 31 cycles after each LR's
  retirement into the reserved word, word 2 (other bank) or word 4 (same bank) of the granule,
  or the next granule. The test observes the write's report (the cycle after its TCM grant), the
  SC's DTCM grant and its retirement, expects the SC to fail exactly when a write into the
  granule was reported in or before the SC's check or grant cycle, and applies the writes to the
  model in that order (a write reported after the SC's grant after the SC's retirement), so the
  model's SC result and the program's loads of the granule follow the chapter's order. Every
  offset from -6 to +6 must occur for each target, except +1 and +2 for the targets in the SC's
  bank (the SC's deferred write takes the bank in its grant cycle and the next).
* ``branch_perf`` (program ``branch_bench``): besides the cycle figures computed from ``mcycle``
  and ``mhpmcounter3``, the retirement trace of the two measured bit-loop runs must show the same
  cycle counts, the same mispredicts (``ib_branch_monitor``) as the counter, and the same work
  (retired instructions, taken count per branch). It prints the mispredicts per branch,
  direction, slot and successor offset with the histogram of branch-to-successor cycles and the
  extra cycles to the next branch against the same branch predicted right. The targets are
  checked in ftl, where the architecture measures them.
* The I-cache tests ``ic_*`` (``ib_test_ic_base``: programs of the AXI-memory layout; the test
  follows the program's phase markers, result word 50, and requests, result word 60, in the
  cycle they retire): ``ic_maint`` rewrites ``ic_patch_fn`` in the memory model and the
  reference model on each request; ``ic_evict`` counts line reads per phase against bounds
  from the cache geometry; ``ic_uncached`` counts the uncached transfers; ``ic_err`` places
  per-beat error windows and removes them on request; ``ic_timeout`` sets first-beat latencies
  of the expiry cycle, one cycle later and 3000 cycles later; ``ic_parity`` flips bits in the
  I-cache RAM models (``ib_ic_bd_if``) at the markers and checks the error events;
  ``ic_lat`` measures the miss latency at a fixed memory latency; ``ic_reset`` resets the core
  three times with line fills outstanding; ``ic_stale`` rewrites a line while its prefetch
  (data taken at the address handshake, ``data_at_ar``) is outstanding across FENCE.I or a line
  invalidate; ``ic_mlp`` slows two prefetches so that misses after redirects overlap them.
  ``ic_rand`` runs generated programs from AXI memory (base ``AxiMemBase``, no exceptions, no
  loads of the code) at memory latencies of 1 to 40 cycles.

* ``fp_tput`` (program ``fp_tput``, ftl): the FMA throughput kernels, each timed with
  ``mcycle`` at two lengths, the slope taken (the measurement's fixed cost cancels): an
  independent FMADD stream beside ADDIs (target at most 1 cycle per FMADD), a dependent FMADD
  chain (at most 5, the FMA latency), the four-way unrolled dot product from DTCM (at least 0.5
  FMADD per cycle); the dot products are checked against integer sums by the program.
* ``fp_rand``: the four profiles of ``rand`` with FP segments (above); requires more than 2,000
  FP-unit ops and 1,000 completion records. ``fp_irq``: the programs of ``irq_rand`` (nesting,
  vectored, NMIs, WFI) with FP segments, so that interrupts arrive with FP ops in flight; the
  interrupt checker's latency bound holds as in ``irq_rand``.

Debug tests
-----------

The ``dbg_*`` tests drive the APB debug port through ``ib_dbg_ops`` (the register map of
:doc:`debug` typed in, checked accesses, abstract commands with the BUSY poll, trigger writes,
a retirement monitor that fails on any record while halted and measures the halt and resume
latencies). What the debugger changes while the core is halted goes to the reference model
through its debug hooks (:doc:`refmodel`, *Debug mode*), so the scoreboard keeps checking
every record after the resume. The programs ``dbg_absreg``, ``dbg_absmem``, ``dbg_trig`` and
``dbg_run`` stop at EBREAKs (with ``DCTRL.EBREAKM``) where the test acts and then moves DPC past
the EBREAK; they run only under their tests.

* ``dbg_regacc``, ``dbg_memacc``: abstract register and memory access; every read is compared
  with the model (counters and device data as :doc:`refmodel` allows, device data against the
  peripheral agent's register file and the AXI memory model), every ERR with the model's
  prediction (0, 3) or the specification's (1, 2, 4, 5); each device access of a command
  must appear once on its bus (and is taken off the monitors' queues, which pair device
  accesses with records).
* ``dbg_absdone``: a command's completion against the data master, watched by the test on the
  bus: an abstract word write to AXI memory with the D-cache disabled (the memory model's B 300
  cycles after the last W) and one to a line not in the D-cache (R 300 cycles after AR); BUSY
  (probe and ABSSTATUS reads) must fall only after the store's B and after the refill's last R
  beat; the memory model holds the uncached word when BUSY reads 0, abstract reads and the
  program's loads after the resume return both words. It also runs on ``ib_top_ls`` in lock mode
  (``TB_LS_TESTS``), with the same checks on complex 0 and ``ib_ls_checker``'s.
* ``amo_rl_order`` (program ``amo_rl_order``): ``amoswap.w.rl`` and ``sc.w.rl`` on DTCM words
  behind an uncached store (B 300 cycles after its W) and behind a store that misses the
  D-cache (R 300 cycles after the refill's AR); the DMA master reads the four words through the
  slave port all along. The new word must not be read before the older store's B or last
  refill beat + 3 cycles, and the old word must have been read between the store's start and
  that point.
* ``dbg_trigger``: the model predicts every trigger hit; at a trigger halt it must predict that
  halt at DPC; HIT of all four triggers is compared at every halt.
* ``dbg_rand`` (and ``dbg_rand_c200``: core clock 200 MHz; ``dbg_rand_dfast``: debug clock
  500 MHz against the core's 425 MHz; ``dbg_rand_trig``: random triggers): random halts,
  resumes and steps under six generated programs, NMIs held during halts and steps, abstract
  reads of GPRs, trap CSRs and the data window and writes into the data window at random halts.
  GPRs the program has not written and ``mepc``, ``mcause``, ``mtval`` before the first trap
  hold random start values and are not compared.
* ``dbg_run``: STOPCOUNT from the program's ``mcycle`` reads around long halts, a resume at a
  changed DPC, a halt in the WFI wait, EBREAK in U-mode with and without EBREAKU.
* ``dbg_timeout``: the testbench top stops the core clock (``core_cr.hold``) to make the APB
  access time out; core resets with accesses at random phases.

The testbench top generates the core and debug clocks from their interfaces' ``period_ps`` after
the first half period, so a test may change the clock ratio; the defaults are unchanged.

Instruction-trace checks
------------------------

Written from the trace chapter (:doc:`trace`), not from the RTL. The C++ side lies beside the
reference model and is linked into the simulation over DPI (``ib_trace_dpi_pkg``):

* ``ib_trace_dec`` (decoder): splits the buffer words into packets (start bit, KIND, length by
  kind and LONG), checks each layout (reserved bits 0, PRIV U or M, BMAP COUNT 1 to 22 with no
  bit at or above it, the long JUMP/RET form only for a difference the short form cannot hold,
  NMI only with INTR, HALT cause 1 to 5, GAP reason 0 to 4), then walks the program image from
  each SYNC as the chapter's "Decoding" section states: branch and backward-jump bits from the
  maps, JUMP and RET targets from ``LAST``, stop-point packets (periodic SYNC, TRAP, HALT,
  OVERFLOW, GAP) taken when their PC is the walk's PC with the map used up, PRIV where it
  stands. Any packet the walk cannot use is an error (a JUMP where a bit is due, bits left at an
  indirect jump, a stop point passed, a start SYNC in an open stream, a packet outside one, a
  backward jump not taken, a PC outside the image). It checks the periodic sync against
  TRSYNC.PERIOD: a periodic SYNC only after PERIOD packets, and no more than PERIOD + 3
  packets (those of the record that reached PERIOD and a closing BMAP) without one. A wrapped
  buffer is decoded from its first header and first SYNC.
* ``ib_trace_cmp``: the instruction classes (RV32I and RV32C encodings), the program image, the
  filter model (TRCTRL.EN, STARTED with TRIGSTART, start and stop trace chains matched on the
  records' PC and data address as the chapter states, the privilege filter and both address
  ranges; HALT and RESUME whenever tracing is enabled) and the comparison. The expected stream is
  every retirement record (``ib_trace_monitor``: slot 0 then slot 1, with the cycle and data
  access), a halt at each entry into debug mode (PC = the next PC of the last record, cause =
  DSTATUS.CAUSE) and a resume at each exit, each marked traced or not by the filter model when it
  arrives. Decoded events are compared in order with the traced expected events (kind, PC,
  privilege, cause, tval, NMI; tval 0 for interrupts), untraced ones skipped. A window starts at
  the first record when tracing was enabled before fetch; otherwise, and after an OVERFLOW, a
  GAP of reason disable or core reset, the comparison aligns at the first expected event from
  which every decoded event up to the next such gap matches (at or after the cycle tracing was
  enabled). A GAP of reason filter requires the next record to lie outside the filter, one of
  reason stop trigger a stop chain on the last traced record or an untraced one after it.

On the SystemVerilog side ``ib_trace_ops`` has the register map typed in from the chapter,
``ib_trace_checker`` follows a program: it writes the configuration with EN = 0 (and to the
filter model), clears the buffer and enables tracing before fetch; in stop-when-full mode it
polls TRSTATUS every 200 cycles and at STOPPED reads the buffer over APB (TRRADDR, then
TRRDATAI per word), decodes and compares it, clears and enables again; once per program it reads
the buffer while tracing (the words before TRWPTR must be complete packets that match); at the
end it clears EN, waits for BUSY = 0 and checks the last window (a wrapped circular buffer from
TRWPTR). Each window but the last must match at least a minimum number of events; the last
window, closed by the disable and neither stopped full nor wrapped, must have matched every
traced expected event up to the program's tohost store (up to the last one the filter model
traces: an address range, a privilege filter or a stop trigger ends the stream earlier); records
that an OVERFLOW ending the stream dropped are accepted as lost only when that OVERFLOW's PC is
the first of them and all retired within 64 cycles of it (``ib_trace_lost_at_end``). ``+TRACE_DUMP=<prefix>`` writes each
window's words, decoded events and expected events to a text file. Coverage ``cg_trace``
(``ib_trace_cov``) is sampled from the decoder's and the filter model's counts after each
window. The APB accesses of one test are serialized in ``ib_dbg_ops`` (trace read-out beside
halts). The tests are listed in :doc:`testplan` (*Instruction trace*); the reference model does
not act on trace chains (:doc:`refmodel`, *Debug mode*).

Bare-metal programs
-------------------

The programs in ``dv/tests/cases`` are built with gcc for riscv64-unknown-elf,
``-march=rv32imac_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom -mabi=ilp32 -nostdlib -O2``, with
the project's ``crt0.S`` (clears every register, sets the stack and ``mtvec``, clears ``.bss``,
calls ``main``) and ``ib_link.ld`` (code and read-only data in ITCM, ``tohost``, data, bss and
stack in DTCM). The AXI-memory layouts ``ftl-axi`` and ``channel-axi`` (``ib_link_axi.ld``, for
``c_mix``, ``ftl_kernel``, ``branch_bench`` and the ``ic_*`` programs, which are built only in
them) place the code at 0x8000_0000 in AXI memory, the section ``.devtext`` at 0x6000_0000 in
the AXI device region, and read-only data with the data in DTCM; they define
``IB_TB_CODE_AXI``, with which ``ftl_kernel`` and ``branch_bench`` run each measured piece once
before measuring it (warm I-cache). The loader writes the bytes outside the TCMs into the AXI
memory model; tests prefixed ``axi-`` in ``dv/tb.mk`` use these images. A program ends by
storing ``(code << 1) | 1`` to ``tohost``, the first DTCM word;
the testbench stops on the retirement of that store; code 0 is a pass. Results for the
performance tests are stored to ``tb_result`` with word stores. The ftl images leave the low
8 KiB of ITCM and 4 KiB of DTCM unused (code from ``0x2000``, data from ``0x1000_1000``) because
Spike places its debug module, boot ROM and UART there; the channel images (8 KiB TCMs) start at
the TCM bases. The FP programs (``fp_*``) are built with ``rv32imafc`` in place of ``rv32imac``
in both configurations: ``fp_arith`` (every RV32F computational instruction with results
worked out by hand, every rounding mode static and dynamic, flags through ``fflags`` and
``fcsr``, subnormals, overflow, underflow after rounding, fused against separate multiply-add,
conversions at their limits, FLW/FSW and the compressed forms, the FS Clean and Dirty rules,
illegal reserved rm, DYN with a reserved ``frm``, fmt D and FS Off), ``fp_c`` (C in single
precision with exact results checked against integer arithmetic), ``fp_class`` (every
operation with a first operand of each class, overflow, underflow and invalid through each
FMA-pipe operation; checked by the model and Spike), ``fp_tput`` and
``fp_dbgreg`` (their test classes) run in ftl only; ``fp_off`` (every F instruction form,
the compressed FP loads and stores and the fcsr accesses illegal with FS Off, then, with the FP
unit, retiring with FS Initial and illegal again after FS Off; without it, FS not writable)
runs in both configurations.

ISA simulator comparison
------------------------

The requirements name Spike with ``--log-commits``. Debian does not package Spike; PyPI serves
the package ``spike`` (0.0.5.dev20, which installs the Spike binary; Spike also needs Debian's
``device-tree-compiler``). The ftl ELF files run on Spike with
``--isa=rv32imac_zicntr_zihpm_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom --priv=mu`` and the
two TCM regions as memory (and AXI memory at 0x8000_0000 for c_mix and ftl_kernel of the
``ftl-axi`` layout, traces of ``axi-prog:c_mix`` and ``axi-prog:ftl_kernel``);
``dv/scripts/ib_spike_cmp.py`` compares Spike's commit log with the
core's retirement trace of the same ELF instruction by instruction (pc, encoding, destination
value, store address and data), skipping values that legitimately differ (counters, ID
registers, ``misa``, and values computed from them). Programs not compared (``TB_SPIKE_PROGS`` of
``dv/tb.mk`` lists them all) include ``periph`` (the peripheral register file is a testbench
model), ``impl_faults`` (AMO, LR and SC outside the DTCM fault by this architecture's choice;
Spike allows them), ``local_faults`` (the core-local register block, which Spike does not
have), and ``periph_timeout`` and
``lr_sc_dma``, which depend on bus timing and DMA writes from their test classes (they run only
under those). The compared programs must not branch on counter values. The FP programs
(``TB_SPIKE_FP_PROGS``: ``fp_arith``, ``fp_c``, ``fp_class``, ``fp_off``) run on Spike with
``--isa=rv32imafc_zicntr_zihpm_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom_smepmp`` and
are compared the same way, with the FP destination values too: FLW's from its record, an FP-unit
op's from its completion line in the trace (matched by tag to the oldest op owing one) against
Spike's ``fN`` write; the flags are compared where software reads them. Spike also ran the
self-checks of ``fp_arith``, ``fp_c``, ``fp_class``, ``fp_off`` (with both ISA strings) and
``fp_tput`` to their pass code once by hand: a second implementation agreeing with the
expected values written into the programs.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every ``dv/formal/*.sby`` (a proof that does not finish
within ``FORMAL_TIMEOUT``, 600 s, or ends UNKNOWN fails) and then ``tb_formal_sva``, a Verilator
run of the harnesses of ``ib_secded``, ``ib_axi_id_timeout``, ``ib_irq_tree`` and
``ib_store_buffer`` with random inputs inside their assumptions (Verilator checks
the assumptions as assertions), in which every proved property runs again as concurrent SVA;
the run fails unless each case it counts was reached (single and double flips, expiries, forced
expiries, late responses, requests, full buffers, drains, forwards and flushes). Proof flow
limits (:doc:`common_cells`): immediate assertions or a clocked assertion of one expression.


=========================  =========================================================================
proof                      what is proved (engine)
=========================  =========================================================================
``ib_fifo``, ``ib_arb``,   the common cells and the debug trigger comparator (:doc:`common_cells`,
``ib_dbg_trig_cmp``        :doc:`debug`)
``ib_secded``              ``ib_secded_enc`` then ``ib_secded_dec`` for every 32-bit word: no flip
                           decodes clean with no error flag, a flip of any one of the 39 code bits
                           is corrected (data back, single error only), a flip of any two different
                           bits is flagged uncorrectable only (smtbmc, combinational)
``ib_axi_id_timeout``      two IDs, free handshakes within the protocol (a start only on a free ID,
                           responses only on an outstanding or quarantined ID), free limit below 15
                           and free injection: ``expire_o``, ``busy_o`` and ``quarantine_o`` equal
                           a reference written from the cell's description in every reachable
                           state (abc pdr)
``ib_irq_tree``            ftl (64 sources) and channel (16): the presented request, source and
                           priority equal a plain scan for the eligible source of highest priority,
                           lowest number among equals, on the inputs of two cycles before, still
                           eligible and above the running level in the check cycle (smtbmc,
                           k-induction over 6 steps; the tree is a pipeline without feedback)
``ib_decoder``             the decoder's interface for any fetch instruction: pc, compressed flag
                           and prediction passed on; the instruction word of the retirement record
                           and ``mtval`` is the original encoding (a compressed instruction's 16
                           bits zero-extended); a fetch error is an instruction access fault with
                           tval = pc (+ 2 for the second halfword), any other exception an illegal
                           instruction with tval = the original encoding (smtbmc, combinational)
``ib_lsu_seq``             the load-store sequencer with every input free: ``performed_o`` rises
                           only after a device take (valid and ready) or a locked read or writing
                           grant on the DTCM port; a device request is held until ready (abc pdr)
``ib_store_buffer``        ftl (4 entries) and channel (2), within the load-store unit's rules (no
                           push when full or in a flush cycle, a commit only with a speculative
                           entry): ``full_o``, ``empty_o`` and ``drain_valid_o`` from a reference
                           queue's entry and commit counts; the drain port shows the oldest entry;
                           the forwarding cover is the OR of the byte enables of the entries at
                           the address, byte 0 from the youngest writer (abc pdr). The reference
                           keeps byte enables and four address and data bits per entry; the
                           buffer's control reads none of the payload
=========================  =========================================================================

``ib_decoder`` and ``ib_lsu_seq`` kill the planted faults M12 and M24 of :doc:`mutants`
(``p_insn`` and ``p_performed`` fail). Each of the four before them was checked against planted
faults before it was kept (a copy of the cell with
one change, the proof run on it): a check-bit error not counted as single (``p_single`` fails),
an expiry one cycle late and an injection taken only when armed before the start (all three
timeout properties fail), the tie rule of the two-way pick inverted and a group's sources read
from group 0 (the tree's properties fail in both configurations), a commit that marks every
speculative entry and a forwarding loop that prefers the oldest entry (occupancy and forwarding
properties fail).

D-cache unit bench
------------------

``tb_dcache`` (``dv/dcache``, ``make test-dcache``, part of ``make test``) tests ``ib_dcache``
alone, as ``ib_complex`` instances it, in both configurations, with fixed seeds and a cycle
watchdog; each run prints ``PASS dcache`` or ``FAIL dcache: <reason>``. It is written from
:doc:`dcache` and :doc:`interfaces`: the RTL is read for its port list only. Classes (one per
file, package ``ib_dcache_tb_pkg``), all sampling at the falling edge and driving after the
rising edge from one loop:

* ``ib_dc_ref``: the reference memory, from the accepted stores, AMOs, SCs and device writes; a
  read may return its word as at its grant or after any store accepted before its answer (the
  stale-read case the LSU resolves);
* ``ib_dc_axi_slave``: AXI memory with random readiness and latency, responses of different IDs
  in any order (read beats interleaved), read data taken at AR and writes landing at B (the
  widest window AXI allows between IDs), SLVERR/DECERR and late answers on the lines the bench
  never stores to and on device reads, SLVERR/DECERR on B;
* ``ib_dc_rd_agent``, ``ib_dc_st_agent``, ``ib_dc_seq_agent``: the read port (with
  ``rd_live``/``rd_deny``/``rd_oldest`` as the LSU drives them), the drain, the sequenced port,
  the device port and the cache control, each with its checks (one answer per request, in
  order; data, flags, AMO old words, SC outcome; bus memory after every clean or flush);
* ``ib_dc_axi_checker``: valid/payload stability, IDs and burst shapes, one transaction per
  ID, W beats and WLAST, no refill of a line another refill or a write-back in flight holds;
* ``ib_dc_event_checker``: event sources and kinds, no event without an injection or a bus
  error;
* ``ib_dc_cov``: MSHR states (idle, waiting for the critical word, filling, hit-under-miss),
  write-back-buffer states (empty, holding, draining, waiting for B) and fill-buffer states
  (beats arrived, reads served from it), observed at the ports; a state not reached fails the
  run;
* ``ib_dc_test``: the phases (see the file header). ``+dc_trace_line=<hex>`` prints every
  event of one line.

Its limits are listed in :doc:`known_issues`.

Coherent D-cache bench
----------------------

``tb_dcache_coh`` (``dv/dcache``, ``make test-dcache-coh``, run by ``make test-dcache``) tests
``ib_dcache_l1`` alone: the D-cache with its MSHRs, write-back buffer and uncached and device
path, whose memory side is the coherent L1 interface, without the AXI bridge. It is written from
:doc:`coherence` (channels, transactions, states, ordering rules, race table), :doc:`dcache` and
the architecture's chapter on the two-core cluster; of the RTL it reads the port list only. Both
configurations run with seeds 1 and 2, a random initial state and a cycle watchdog (2,000,000
cycles), in four modes (``+dcc_mode=``): ``excl`` (the L2 grants every read Exclusive and sends
no snoop, as the AXI bridge; a clean line may leave without Evict, which the bridge answers at
once), ``shared`` (ReadShared granted Shared, Exclusive or Modified, ReadUnique Exclusive or
Modified, CleanUnique upgrades; no snoop), ``snoop`` (as ``shared``, with snoops) and ``mei``
(snoops with Exclusive and Modified grants only; a to-Shared snoop may take the line, the L2
then recording the core absent: the contract of an L1 without a Shared state, which the
interface chapter does not allow and mode ``snoop`` checks; no directed request checks). A run
prints ``PASS dcache`` or ``FAIL dcache: <reason>``; runs listed in ``DCC_KNOWN_FAIL``
(``dv/dcache/dcache.mk``) print KNOWN-FAIL. The core side is driven by the agents of
``tb_dcache`` unchanged (read port with flushed, denied and not-yet-oldest uops, drain, sequenced
port, device port, cache control, the memory-side event checker); the classes of package
``ib_dcache_coh_tb_pkg`` (one per file) are:

* ``ib_dcc_ref``: the reference memory of ``tb_dcache`` (every load checked against it) with,
  per byte the core wrote, its earlier values back to the last one that data leaving the L1
  showed. A datum leaving the L1 (a snoop's dirty beat, a WriteBack beat) and the L2's copy
  where the L1 hands a unique line over clean (Evict, a clean snoop answer) must hold, per byte,
  the current value or an earlier one (a store the cache accepted may still wait for its line),
  never one older than the last shown: the stores of the core reach the L2 in their order. An
  AMO's or SC's new word is allowed from its grant;
* ``ib_dcc_l2_agent`` (extends the AXI slave of ``tb_dcache``, whose memory it keeps, so the
  core-side memory checks apply unchanged): the L2. Requests start after a random latency, never
  while a snoop of their line is outstanding (rule 1); line reads are answered in wrap order from
  the critical beat, answers of different transactions interleave beat by beat; grants per mode;
  CleanUnique answered by a completion, or by data as a ReadUnique when a snoop took the line while
  it waited; error beats on fills of the lines the bench never stores to and on device reads, error
  completions of WriteBack and WriteNoSnoop, error answers flagged as timeouts (``rsp_timeout_i``);
  for the directed tests, every beat of the next fill, the next CleanUnique or every CleanUnique
  of one line answered with an error.
  It keeps per line the L2's directory: the state the L1 may hold (I, S, unique), whether the line
  was granted Modified and not snooped or written back since, the L1's transaction of the line.
  Checks: the request fields per operation (wrapping line reads of ``len`` + 1 beats, WriteBack of
  the line's beats, ReadNoSnoop and WriteNoSnoop single aligned accesses with the AxCACHE of their
  region); no ReadOnce or exclusive operation; one transaction per requester ID and per line in
  flight; a ReadShared or ReadUnique only for a line the L1 no longer holds when the L2 starts it
  (after the snoops of its line; its Evict or WriteBack first), a CleanUnique only for a line held
  Shared (or taken by a snoop meanwhile), a WriteBack only of a line held unique (or whose data a
  snoop took), no Evict of a line granted Modified; request data in request order, ``last`` on beat
  ``len`` + 1, full strobes for WriteBack; an acknowledge after every ReadShared, ReadUnique and
  CleanUnique fill, exactly once and after its last beat (also after an error answer), none for
  anything else; the response channel always ready; nothing left owed at the end;
* ``ib_dcc_snp_agent``: random snoops (to Shared, to Invalid), mostly to lines the L1 holds or has a
  request of, else to any line of the bench; none to a line whose transaction the L2 serves (a fill
  until its acknowledge: rule 2), one per line at a time, up to two outstanding. A to-Invalid snoop
  may stand for a write of the other core to a word no store, AMO or SC of the core waits for (the
  L2's memory and the reference change; later loads must see it). Half the snoops during an AMO,
  LR/SC or cache-block operation go to its line. Checks of every answer: by ID; ``data_valid`` only
  with ``was_present`` and only for a line held unique (or, from the write-back buffer, for a victim
  whose data a to-Shared snoop took before: the race table's "data from the buffer");
  ``was_present`` never for a line the L1 cannot hold; a dirty answer has the line's beats, a clean
  one one beat, ``last`` on the final beat; the data against the reference; a clean answer of a line
  granted Modified fails, one of a unique line leaves the L2's copy current; a line answered not
  present has left the array (evict pulse) and its Evict follows; a WriteBack queued in the L2 is
  answered with data; a to-Invalid snoop that took the line from the array pulses its eviction
  within two cycles (the LSU clears a reservation there); an SC whose line a to-Invalid snoop took
  while the SC ran succeeds only if the snoop's data holds the SC's word; each snoop accepted and
  answered within 200 cycles, also while the L2 takes no request or sends no response (rule 3);
* ``ib_dcc_test``: the phases (directed smoke, directed requests, directed LRs: a miss asks
  ReadUnique, a hit of a Shared line CleanUnique, each SC then succeeds; directed upgrade errors:
  a store waiting for an upgrade answered with an error is reported by a fatal memory-side event,
  asks one CleanUnique and is not performed, a later store to the line is; with every
  CleanUnique of a line failing, each store likewise, an SC fails, an AMO faults, with
  uncorrected events; stores merged into a ReadShared granted Shared whose upgrade fails are
  lost with a fatal event; directed errors with their events, random traffic with random sequenced operations, device accesses, walks and dc_en
  changes between bursts, a slow L2, error answers, snoops under stalled channels, resets under
  traffic, a final flush walk and the whole L2 memory compared); coverage: ``cg_snp``
  (operation x line state x race case: stable, miss queued, upgrade queued, write-back-buffer
  line, Evict on its way), ``cg_core`` (operation x core activity: traffic, AMO, LR/SC,
  cache-block operation, walk), ``cg_req`` (operation x grant, operation x status); in mode
  ``snoop`` the run fails unless each operation met every state with a stable line, a miss
  queued, an upgrade queued, a write-back-buffer line with data and an Evict on its way, and
  every core activity (mode ``mei`` the same without the Shared state and the upgrade case);
* ``ib_dc_coh_checker`` (a module on the coherent ports, independent of the classes):
  handshake assertions (valid and payload held until ready, response channel ready, no unknown
  valid) and transaction assertions from its own model per requester ID: one transaction per
  ID and per line in flight (a fill until its acknowledge), request data only for the writes,
  in request order, ``last`` on beat ``len`` + 1, one acknowledge per ReadShared, ReadUnique or
  CleanUnique after its last answer (also after an error answer), responses only for
  outstanding IDs, snoop answers of one beat without data or the line's beats with data, data
  only with ``was_present``.

What ran (``make test-dcache-coh`` against the D-side L1 with its snoop port, Evicts and Modified
grants, without a Shared state): mode ``excl`` passes in ftl and channel with seeds 1 and 2 (46,432
to 72,147 cycles a run; 1,016 to 1,285 ReadUniques, 817 to 1,054 WriteBacks, 201 to 319 Evicts,
32,512 to 43,872 data bytes checked against the history); mode ``mei`` passes in both
configurations with seeds 1 and 2 (53,459 to 70,466 cycles; 2,560 to 3,781 snoops, 904 to 1,032
found the line, 764 to 839 with data; 700 to 1,126 writes of the other core; 1,198 to 1,525
ReadUniques, 191 to 432 WriteBacks, 345 to 392 Evicts; every required snoop case reached; run by
hand also with seeds 3 to 6 in both, passing; it failed in channel with seed 2 until the
write-back buffer answered a snoop of a line an earlier snoop had taken with was-present clear);
modes ``shared`` and ``snoop`` fail (:doc:`known_issues`, with what a run without the
failing checks found). Planted faults in a copy of the L1 (not committed): a flipped bit in the last
request-data beat (caught by the WriteBack data check at the first clean), the acknowledge sent with
the other MSHR's ID (caught by the L2 agent and, with that check off, by ``ib_dc_coh_checker``'s
``a_ack_once``); in the snoop path, in mode ``mei``, a flipped bit in the snoop data (caught by the
data check of the first dirty answer), ``was_present`` forced set (caught at the first snoop of an
absent line), the answer with another snoop ID (caught at once) and a dirty line answered without
data (caught within 100 cycles, by the next answer of the line or as a clean answer of a line
granted Modified, not by the data check of that answer: the stores were not yet shown, so the L2's
copy passes the history check). Its limits are listed in :doc:`known_issues`.
L2 unit bench
-------------

``tb_l2`` (``dv/l2``, ``make test-l2``, part of ``make test``) tests ``ib_l2`` alone in both
configurations (ftl: 256 KiB 8-way, 64-bit data; channel: 32 KiB 4-way, 32-bit data), with fixed
seeds and a cycle watchdog; each run prints ``PASS l2`` or ``FAIL l2`` with its first errors. It
is written from :doc:`l2`, :doc:`coherence` and the two-core cluster section of the architecture:
of the RTL it reads the port list of ``ib_l2`` and the encodings and structs of ``ib_coh_pkg``,
``ib_coh_typedef.svh`` and ``ib_l2_pkg`` only. Classes (one per file, package ``ib_l2_tb_pkg``),
all sampling at the falling edge and driving 1 ps after the rising edge, in a fixed order, from
the test's loop:

* ``ib_l2_line``, ``ib_l2_ref``: the reference: each line's newest value (the memory's, or the
  unique holder's copy after its stores) and every value it has had; the cycles at which the
  memory slave answered a line read with SLVERR; the error count;
* ``ib_l2_agent`` (two, one per core port), with ``ib_l2_txn`` and ``ib_l2_snp_ans``: an L1 with
  its own reference cache (a MESI state and a copy per line, a write-back buffer of lines on
  their way out) issuing random transactions: ReadShared and ReadUnique of Invalid lines,
  CleanUnique of Shared lines, WriteBack of Modified lines (the line leaves the cache), Evict of
  Shared and Exclusive lines, stores to Exclusive and Modified lines, ReadOnce (the I-cache, IDs
  with bit 4 set), ReadNoSnoop and WriteNoSnoop (one word, random strobes) to its own uncached
  region; four MSHR IDs, two write-back IDs, one uncached read and one uncached write ID, two
  ReadOnce IDs, one transaction per ID and per line (D-cache) at a time. Snoops are taken with a
  random ready and answered after a random delay (0 to 8 cycles): "was present" and data as the
  line's state says (data when Modified or dirty in the write-back buffer; a snooped Shared line
  with its CleanUnique out is dropped by a snoop to Invalid and the upgrade then expects data).
  Fills are acknowledged after a random delay (0 to 6 cycles), also those answered with an error;
  the ID and the line stay busy until then. Request data follow their requests in order, with random gaps;
* ``ib_l2_axi_mem`` with ``ib_l2_axi_burst``: the AXI4 memory slave: random ready on AR, AW and
  W (70 %), a latency of 1 to 31 cycles per burst (one in ten 90 more), bursts of different IDs
  answered in any order (one ID's in order, beats not interleaved), random gaps between R
  beats, read data taken when AR is accepted, writes landing when their AW and W beats are in;
  SLVERR on 2 % of the reads (random data) and on 5 % of the uncached writes (the data are
  written);
* ``ib_l2_test``: the phases: reset (the L2's assertions off until its release), the tag
  initialization (``ctl_busy_o``), random traffic of both agents until each has issued its
  operations (``+ops``, 3,000 per core in ``make test-l2``) and everything is answered, then a
  whole-L2 flush through the control port (``L2OP_FLUSH``, all), then the final checks.

Line pools: mode ``few`` uses ``L2Ways`` + 1 lines in one set of each bank (18 lines in ftl, 10
in channel), shared by both agents, so that requests of the two cores meet on the same lines,
snoops, upgrades that lose their line, back-invalidations and dirty L2 victims happen all the
time; mode ``many`` uses three times ``L2Ways`` lines in each of 16 sets of each bank (768
lines in ftl, 384 in channel): victims in every set, fewer meetings of the two cores on a line. Mode ``init`` is ``few`` run with random initial values
(``+verilator+rand+reset+2``); ``few`` and ``many`` run with zero initial values (see
:doc:`known_issues`, Shared L2).

Checks: every ReadShared, ReadUnique and CleanUnique fill (all its beats, wrap order from the
critical word) against the line's newest value; every ReadOnce against the values the line held
from its request on; ReadNoSnoop data against the core's own uncached words and its status
against the slave's; grants (Exclusive or Modified only when the other agent holds no copy,
Shared only when it holds no unique copy, ReadUnique and CleanUnique never Shared, a
CleanUnique completion without data only while the requester still holds the line Shared, its
copy then equal to the newest value); an error status only after an SLVERR of a read of the
line since the request (line reads) or exactly as the slave answered (uncached), never on
WriteBack or Evict; every request answered exactly once, after its request handshake, with
``len`` + 1 beats and ``last`` on the final one or a single completion, beats of two
transactions never interleaved on a core's channel, no answer for an ID without a transaction,
no transaction older than 20,000 cycles; no snoop of a line whose fill is installed and not yet
acknowledged (rule 2 of :doc:`coherence`); at the AXI master: burst shapes of the line reads
(WRAP) and write-backs (INCR, one line each), one transaction per ID, the IDs of the chapter,
each core's NoSnoop requests in the core's order (taken where each address first shows valid);
no error event of the arrays and no timeout (nothing is injected; the timeout limit is 100,000
cycles); after the flush no agent holds a line, nothing is outstanding, every line the run used
is equal in memory to the reference and every uncached word to its core's reference. A store
checks that the unique copy it writes equals the line's newest value. The order in which the L2
serializes the two cores' requests for one line is not compared with their arrival order; it
is checked through the data only (each fill carries the newest value, each unique copy is the
newest when written).

Runs of ``make test-l2`` (3,000 operations per core; counts per run, cycles of traffic and of
the final flush):

=============  ==============  ==========  ========  ==========  ============  ===============
configuration  mode, seeds     fills       ReadOnce  snoops      back-inval.   cycles
=============  ==============  ==========  ========  ==========  ============  ===============
ftl            few, 1 to 3     1663-1716   782-817   1532-1577   112-139       20044-20360
                                                                               + 5341
ftl            many, 1 to 3    2296-2351   966-988   2147-2173   1190-1224     20985-21414
                                                                               + 6760-6790
channel        few, 1 to 3     1750-1771   858-880   1769-1843   348-366       25382-25530
                                                                               + 1491-1492
channel        many, 1 to 3    1905-1927   890-897   1617-1690   979-1045      28083-28881
                                                                               + 1909-1919
channel        init, 1         1756        880       1843        366           25441 + 1491
ftl            init, 1         1705        805       1577        139           20350 + 5341
=============  ==============  ==========  ========  ==========  ============  ===============

All 14 runs pass (the ftl init run since the decision stage's assertions check only a pass in
P3). Every run also saw SLVERR answers (39 to 97 error answers to the cores per run) and dirty L2
victims (206 to 541 per run). Grants per core and run: Shared 53 to 260, Exclusive 710 to
1,123, Modified none (the L2 keeps dirty data itself), so the agents' Modified-grant path is
not exercised.

Bench probes (mutants of ``ib_l2_dec`` applied to a copy of the sources, ftl, modes ``few`` and
``many`` with seed 1; not part of ``make test-l2``): ReadShared granted Exclusive while the other
core holds a copy (the grant check fails, in both modes); a ReadShared served without snooping
the other core's unique copy (grant check); a WriteBack completed without writing its data
(fill data check); a ReadOnce served without snooping a unique holder (ReadOnce data check);
every entry freed at its response without waiting for the acknowledge (stopped by the L2's own
assertion ``a_ack_expected`` when the late acknowledge arrives, before the bench's check of
snoops before acknowledges saw a case). The probes ran on the bench as of its first version
(pool of mode ``many`` then random lines over four times the L2's capacity).

Directed modes and short random-start runs (also in ``make test-l2``, both configurations):

* ``flush`` (``ib_l2_flush_dir``): 16 rounds of a line made dirty in the L2 (ReadUnique, stores,
  WriteBack), then a flush or clean by address or of the whole L2 (the line last in the walk),
  with the memory slave taking AW in 10 % of cycles and answering B 20 to 40 cycles after the
  last W, writes reaching memory only at their B; when ``ctl_busy_o`` falls, ``ctl_en_i`` is
  cleared and the other core's ReadOnce (a NoSnoop read) is checked against the reference; and
  8 rounds in which a core's miss has just evicted the line dirty before the flush;
* ``excl`` (``ib_l2_excl_dir``): ReadNoSnoopExcl and WriteNoSnoopExcl pairs against the memory
  slave's exclusive monitor (one per AXI ID, written from AMBA AXI4, exclusive accesses: set by
  an exclusive read, a write of its bytes clears it, an exclusive AW while its ID has a read
  outstanding is flagged): undisturbed pairs, also requested back to back, expected EXOKAY with
  the word written; a pair broken by a plain write expected OKAY with memory unchanged;
* ``waysel`` (``ib_l2_waysel_chk``): ``ib_l2_waysel`` alone against the chapter's victim rule
  (never a way with a fill pending) on random rows;
* ``rinit``: random initial state of every flop and RAM, 30 operations per core, seeds 1 to 30,
  46, 53, 60 and 93; ``make test-l2-init`` (not in ``make test``) runs 200 seeds per
  configuration.

``make test-l2`` runs 88 runs (the 14 above and the directed and ``rinit`` runs, 44 per
configuration); all pass.

Not exercised: maintenance invalidate, injection and ECC errors, AXI timeouts, SLVERR on
write-backs, WriteBack of a line the L1 keeps (Zicbom clean), DECERR; the exclusive operations
and the L2 disabled only in the directed modes, not in the random traffic. No functional coverage is
collected; the L2's event pulses (hits, misses, back-invalidations, dirty victims) are counted
and printed per run, not checked.

Cluster bench
-------------

``tb_cluster`` (``dv/cluster``, ``dv/cluster/cluster.mk``) runs bare-metal programs on both
cores of ``ib_cluster``, in ftl and in channel. It is written from the two-core cluster section
of the architecture, :doc:`coherence`, :doc:`l2` and :doc:`cluster`; of the cluster's RTL it
reads the port list and, as observation points only, the two cores' retirement ports, the
interrupt request each core's pipeline sees, the cores' debug-mode states and the L2's snoop
handshakes (``dv/cluster/ib_cl_paths.svh``). Targets: ``make tb-cluster-<cfg>`` builds the simulator (no
coverage instrumentation: two complexes and the L2), ``make test-cluster-<cfg>-<prog>`` runs one
program, ``make test-cluster`` every program in both configurations with a summary (``PASS``,
``FAIL``, ``KNOWN-FAIL`` per test from ``CL_KNOWN_FAIL``), ``make test-cluster-coh`` the
checker's self-test; both are part of ``make test``. Each run has a fixed seed (from the
program's name), a random initial state and a limit of 500 000 cycles, and prints
``PASS cl <prog>`` or ``FAIL cl <prog>: <first failure>``; a core whose program ends with a
failing check ends the run. The simulation starts with ``+verilator+noassert`` and turns every
assertion on at the first clock edge, with the reset asserted (the L2's deferred assertions
would judge its random state at time 0, :doc:`known_issues`); the test fails if they are not
on.

Bench:

* the L2's AXI4 master goes to the AXI memory-model slave of ``dv/agents/axi_mem`` (ready 70 to
  80 %, read latency 1 to 24 cycles, B latency 1 to 12, gaps between beats, short stalls of
  every channel, reads of different IDs answered out of order, an exclusive monitor per ID; a
  program's run arguments may set the least read latency, the gaps and the stalls:
  ``CL_ARGS_<prog>`` of ``cluster.mk``, ``cl_sb_miss`` and ``cl_mp_miss`` run with a latency of
  2 to 24 cycles and neither gaps nor stalls), with the AXI protocol checker ``ib_axi_sva`` on
  the port. The cluster's IDs are 0 to 13, so the memory model's 4-bit IDs carry them; a higher
  ID fails the test;
* per core: the TCM slave port idle, the peripheral port answered one cycle after each request
  (the programs make none; a request fails the test), NMI low, the interrupt pins driven by the
  test (pulses for a program that asks for them, else low); the debug port driven by the
  top-level environment's APB master (``ib_apb_driver`` of ``dv/agents/apb``, with
  ``dbg_paddr_i[12]`` as the core select; idle unless a program asks for the debug sequence);
  ``fault_o``, ``safe_state_o`` and ``reset_req_o`` must stay low;
* both cores boot at ``_start`` of one image (hart IDs ``hart_id_i`` = 0 and 1; the programs
  read ``mhartid`` to take their role), code and shared data in AXI memory, tohost and bss in
  each core's DTCM (``dv/tests/cases/ib_link_cluster.ld``).

Checks:

* ``ib_cl_core_chk``: every retirement record of core *c* against its own instance of the
  reference model (``ib_ref_select(c)``, as the split-lock bench checks its second complex).
  The model does not know the other core's stores, so a record that reads AXI memory (load,
  LR, the read part of an AMO) first writes the bytes the core read into the model's memory:
  the model checks everything else (address and lanes, the register result, an AMO's stored
  value computed from the value read, SC results, control flow) and the coherence checker
  judges the value. Device loads (the cluster page) take the core's value unchecked;
* ``ib_cl_coh_checker`` with ``ib_cl_coh_loc``: per byte of AXI memory, a coherence order of
  the committed stores (the initial memory first) built from the RVWMO rules as the records
  arrive in each core's program order: a core's stores to a byte follow each other
  (write-write), a store follows what its core last read there (read-write), a load returns
  its core's last store there or a later one (write-read) and nothing older than its core's
  previous load there (read-read), and an AMO's or a paired SC's store comes right after the
  store its read part read (atomicity: two atomic accesses that read one store fail). The
  store a load read is found by its value (the programs store unique values per address; a
  word picks, per byte, the store whose other bytes match too) among the stores retired no
  later than the load, and AMOs and SCs retired up to 48 cycles after it (an atomic access
  writes before it retires); a value no such store wrote fails once 64 cycles have passed and
  the other core has nothing older left to check. A constraint that no order can meet (a cycle)
  fails the test with the cycle, core, pc and byte address of the access that closed it. A
  load whose store cannot be told apart fails the test (the programs are written so that none
  occurs);
* each program's own checks, its exit code (0) through tohost; at least ten reads of AXI
  memory per core and bytes of the other core's stores read by each core;
* the test class is ``ib_cl_xtest`` (``ib_cl_test`` with the checks below, each enabled by the
  program's symbols). The core checkers pass the interrupt request each core's pipeline sees
  to its model every cycle, so the model accepts a take only while its cause was requested and
  enabled;
* ``ib_cl_page_chk``, a model of the cluster page written from :doc:`cluster` and the machine
  timer of :doc:`irq`, driven by both cores' retirement records (an access to the page is
  performed up to 8 cycles before its record, so each point of time is an interval): reads of
  ``CL_INFO`` (from the configuration), ``CL_CORE`` (the reading core), the RW registers (reset
  values where the chapter gives them, else as written, either value within a write of the
  other core), reserved bits of ``L2STS`` and ``HALTSTS``, ``L2CNTCTL.EN``; ``MTIME`` and the
  ``time`` CSR must count one per cycle from one start (each read narrows the start, an empty
  interval fails); each core's MTIP input must be 1 once ``MTIME >= MTIMECMPc`` has held 8
  cycles and 0 while it does not hold, its MSIP input the written ``MSIPc`` bit, outside 8
  cycles around a write; every interrupt record's cause must be MSIP, MTIP or an external
  source; the takes are counted per core and cause against the program's numbers
  (``cl_take_exp``) and order (``cl_msip_pingpong``), and the latency from the event to the
  record of the handler's first instruction is reported. Each read of ``L2CNT_AXIRD``,
  ``L2CNT_AXIWR`` and ``L2CNT_SNOOP`` must lie between the bench's counts (``ib_cl_axi_cnt``:
  AR, AW and snoop handshakes sampled every cycle) over the enabled time since the last clear,
  taken with the access intervals inward and outward and 4 cycles from event to count;
  ``L2CNT_MISS`` against the line reads (IDs 0 to 7, within 256 cycles after the miss),
  ``L2CNT_VICTWB`` at most the line writes (IDs 8 to 11), ``L2CNT_ECCFIX`` 0. After a clean or
  flush by address, at the first ``L2STS`` read with BUSY clear, the memory behind the L2 must
  hold the core's model value of the line's word (``cl_l2op_memchk``);
* ``ib_cl_axi_cnt`` also checks the memory attribute of every AXI transaction against a
  program's non-cacheable block (``cl_nc_base``, ``cl_nc_size``): no line read or line write
  of it, and core *c*'s NoSnoop ID (12 + *c*) never in the part private to the other core;
* ``ib_cl_pin_stim`` (``cl_pin_src``, ``cl_pin_n``, ``cl_pin_ready``): once a core has set up
  its interrupt controller, ``cl_pin_n`` pulses of 1 to 3 cycles on its pins, each on a random
  enabled edge source, the next 150 to 400 cycles after the last one was taken; each external
  take must name the source of the pulse in flight, every pulse must be taken within 2,000
  cycles, the takes per core must equal the pulses, and the latency from the edge that samples
  the pin (E0) to the edge that puts the handler's first record on the retirement port must
  be at most the 20 cycles of :doc:`irq`;
* ``ib_cl_dbg_seq`` (``cl_dbg_ready``): over the debug APB port, ``DID`` of both cores; with
  ``HALTGRP`` = 3 a halt request to core 0 halts core 1 within 1,000 cycles (both ``DSTATUS``
  HALTED with cause 3; the cycles between the two halted states are reported); a resume of core
  1 leaves core 0 halted for 500 cycles (no resume group), then core 0 resumes; with
  ``HALTGRP`` = 0 a halt of core 0 leaves core 1 running for 1,000 cycles; every transfer
  without PSLVERR. The programs' model checks go on across the halts;
* ``ib_cl_perf_mon`` (``cl_perf_mode``, ``cl_perf_base``, ``cl_perf_size``, ``cl_perf_lines``),
  the measurement of the architecture's cluster targets, from the D-side coherent channels of
  each core, the D-side L1's miss pulse and read answers (``ib_cl_mon_if``) and the L2's AR
  handshakes, sampled every cycle: each request of the program's block is followed from its
  first valid cycle to its last response beat, with the core's last L1 miss before it, its
  first read answer after the critical beat, an AR of its line (an L2 miss) and a snoop of the
  other core answered with data. Mode 1 (ReadShared without AR or snoop): the L1 miss to the
  critical word answered, at most 14 cycles; mode 2 (ReadUnique or CleanUnique whose line the
  other core gave up dirty): the L1 miss to the last beat, at most 40 cycles; mode 3 (ReadShared
  without AR, both cores): cycles per line per core from its first beat to its last, at most 4
  (ftl) or 8 (channel), the two cores' windows overlapping. Each core must have exactly
  ``cl_perf_lines`` measured transactions; the request-handshake figures, the retirement
  trace's cycles per dependent load (mode 1) and the requests outstanding (mode 3) are
  reported;
* ``ib_cl_err_chk`` (``cl_buserr_loads``, ``cl_rderr_*``, ``cl_wrerr_*``, ``cl_faultok_size``),
  bus errors and the access-fault rule, written from the architecture's errors section: the
  memory model answers every read burst that touches the program's SLVERR or DECERR window with
  that response on every beat, and every write burst touching its write window with SLVERR; a
  load access fault must be of a load instruction with mtval in a window (the model, whose fault
  injection is turned on, checks mtval against the load's address), a load of a window retiring
  without it, any other access fault, or an NMI before a write error fails; each core must take
  the program's number of faults; core 0's result words must hold the cluster collector's
  records of the L2's read errors and its ``CNT_UNCORRECTED``, both the lines times the beats
  of a line read (one event per R beat, :doc:`l2`). After a B answered with an error, ``fault_o``
  may be high (the base test otherwise fails on it), must have risen and must be low at the end,
  and core 0 (``CLNMI`` 0) must take the program's number of NMIs, core 1 none;
* ``ib_cl_ipc_test`` (``cl_ipc``, run argument ``+CL_TEST=ipc``), the architecture's two-core
  IPC target: each core runs its own image of ``dc_ftl_kernel``, the program of the single-core
  test ``dc_ftl_ipc`` (built by ``cluster.mk`` per configuration and core with
  ``ib_link_cluster_priv.ld``: ``cl_boot_itcm.S`` copies the code into the core's ITCM, data,
  stack, tohost and ``tb_result`` lie in the core's own 96 KiB region of AXI memory, core 0 from
  0x8020_0000, core 1 from 0x8024_0000), with the memory behind the L2 at a fixed read latency
  of 20 cycles and always ready, as the single-core test's data master. Run 1: core 0 alone
  (core 1's fetch disabled): the single-core figure, measured by this bench in the same build.
  Every reset asserted, the images reloaded, run 2: both cores at once. A core's IPC is the
  instructions retired after the record of the kernel's first ``mcycle`` read up to and
  including the second, over the cycles between those two records (its retirement port); the
  program's own ``minstret`` and ``mcycle`` deltas must agree (8 instructions, 1 % of the
  cycles). The core checkers take the core's region as its own: the model checks every value
  read there against its own memory (no value is adopted) and those accesses do not go to the
  coherence checker. Passes when both programs pass their CRC checks, the kernel retires as
  many instructions in all three windows, run 2's two windows overlap by at least 75 % of
  each, and each core's IPC in run 2 is at least 90 % of run 1's; the D-side L1 misses (MSHR
  allocations) in each window are reported;
* ``ib_cl_rst_test`` (``cl_rst_traffic``, ``+CL_TEST=rst``), reset under traffic: the program
  runs under the base test's checks until a random cycle 2,000 to 12,000 cycles after the fetch
  enable (from the run's seed), then up to 2,000 cycles more until a burst is outstanding on the
  L2's master (none fails the test; both programs must still be running); ``rst_ni`` is then
  asserted at a random point of the clock period, the fetch enables dropped, and held for 8 to
  40 rising edges (the debug and watchdog resets stay high). The memory model drops the bursts
  in flight (its reset rule); while the reset holds, the AXI memory is cleared and the image
  reloaded, and the coherence checker, both core checkers and both models start anew. From the
  first falling edge after the assertion to the fetch enable 8 cycles after the release the
  L2 master's AWVALID, WVALID and ARVALID, both TCM slave ports' BVALID and RVALID, the
  peripheral requests and ``fault_o``, ``safe_state_o``, ``reset_req_o`` must be 0. The second
  run must pass every check of the base test. ``ib_axi_sva`` on the L2's master (its counts
  cleared by the reset, its properties disabled in it) runs across the reset.

Programs (``dv/tests/cases/cl_*.S``, macros in ``cl_asm.h``: role, pseudo-random pauses,
a barrier of both cores on an AMO counter):

==============  ===================================================================================
program         what it does
==============  ===================================================================================
cl_amo_cnt      two counters in one line, ``amoadd.w`` (plain, aq, rl, aqrl) 150 times per core;
                they end at 2 * N and N + 0x100 * N; each core's old values increase
cl_lrsc_cnt     a counter incremented by LR/SC loops of both cores and one by LR/SC (core 0)
                against ``amoadd.w`` (core 1), 120 times each; both end at 2 * N; SC failures
                counted
cl_mp           message passing (MP), 40 rounds each with fences (``fence w,w`` / ``fence r,r``),
                with ``amoswap.w.rl`` / ``lr.w.aq``, and without fences (the stale reads are
                counted, coherence still checked); data must be the round's value with the fences
                and with the release and acquire
cl_sb           store buffering with ``fence rw,rw`` (the outcome where neither load sees the
                other's store is forbidden) and without (counted), load buffering with
                ``fence r,w`` (both loads seeing the other's later store is forbidden) and 2+2W
                with ``fence w,w`` (the final x, y of both first stores is forbidden), 24 rounds
                each between barriers
cl_sb_miss      store buffering with ``fence rw,rw``, each core's store merged into the refill of
                its own load miss (the line the other core has just written), 200 rounds with 0
                to 31 loop turns of random delay after the barrier and 40 with the two cores'
                steps brought close together; run from the ITCMs; the outcome where neither
                load sees the other's store is forbidden
cl_mp_miss      message passing, core 0's data store merged into the refill of a load miss and
                the flag written by ``amoswap.w.rl``, core 1 polling the flag, ``fence r,r``,
                then the data, 200 rounds; run from the ITCMs; data must be the round's value
cl_fshare       false sharing of one line: words, a halfword and bytes of each core interleaved in
                it, 100 rounds; own parts read back, the other's read; final contents checked
cl_evict        twelve lines 32 KiB apart (one L1 set and one L2 set of one bank in both
                configurations, more lines than ways): core 0 writes word 0 and reads word 1
                walking up, flushing each line by ``cbo.flush`` in odd rounds, core 1 writes word
                1 and reads word 0 walking down: L1 write-backs, Evicts and L2 back-invalidations
                race the other core's snoops; final contents checked
cl_l2flush      core 0 writes word 0 of eight lines and flushes each from the L2 by address
                through the cluster page (and the whole L2 once), core 1 writes word 1 and reads
                word 0; final contents and ``L2STS.DROP`` checked
cl_tmsip        handlers copied into each core's ITCM; six timer rounds per core (``MTIMECMPc`` =
                ``MTIME`` + a delay, coherent traffic until the take; the handler checks
                ``MTIME`` >= the compare and disarms it), then 40 messages passed by MSIP in turn
                (sender: the message into a shared word, FENCE, the other core's ``MSIP``;
                receiver's handler: clears its ``MSIP``, checks the message is the next one,
                sends the following); then ``PRESCALE`` = 3 measured against ``mcycle`` and a
                write of ``MTIME``/``MTIMEH``
cl_l2ctl        ``CL_INFO``, ``CL_CORE``, reset values, ``L2INJMASK`` read back; counters cleared,
                fresh lines missed (MISS, AXIRD), core 1 reading lines core 0 holds Modified
                (SNOOP), counters frozen with ``L2CNTCTL.EN`` low and cleared without EN;
                invalidate by address (the next load misses and reads the flushed value), clean
                by address (the line stays: no miss); an ``L2OP`` write during a flush ALL
                dropped (``L2STS.DROP``, W1C); ``L2CTRL.EN`` low by the chapter's sequence (both
                D-caches flushed and off, L2 flushed): no lookup while uncached accesses and
                instruction fills go to memory; every snapshot: HIT + MISS <= LOOKUP,
                BINV <= SNOOP, ECCFIX 0
cl_nc           a 4 KiB block made non-cacheable by each core's attribute region 0: words,
                halfwords and bytes stored and read back in each core's part beside cacheable
                traffic; message passing with fences in the shared part (uncached polls, the
                answer through a cacheable line); a non-cacheable and a cacheable ``amoadd.w``
                counter (AXI exclusive accesses for the first), both 2 * N; device stores and
                loads of the AXI device region
cl_pinirq       handlers in ITCM; sources 1, 2, 3, 5 of each core's controller as rising-edge
                sources with priorities 1 to 4; 30 pulses per core from the bench while both
                cores run ``amoadd.w``, an LR/SC increment (retried after a take), loads and
                stores on shared lines; takes per source counted, the LR/SC counter the sum of
                both cores' increments
cl_haltgrp      ``HALTGRP`` = 3 (read back), coherent traffic while the bench halts and resumes
                the cores; ``HALTGRP`` = 0, more traffic while core 0 alone is halted, core 1
                reading ``HALTSTS`` (core 0's bit seen set); the shared counter at 4 * P
cl_dbgabs       both cores halted in a loop by the bench (ib_cl_dbg_abs) after P turns of
                coherent traffic; core 0's abstract word writes to a line Modified in core 1,
                to a line in no cache with the memory answering 300 cycles late, and with its
                D-cache disabled (a WriteNoSnoop); no ABSSTATUS read returns BUSY 0 before
                core 0's last response beat (or completion) of the write's line, nor before the
                L2's last R beat for the missing line; core 1's abstract read of each word
                returns the written value; P more turns after the resume
cl_dbgabs_mod   core 1 keeps a line Modified by stores in a loop; core 0 loads a word of that
                line and the next line of a buffer in no cache (memory answering R and B 300
                cycles late) in a loop; the bench (ib_cl_dbg_absmod) halts core 0 128 times,
                each right behind a ReadShared of a buffer line, and after a delay swept from 0
                to 248 cycles in steps of 8 runs a read of x18 and of ``mscratch`` (the model's
                values), an abstract word write to a line in no cache and a word read of the
                Modified line (its known word), each kind first in turn; every command ERR 0
                and BUSY read 0 within its bound (the debug chapter's latency plus the refills
                owed), the write's line unique and the L2's last R beat before BUSY reads 0;
                core 1's abstract read of every written word; for every first kind, steps with
                the refill of the halted loop ending inside the command (its last beat up to the
                engine's answer); the grants of core 0's read responses reported
cl_l2lat        each core in turn: a chain over 16 lines of its own block (word 0 the next
                line's address), the lines cleaned out of the L1 (``cbo.flush``), the chain
                followed from ITCM (one L2 hit at a time), then again (L1 hits); monitor mode 1
cl_upg          16 lines: core 1 stores to word 0 of each (Modified there), core 0 stores to
                word 1 of each with a FENCE after each store, core 1 to word 2 the same way;
                every word read back by both; monitor mode 2
cl_stream       each core writes 32 lines of its own block and cleans them out of its L1, then
                both load them with independent loads from ITCM after a barrier; the sum
                checked; monitor mode 3
cl_buserr       four loads, each of a line no one has read, two per core, into the SLVERR and
                the DECERR window; the handler counts the fault and skips the load (mcause 5,
                mtval, mepc checked); the core's own collector's records and, read by core 0
                after each step, the cluster collector's (source AXI_D, kind BUS, class
                uncorrected, the line), its counters, no NMI cause, no overflow
cl_wrerr        core 0 with ``mnstatus.NMIE`` set and a jump to its handler at the NMI vector
                stores to a line of the write window and flushes it from the L2 by address;
                the NMI handler reads ``NMI_CAUSE`` (FATAL) and the record (AXI_D, BUS, fatal,
                the line), pops it, clears both causes; one NMI, then an empty log and
                ``CNT_FATAL`` 1
cl_l2inj        from core 0's ITCM: ``L2INJ.DATA_ARM`` with one flipped bit, a load of a fresh
                line (the image's value), the line cleaned out of the L1 and loaded again (same
                value); with two flipped bits, a load of another fresh line takes a precise load
                access fault; the cluster collector's two records (ICACHE source for the L2's
                data banks, ECC_SINGLE corrected, ECC_DOUBLE uncorrected, the lines),
                ``CNT_CORRECTED`` and ``CNT_UNCORRECTED`` 1, no NMI cause
cl_l2tag        from core 0's ITCM: ``L2INJ.TAG_ARM`` with one flipped bit, a load of a fresh
                line, the line cleaned out of the L1 and loaded again (the image's value both
                times); at least one record, each ICACHE, ECC_SINGLE, corrected, of the line's
                set, ``CNT_CORRECTED`` equal to them, no other count or cause; a third load
                adds no record
cl_ipc          the images of ``dc_ftl_kernel`` (``ftl_kernel.c``: hashed LBA lookups in a mapping
                table, allocation bitmap, descriptors, CRC-32 by slicing with Zbb and Zbkb; 256
                requests, 32 in channel), one per core with its own data, code in the ITCM;
                the CRCs checked against a bitwise CRC-32 after the measured kernel; no
                ``cl_asm.h``
cl_rst_traffic  N = 240 turns per core: ``amoadd.w`` on a shared counter, a load of the other
                core's line and a store to its own, a store to its word of a false-shared line,
                and on the next of its 12 private lines 32 KiB apart (one L1 set and one set of
                one L2 bank, more lines than ways: L1 misses, L2 misses with dirty victims) a
                store, its load back (check 1) and ``amoadd.w`` on the line's count; after a
                barrier the counter 2 * N, the other core's last value, each private count
                N / 12 (checks 2 to 4)
==============  ===================================================================================

The bench's own validation, ``tb_cl_ls`` (``make test-cluster-ls``, not part of ``make test``):
the same test class and programs (image set ``cl-uc``, built with
``CL_UNCACHED``: each core turns its D-cache off first) on the split-lock pair ``ib_top_ls`` in
split mode, whose four AXI masters share one memory model; without D-caches every access
reaches the shared memory in program order and AMOs and LR/SC are AXI exclusive accesses, so
the memory is coherent by construction and every check above must pass on it (complex 1's data
master IDs are moved to 8 to 15 at the memory, so that the exclusive monitors, one per ID, are
not shared). ``cl_l2flush`` and the five programs of the extended test are left out (the pair
has no cluster page).

``tb_cl_coh_selftest`` (``make test-cluster-coh``, part of ``make test``) runs the checker alone
on thirteen hand-written sequences: six that RVWMO allows (values passed between the cores and
an AMO chain, store buffering, bytes of one word stored by both cores, a load of an AMO's value
before the AMO retires, also when its bytes match older stores one by one) must pass without an
unresolved load, and seven that break one rule (read-read, write-read, read-write, a core
reading its own older store, two AMOs reading one store, a store between a paired LR and SC, a
value never stored, a value stored only later) must each fail.

``cl_ipc`` and ``cl_rst_traffic`` were run by their own targets in both configurations
(``make test-cluster-ftl-cl_ipc``, ``-channel-cl_ipc``, ``-ftl-cl_rst_traffic``,
``-channel-cl_rst_traffic``), with ``cl_mp`` in both as the check that the base test's split into
``power_on``, ``release_reset`` and ``run_loop`` left the other tests' runs unchanged; all six
pass (``cl_mp`` in 30 839 and 33 791 cycles, the figures below). ``cl_ipc``: core 0 alone 54,501
instructions in 36,779 cycles in ftl (IPC 1.482), 6,521 in 8,421 in channel (0.774); both cores at
once 36,779 and 36,779 cycles in ftl (100.0 %), 8,422 and 8,426 in channel (100.0 and 99.9 %); no
D-side L1 miss in the window in ftl, 267 per core in channel; the program's counters 2
instructions more than the window, the same cycles. ``cl_rst_traffic``: the reset 7,964 cycles
after the fetch enable plus 922 ps (ftl), 6,709 plus 523 ps (channel), held 24 and 33 cycles, with
1 and 2 bursts outstanding on the L2's master (147 and 129 accepted before it); the second run's
programs end at cycles 60,411 and 81,798 (11,397 and 11,009 records of core 0 checked by its
model), no coherence violation, no unresolved load. The rest of this paragraph is of the run
before these two programs:
``make test-cluster-ftl`` and ``make test-cluster-channel`` (the
runs of ``make test-cluster``; ``cl_l2tag`` by its own targets after them): 39 passed, 0 failed,
3 known failing (``cl_stream`` in both
configurations, ``cl_upg`` in channel; :doc:`known_issues`, failing tests), the fourteen
earlier programs with the cycle counts below, unchanged by the measurement monitor and the bus
error checker. ``make test-cluster-ls`` was not rerun with them (it runs none of the new
programs; on the source before, the eight programs of the validation system passed in both
configurations). Figures of the new programs (ftl, channel): ``cl_l2lat`` 9 and 9 cycles from
the L1 miss to the critical word answered (7 and 7 from the request's handshake to the
critical beat; 16 per core), 15.80 and 21.00 cycles per dependent L2-hit load in the retirement
trace; ``cl_upg`` 35 and 44 cycles (16 per core; in channel 31 of the 32 measured stores take 43); ``cl_stream`` 10.47 and 20.59 cycles per line
per core, at most 2 and 1 requests outstanding; ``cl_buserr`` 4 load access faults, 16 and 32
cluster records; ``cl_wrerr`` one NMI 5 cycles after the B; ``cl_l2inj`` one fault;
``cl_l2tag`` one corrected record. Cycles from reset, ftl and channel: ``cl_amo_cnt`` 22 168
and 27 451,
``cl_lrsc_cnt`` 15 188 and 17 990, ``cl_mp`` 30 839 and 33 791, ``cl_sb`` 33 998 and 39 334,
``cl_sb_miss`` 73 893 and 79 626, ``cl_mp_miss`` 67 040 and 73 410, ``cl_fshare`` 17 474 and
17 365, ``cl_evict`` 10 665 and 12 197, ``cl_l2flush`` 11 857 and 8 591, ``cl_tmsip`` 11 234 and
10 965, ``cl_l2ctl`` 18 008 and 10 628, ``cl_nc`` 17 642 and 17 022, ``cl_pinirq`` 11 037 and
10 050, ``cl_haltgrp`` 37 553 and 41 413; no model mismatch, no coherence violation and no
unresolved load. No relaxed outcome was counted without the fences (``cl_mp`` phase 3,
``cl_sb`` phase 2: 0). Rounds of ``cl_sb_miss`` in which both loads returned the round's value:
ftl 2 of 200 in phase 1, 35 of 40 in phase 2; channel 1 and 0 (there the second phase did not
bring the two loads after both stores). The extended test's figures (ftl, channel): MSIP take
from the record of the other core's ``MSIP`` store to the handler's first record 7.2 and 7.0
cycles on average (at most 10 and 8), from the rise of the core's MSIP input 9.2 and 9.0 (at
most 12 and 10); timer take from the rise of the MTIP input 9.0 and 9.2 (at most 9 and 12), 12
takes per run; pin interrupts 30 per core, E0 to the handler's first record 13.2 and 13.1 on
average, at most 17 and 18 cycles (target 20); ``cl_l2ctl`` (ftl): 8 ``L2CNT_AXIRD``, 7
``L2CNT_AXIWR``, 7 ``L2CNT_SNOOP``, 13 ``L2CNT_MISS`` and 7 ``L2CNT_VICTWB`` reads within the
bench's bounds, 4 memory checks after a clean or flush by address; ``cl_haltgrp``: 15 APB
transfers, core 1 halted 2 and 6 cycles after core 0; ``cl_dbgabs_mod``: every one of the 129
halts of core 0 with a read miss in flight, the halted loop's refill ending inside the first
command in 4, 6, 32 and 31 of the 32 steps of each first kind (x18 read, ``mscratch`` read, word
write, word read; the same in both), for the register commands 0 to 39 (ftl) and 1 to 40
(channel) cycles before the engine's answer; longest BUSY 52, 52, 408 and 280 cycles (ftl), 52,
51, 612 and 298 (channel) against the bounds 836, 842, 1209 and 861; no Modified grant among
core 0's 854 and 844 read responses. ``make test-cluster-coh`` passed on the
source before the FENCE's wait for stores held in an MSHR and with it.

Not checked by the cluster bench: IRIW (it needs four harts); ordering across addresses
outside the litmus programs' own checks (the checker is per address: the RVWMO preserved
program order and the global memory order are not built); loads from the peripheral port and
the AXI device region (taken unchecked; the AXI device region's values by ``cl_nc``'s own
checks); DMA through the TCM slave ports, NMIs from the pins, ``CLNMI`` naming core 1, halt-on-reset
and single step, a timer
compare or ``MTIME`` above 32 bits with a take, ``HALTSTS``'s pending-request bits; the
counters ``L2CNT_LOOKUP``, ``L2CNT_HIT`` and ``L2CNT_BINV`` beyond their relations and
``L2CNT_VICTWB`` beyond an upper bound; a reset of the debug or watchdog domain under traffic;
a double-bit tag error and the L2's AXI timeouts; bus errors on
NoSnoop accesses, instruction fills and a committed store's refill. Two faults planted in a copy of
``ib_cluster_regs`` (ftl) were caught: MTIP 16 counts late (``cl_tmsip``: the page model's
"MTIP low" at cycle 2,436) and ``L2CNT_SNOOP`` counting back-invalidations (``cl_l2ctl``: its
check 6 at cycle 3,457, before the bench's bounds are judged at the end); the other new checks
were not validated by planted faults, nor was the measurement monitor. The bus error
checker's rule was: with the L2's line-fill error flag tied low in a copy of ``ib_l2_axi`` (ftl),
``cl_buserr`` failed at cycle 979 (core 0's load of 0x8038_0004 retired, a load access fault
was expected).

FP unit bench
-------------

``tb_fpu`` (``dv/fpu``, ``make test-fpu``, part of ``make test``) tests ``ib_fpu`` alone in ftl
(channel has no FPU), with seed 1, random initial state and a cycle watchdog (40,000,000
cycles); it prints ``PASS fpu`` or ``FAIL fpu`` with the first mismatches. It is written from
:doc:`fpu` and the RV32F chapter of the unprivileged ISA: of the RTL it reads the package's
encodings and structs only. Expected results come from the reference model's RV32F arithmetic
(``dv/model/ib_ref_fp.cpp``, integer arithmetic written from the specifications, called over
DPI-C through ``ib_ref_fp_dpi_pkg``; its self-test is the ``fp`` group of ``make test-model``).
The driver writes the inputs after the falling edge and samples the outputs one time unit
later. Classes (one per file, package ``ib_fpu_tb_pkg``):

* ``ib_fpu_op``: one operation, its model result and the cycles of its life;
* ``ib_fpu_opgen``: operations (every one; the FMA group most often) and operands biased to
  zeros, subnormals, the least and largest normals, large and small exponents, short
  significands, infinities, quiet and signalling NaNs; per operation, operands constructed so
  that the exact result lies on a rounding tie (an odd multiple of half an ulp of a sum; a
  product of a small odd factor and a cofactor with 25 significant bits; a product or quotient
  that is an odd multiple of 2^-150; k + 1/2 for the conversions to integer; odd integers of 25
  bits for the conversions from integer), overflows, underflows, cancels or is exact. The
  rounding mode is one of the five for the operations that round, any 3-bit value for the
  others;
* ``ib_fpu_sb``: the scoreboard and the chapter's commit, kill and completion model (see the
  file header): every response matched by tag and compared with the model (result, fflags,
  dst_int, rd); a response only for a committed, live operation, once, in completion order,
  never before max(t + L, commit cycle), and exactly then when every earlier-completing
  operation was answered before and no queue entry of a killed operation can be ahead;
  ``rsp_valid_o`` and ``rsp_o`` held until taken; requests refused exactly when the completion
  slot is reserved, the divider busy (or until the cycle after the flush that killed its
  operation) or eight operations are in the unit (the bench counts the possible queue entries
  of killed operations as an upper bound and does not decide in between); ``idle_o``;
* ``ib_fpu_cov``: ``cg_fpu``, sampled for every checked response: operation x rounding mode x
  class of a for the operations that round, class of a, b and c per operation, operation x
  rounding mode x flags over the flag combinations each operation can raise, operation x
  operand construction, operation x rounding mode for results the model rounded from an
  exact tie (the model reports ties through ``ib_ref_fp_last_tie``). Verilator ignores
  ``binsof``, so the crosses are drawn over the
  operations whose bins can all occur; ``make test-fpu`` fails unless every bin was hit
  (``ib_cov_report.py --check``);
* ``ib_fpu_driver``: phases of 5,000 operations in turn: stream (a request every cycle,
  commit at once, no stall; every other stream phase the FMA group only, which must be taken
  every cycle), mixed (gaps, commit delays, ``rsp_ready_i`` low one cycle in six, flushes),
  single (one operation at a time: every latency checked exactly) and stall (``rsp_ready_i``
  low in bursts of up to 15 cycles, late commits, more flushes); a refused request is kept,
  replaced or withdrawn; asynchronous resets in the middle of a cycle under traffic (the first
  after 20,000 to 40,000 cycles, then every 150,000 to 300,000), after which nothing of the
  operations in flight may answer; a drain at the end in which every live operation must
  answer.

``tb_fpu_regfile`` checks ``ib_fpu_regfile`` against an array model (three reads a cycle,
write-through in the write cycle, registers compared after their first write); the two write
ports never write one register in a cycle there, because the unit's assertion stops the run.
``test-fpu-refuse`` elaborates both units in channel (Verilator lint) and requires the
configuration error.

Measured by ``make test-fpu`` (seed 1): 1,000,007 operations checked (1,050,538 accepted,
50,484 killed by flushes, 662,786 with the exact latency checked) in 3,368,897 cycles with 16
resets under traffic; the FMA-only stream phases had 125,003 of 125,016 cycles with a request
taken; 756,228 requests refused, 442,766 of them with eight operations in the unit; 117,148
checked results rounded from an exact tie; ``cg_fpu`` 1,372 of 1,372 bins; the simulation ran
44 s on one core (``make test-fpu`` 110 s with both builds from scratch at ``FPU_JOBS=2``).
Seeds 2 and 3, run once by hand on an earlier build of the bench (without the refusal and tie
counters and the tie cross, otherwise the same): 1,000,007 operations checked each, passed. Two faults planted in
copies of the unit's package (RNE without ties to even, a flush that kills nothing) were
caught (:doc:`fpu`, *Development checks*).

Netlist tests
-------------

Two tests run on channel's synthesized netlist in Icarus (``dv/netlist``, ``make
netlist-xcheck`` and ``make netlist-test``; not in ``make test`` and not in CI; both take the
synthesis of ``ib_top`` of :doc:`implementation`, which the targets make or bring up to date
through the flow's synthesis step and never commit). The netlist is simulated with the
platform's standard-cell models (``verilog/stdcell``, the RVT files and ``empty.v``), zero
delay, and with the project's own models of the three RAM macros of channel
(``dv/netlist/fakeram_256x64.sv``, ``fakeram7_64x28.sv``, ``fakeram7_256x32.sv``, one body
``ib_nl_ram_body.svh``): one port, no write mask, latency 1, pin names of the macros' LEF and
liberty views. Unlike the Verilator models of ``rtl/common/tech`` they start unknown and keep
an unknown: an unknown chip enable or write enable makes the read data and the addressed word
unknown (every word with an unknown address), a read of an unknown address returns unknown,
the read data after a write is unknown; and each counts an unknown chip enable (or an unknown
write enable or address with a request) while the testbench checks.

The testbench ``ib_nl_tb`` starts from the unknown state: no initialization of any register or
RAM word. Every reset (``rst_ni``, ``dbg_presetn_i``, ``wdt_rst_ni``) is low from time 0 for 16
core cycles, every other input is idle and known, fetch is disabled. Inputs change at the core
clock's falling edge, outputs are sampled 0.5 ns after it. The clocks are the three of the
design at their ratios (core 2.36 ns, debug 10 ns, watchdog 20 ns).

``make netlist-xcheck``
  From the first core cycle after ``rst_ni`` rises, for 2000 core cycles with fetch disabled,
  every control output is known (0 or 1) in every cycle: the valids and readies of the three
  AXI ports (``m_axi_i_arvalid_o``, ``m_axi_i_rready_o``, ``m_axi_d_awvalid_o``,
  ``m_axi_d_wvalid_o``, ``m_axi_d_bready_o``, ``m_axi_d_arvalid_o``, ``m_axi_d_rready_o``,
  ``s_axi_awready_o``, ``s_axi_wready_o``, ``s_axi_bvalid_o``, ``s_axi_arready_o``,
  ``s_axi_rvalid_o``), ``periph_req_o``, ``fault_o``, ``safe_state_o``, ``reset_req_o`` and
  ``dbg_pready_o``; and every RAM macro's chip enable, with its write enable and address when
  it requests. The first unknown of each output is printed with its cycle. ``+NO_RESET`` runs
  the same check without any reset, the check's own test (it must fail).
  ``NL_TOP=ib_top_ls`` runs the check on the split-lock top (its synthesis through the flow with
  ``IB_UNIT=ib_top_ls``): both port sets' control outputs, ``dbg_pready_o`` and ``ls_err_o``,
  ``NL_LS_LOCK=1`` (lock mode, the default) or ``0`` (split mode).
``make netlist-test``
  The program ``NL_PROG`` (default ``isa_alu``, built by ``dv/sw.mk`` for channel) from the
  ITCM with its own self-check. The registers without reset start from arbitrary known values
  (``NL_INIT``, a seed, default 1): the D input of every flip-flop cell without a reset pin of
  the netlist (the list ``ib_nl_init.svh`` is generated from the netlist by
  ``dv/netlist/netlist.mk``, which fails when it finds none) is forced to a value of the seed
  during the reset and released before ``rst_ni`` rises; the RAM words stay unknown. Reason:
  from the unknown start (``NL_INIT=x``) the zero-delay gates pass on unknowns that the
  netlist's logic does not depend on (:doc:`implementation`, *Netlist tests*), so the unknown
  start is the reset check's, which starts every register unknown. After the reset both TCMs
  are written whole through the AXI
  slave port (32-bit INCR bursts of 256 beats; the image's bytes, zero elsewhere, so that no
  read meets an unwritten word; every B answered OKAY), then ``boot_addr_i`` is ``_start`` and
  fetch is enabled. The bench reads ``tohost`` through the AXI slave port every 256 cycles
  until it is nonzero. Pass: ``tohost`` = 1 (exit code 0 of the program's checks against the
  instructions' definitions), every read answered OKAY, the control outputs and the RAM
  controls known in every cycle, and no request on the AXI masters or the peripheral port,
  which the bench does not serve (a request fails the test at once).

Each run prints ``PASS netlist-xcheck`` or ``PASS netlist-test`` last, or ``FAIL`` with the
reasons; the target fails unless the run exits 0 and prints the PASS line. Logs in
``build/netlist``. Results are in :doc:`implementation` (*Netlist tests*). ``NL_NETLIST_IN``
names a netlist of the same top and source made by another run of the flow's synthesis step;
then the targets synthesize nothing. ``+INIT`` is refused with ``+XCHECK``.

Analysis of an unknown: ``+DUMP_CYCLE=<n> +DUMP_FILE=<vcd>`` (by hand, with the plusargs of the
run) writes the value of every net of the flat netlist at the sample point of core cycle n and
stops; ``dv/netlist/ib_nl_xtrace.py <netlist> <vcd> <net> [<cone.v>]`` walks back from an
unknown net through the cells with unknown outputs (functions from the platform's liberty
files) to the unknown registers, inputs and RAM outputs it depends on, evaluates the cone on
4,096 random assignments of those sources with every known net at its value, prints the first
cells whose simulated output is unknown but constant in every assignment, and writes the cone as
a module (sources as inputs, known nets as constants) for ``sat -prove`` in Yosys, which proves
for every assignment what the sampling shows.
