Architecture
============

This chapter gives the structure of the core complex; each unit's chapter gives its
microarchitecture, and :doc:`interfaces` the contract between units.

Block diagram
-------------

::

                    +-------------------------------------------------------------+
   APB4 debug ----->| ib_dbg_apb -> ib_dbg_regs (run control; halt, step)         |
   irq_i, nmi_i --->| ib_irq_ctrl, ib_mtimer -> core interrupt request           |
                    |   +------------------------- ib_core ---------------------+ |
                    |   | F1 -> F2 -> DE -> IS -> EX -> ME -> WB                 | |
                    |   | ib_fetch    ib_idu     2x ib_alu, ib_mul,   commit,    | |
                    |   | (ib_bpu,               ib_div, ib_lsu       ib_csr     | |
                    |   |  PMP)                  (PMP)                (PMP regs) | |
                    |   +--+--------------+-------------+----------+------------+ |
                    |      | fetch        | data        | drain    | device       |
                    |   +--v-----+     +--v-----+  +----v-----+  +-v--------+     |
   AXI4 slave ----->|-->| ITCM   |<----| DTCM   |  | ib_dcache|  | dev      |---->|--> peripheral
   (DMA)  ib_axi_   |   | ib_tcm_|     | ib_tcm_|  | (D-cache,|  | bridge,  |     |    port
          slave     |   | ctrl,  |     | ctrl,  |  | uncached,|  | local    |     |
                    |   | scrub  |     | scrub  |  | device)  |  | regs     |     |
                    |   +--------+     +--------+  +----+-----+  +----------+     |
                    |   ib_icache -> ib_axi_imaster   ib_axi_dmaster              |
                    |   ib_fault: error events, timeouts, watchdogs -> NMI,       |---->| fault, safe
                    |   fault_o, safe_state_o, reset_req_o                        |     | state, reset
                    +-------------------------------------------------------------+

Shell and complex
-----------------

``ib_top`` is a shell (``ib_shell``) around one ``ib_complex``. The shell holds everything that samples an
asynchronous input or runs on another clock: the reset synchronizers (core reset, and the debug
reset in the debug and the core clock domains), the two-flop synchronizers of ``irq_i``,
``nmi_i`` and ``fetch_enable_i``, the debug APB domain with its crossing (``ib_dbg_apb`` and
its ``ib_cdc_handshake`` cells) and the windowed watchdog (``ib_fault_wdt``: its crossings and
its counter on ``wdt_clk_i``). ``ib_complex`` holds the rest (core, caches, TCMs with their RAMs,
AXI and peripheral interfaces, core-local register block, interrupt controller and timer, the
fault collector with the windowed watchdog's registers, the debug registers) on the core clock
alone; every one of its inputs is synchronous to ``clk_i``. The ports and behaviour of
``ib_top`` are those of the unsplit block: each moved synchronizer keeps its stages and its
reset.

=================================  ==========================================================
shell (``rtl/top/ib_shell.sv``)    complex (``rtl/top/ib_complex.sv``)
=================================  ==========================================================
``u_rst_sync_core``,               ``u_core``, ``u_core_clk_ctl``, ``u_tcm_sub`` (``u_itcm``,
``u_rst_sync_dbg``,                ``u_dtcm``, scrubbers, ``u_tcm_regs``, ``u_axi_slave``),
``u_rst_sync_dbg_core``            ``u_iside`` (I-cache, instruction master), ``u_dside``,
``u_sync_fetch_enable``,           ``u_dev_bridge``, ``u_local_regs``, ``u_irq_ctrl``,
``u_sync_nmi``, ``u_sync_irq``     ``u_mtimer``, ``u_fault`` (log, registers, retire
``u_dbg_apb``, ``u_wdt``           watchdog), ``u_dbg_regs``
=================================  ==========================================================

The split-lock pair ``ib_top_ls`` wires two shells and two complexes around the lockstep unit
(:doc:`lockstep`).

Pipeline
--------

Seven stages, two slots wide, in order; slot 0 is always the older instruction.

======  ==================================================================================
stage   work
======  ==================================================================================
F1      next-PC select (commit > execute > decode redirect > prediction > sequential),
        gshare, BTB and return-stack lookup, fetch-port request of the 64-bit block
F2      block data from ITCM or I-cache, error flags, write into the eight-halfword
        realignment buffer
DE      extract up to two instructions, expand compressed ones, decode both; six-entry
        instruction queue, bypassed when empty; direct-JAL redirect when the BTB missed
IS      pairing rules, scoreboard, intra-pair RAW check, register-file read (4 ports),
        forwarding selects
EX      two ALU pipes with Zba, Zbb, Zbs, Zbkb and Zicond, branch resolution and mispredict
        redirect, address generation and TCM request, multiplier stage 1, iterative divider
ME      TCM data, store-buffer forwarding, speculative store-buffer entry, multiplier stage 2,
        device access when oldest
WB      load alignment and ECC flags, in-order commit of both slots, traps and interrupts,
        register-file write (2 ports), store commit, retirement port
======  ==================================================================================

The pipeline control follows the handshaking between stages, result forwarding and the
2-cycle multiplier of "VSRV1 and VSRV2 RISC-V CPU Cores: Architecture, Design and
Implementation" (VLSI Solution Oy, 2026), sections 2.2 and 3.4.8, extended to two slots and
seven stages. The divider is an early-out radix-2 design rather than the fixed 17-cycle one
described there.

Latencies seen by a dependent instruction: ALU 0 bubbles (forwarding from ME and WB of both
pipes and write-through of the register file), load hit in a TCM 1, multiply 1, divide
early-out iterative. A correctly predicted taken branch costs at most one fetch bubble, a
mispredict four cycles.

Memory map
----------

All bases are fields of the configuration struct; defaults:

==================  ===========  ========  =============================================
region              base         size      use
==================  ===========  ========  =============================================
ITCM                0x0000_0000  config    fetch, loads and stores
DTCM                0x1000_0000  config    loads, stores, AMO, LR/SC
core-local          0x2000_0000  64 KiB    device (interrupt controller, timer, fault
                                           collector, TCM configuration; :doc:`registers`)
peripheral port     0x4000_0000  512 MiB   device, non-posted
AXI device          0x6000_0000  512 MiB   device; uncached fetch (instruction master),
                                           data through the AXI data master
AXI memory          0x8000_0000  2 GiB     cacheable: fetch through the I-cache, data
                                           through the D-cache
==================  ===========  ========  =============================================

An access beyond a TCM's size or to an unmapped address is an access fault without a bus
cycle. Device accesses are strongly ordered and never speculative: they wait until they are the
oldest instruction and the store buffer is empty.

Configurations
--------------

One struct, ``ib_pkg::ib_cfg_t``, parameterizes the block. Two shipped configurations:

=================================  ==================  ==================
field                              ftl (main)          channel
=================================  ==================  ==================
AXI data width                     64                  32
I-cache / D-cache                  32 KiB 4-way        4 KiB 2-way
ITCM / DTCM                        128 KiB each        8 KiB each
PMP regions                        16                  4
interrupt sources                  64                  16
gshare / BTB / return stack        1024 / 64 / 4       64 / 8 / 2
store buffer / D-cache MSHRs       4 / 2               2 / 1
=================================  ==================  ==================

The build selects the default configuration of ``ib_top`` with the define ``IB_CFG_CHANNEL``;
an integrator may instead pass ``ib_pkg::IbCfgChannel`` or an own struct as parameter ``Cfg``.

Clocks and resets
-----------------

Three clock domains: core (425 MHz), debug APB (100 MHz), watchdog (50 MHz). Every reset is
active-low, asserted asynchronously and released synchronously in its domain. The watchdog
domain holds the windowed watchdog of the fault collector (:doc:`fault`); the debug domain is not
built yet and its port answers PSLVERR (see :doc:`known_issues`).
