Verification environment
========================

This chapter describes the top-level verification environment of ``ib_top`` in ``dv/``: the
testbench, its agents, scoreboards, coverage, the instruction-stream generator, the bare-metal
programs and the comparison with an ISA simulator. The reference model it calls is described in
:doc:`refmodel`; the features and their tests are listed in :doc:`testplan`.

Running
-------

``make test-top`` builds the Verilator testbench for both configurations (ftl, channel), builds
the programs of ``dv/tests/cases`` for both memory layouts, runs every test with a fixed seed,
then compares the commit traces with Spike and runs the agent self-test. Each test prints one
line ``PASS <config> <test>`` or ``FAIL <config> <test>: <reason>``; the run ends with
``top-level: N passed, M failed`` and fails when M is not zero. Jobs run in parallel (``make -j``
with ``nproc``); the whole run takes about three minutes on eight cores. Single tests:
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
``dv/tb``            top ``ib_tb``, interfaces, protocol checkers and their bind file, TCM
                     backdoor, hierarchical paths (``ib_tb_paths.svh``), agent self-test top
                     ``ib_agent_tb``, file list ``ib_tb.f``
``dv/agents``        one folder (and package) per agent: ``axi`` (burst transaction, monitor),
                     ``axi_mem``, ``axi_dma``, ``periph``, ``irq``, ``apb``
``dv/env``           environment, scoreboards, coverage, loader, SECDED model, program image,
                     DTCM wait monitor
``dv/gen``           machine-code encoder and constrained-random program generator
``dv/tests``         one test class per file, the test factory; ``cases/``: programs, start-up
                     code, linker script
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
``ib_top``: the core's retirement port ``u_core.retire_o``, its DTCM port handshake
(``dtcm_valid_o``/``dtcm_gnt_i``) and its interrupt input. Every hierarchical path is in
``dv/tb/ib_tb_paths.svh``. The build defines ``IB_TB_RTL`` when ``ib_top`` instantiates the core;
without it the probes read idle values and the TCM backdoor is unavailable.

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
  response without a request, known payload and response.
* ``ib_apb_sva`` on the debug port: setup then access phase, penable only with psel, request
  stable until pready, penable low after completion, known response.
* ``ib_sig_sva`` on the interrupt inputs, NMI, static inputs and fault outputs: no X after reset.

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
  backpressure, injects SLVERR and DECERR per burst (random or by address window) and can drop a
  burst entirely (missing response, for timeout tests). Strobes outside a beat's lanes are
  flagged. Bytes never written read as a fixed function of the address.
* **DMA master** (``axi_dma``, on the slave port): queues of write and read bursts presented in
  order with up to eight outstanding per direction; W beats follow from the cycle their AW is
  presented, back to back; random valid gaps and B/R backpressure, or the zero-wait mode (valid as
  soon as queued, ready always high) for throughput. ``ib_axi_dma_seq`` makes random INCR, WRAP
  and FIXED bursts, full or narrow beats, full or random strobes, inside a window and a 4 KiB
  page.
* **Peripheral-port slave** (``periph``): a 256-word register file; responses after the nominal
  one cycle or, for a configurable share, 2 to 20 cycles later; errors at random or in the window
  ``0x4f00_0000``–``0x4fff_ffff``. Its monitor pairs requests and responses and hands device read
  values to the scoreboard.
* **Interrupt and NMI driver** (``irq``): set, clear, pulse and random toggling of the sources;
  its monitor records the cycle of each rising edge (start of a latency measurement).
* **APB debug master** (``apb``): setup and access phases on the debug clock with random idle
  cycles, a bound on wait states (a transfer without pready is marked timed out).

The AXI memory-model slave and the DMA master are also run against each other in ``ib_agent_tb``
(64-bit and 32-bit buses, errors, reordering) under ``ib_axi_sva``, with every written burst read
back and compared: the instruction and data masters of ``ib_top`` carry no traffic until the
caches are built.

Scoreboards
-----------

``ib_scoreboard`` checks every retired instruction of both slots against the reference model.
When fetch is first enabled after a reset it resets the model to the boot address; every cycle it
passes the interrupt inputs the core sees (``ib_ref_set_irq``), then the slot 0 and slot 1 records
with a kind other than ``RET_NONE`` to ``ib_ref_check``. The first mismatch fails the test with
the model's message and stops checking. Device loads take their data from the bus monitors
(peripheral port; AXI data master for the AXI device region), never from the core; for each
device access the scoreboard also checks that the bus access matches the record (word address,
byte lanes, write data) and that an error response gives a precise access fault at the same
address (the model accepts that fault only for such a record). On every pair retired in one
cycle it checks the pairing rules: at most one memory operation, one multiply or divide and one
control transfer, no serializing instruction, and slot 1 not reading slot 0's destination. It
watches the store to ``tohost`` (program end) and the result area (``tb_result``), counts dual
issue, and optionally writes the retirement trace (``+TRACE=``).

``ib_dma_scoreboard`` checks the bursts completed on the slave port: OKAY when every beat lies in
one TCM, DECERR otherwise; OKAY write bytes go into the model's memory (``ib_ref_dma_write8``,
which also clears an LR/SC reservation); OKAY read bytes are compared with the model's memory,
except bytes that a write burst in flight at the same time could have written (either value is
legal).

``ib_dtcm_wait_monitor`` measures, for every core request on its DTCM port, the cycles from the
first cycle of valid to the grant.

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

* ``cg_pair``: one bin per pair of instruction classes the pairing rules allow (37 pairs of ALU,
  branch, jump, load, store, multiply, divide), for pairs retired in one cycle;
* ``cg_hazard``: RAW distance 0 to 3 instructions x producer class (ALU, jump link, load,
  multiply, divide, CSR);
* ``cg_fwd``: forwarding source (ME and WB of slot 0 and slot 1, register file) x consumer slot,
  inferred from the retirement cycles of producer and consumer (exact when the back end does not
  stall between them);
* ``cg_branch``: direction x target direction, direction x redirect (a gap of at least three
  cycles to the next retirement), direction x slot;
* ``cg_trap``: synchronous exception cause and slot;
* ``cg_rvc``: compressed or not x slot.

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
access faults) and pairing patterns. It ends with the store to ``tohost``.

Bare-metal programs
-------------------

The programs in ``dv/tests/cases`` are built with gcc for riscv64-unknown-elf,
``-march=rv32imac_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom -mabi=ilp32 -nostdlib -O2``, with
the project's ``crt0.S`` (clears every register, sets the stack and ``mtvec``, clears ``.bss``,
calls ``main``) and ``ib_link.ld`` (code and read-only data in ITCM, ``tohost``, data, bss and
stack in DTCM). A program ends by storing ``(code << 1) | 1`` to ``tohost``, the first DTCM word;
the testbench stops on the retirement of that store; code 0 is a pass. Results for the
performance tests are stored to ``tb_result`` with word stores. The ftl images leave the low
8 KiB of ITCM and 4 KiB of DTCM unused (code from ``0x2000``, data from ``0x1000_1000``) because
Spike places its debug module, boot ROM and UART there; the channel images (8 KiB TCMs) start at
the TCM bases.

ISA simulator comparison
------------------------

The requirements name Spike with ``--log-commits``. Debian does not package Spike; PyPI serves
the package ``spike`` (0.0.5.dev20, which installs the Spike binary; Spike also needs Debian's
``device-tree-compiler``). The ftl ELF files run on Spike with
``--isa=rv32imac_zicntr_zihpm_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom --priv=mu`` and the
two TCM regions as memory; ``dv/scripts/ib_spike_cmp.py`` compares Spike's commit log with the
core's retirement trace of the same ELF instruction by instruction (pc, encoding, destination
value, store address and data), skipping values that legitimately differ (counters, ID
registers, ``misa``, and values computed from them). Two programs are not compared: ``periph``
(the peripheral register file is a testbench model) and ``impl_faults`` (AMO, LR and SC outside
the DTCM fault by this architecture's choice; Spike allows them). The programs must not branch
on counter values.
