Integration
===========

Top level
---------

``ib_top`` is the top of one core. It is a shell (synchronizers, debug APB domain, windowed
watchdog) around the core complex ``ib_complex``, which runs on the core clock alone
(:doc:`architecture`, shell and complex) and holds three subsystems: ``ib_cpu`` (the core with
its TCMs, I-side and D-side), ``ib_local_sub`` (device bridge, core-local register block,
interrupt controller, timer, memory attributes, fault collector) and ``ib_dbg_sub`` (debug
registers, instruction trace); an integrator instantiates ``ib_top``, or
``ib_top_ls`` for the split-lock pair (:doc:`lockstep`, its ports), or ``ib_cluster`` for two
cores with the shared L2 (:doc:`cluster`; its complexes are built with ``InCluster``, which
``ib_top`` leaves at 0). Its parameter ``Cfg`` (``ib_pkg::ib_cfg_t``) defaults to
``ib_pkg::IbCfgDefault``: the ftl configuration, or channel when the define ``IB_CFG_CHANNEL``
is set. The file list ``rtl/top.f`` (read with ``-f`` from the repository root; it sets
``+incdir+rtl/pkg``) holds the design and the behavioral models of the RAM macros
(``rtl/common/tech``); elaboration and synthesis treat the macros as black boxes and leave
their models out.

Ports
-----

=====================  ===============================================================
group                  ports
=====================  ===============================================================
core clock, reset      ``clk_i``, ``rst_ni`` (asynchronous assert, synchronous release
                       inside)
static                 ``hart_id_i[31:0]``, ``boot_addr_i[31:0]``, ``fetch_enable_i``
                       (synchronized by two flops: fetch starts two cycles after it
                       rises; ``hart_id_i`` and ``boot_addr_i`` must be stable from
                       reset on)
AXI4 instruction       ``m_axi_i_ar*``, ``m_axi_i_r*``: read only, ID width 4, data
master                 width 64 (ftl) or 32 (channel)
AXI4 data master       ``m_axi_d_aw*``, ``m_axi_d_w*``, ``m_axi_d_b*``, ``m_axi_d_ar*``,
                       ``m_axi_d_r*``
AXI4 slave             ``s_axi_*``: into ITCM and DTCM at their core addresses; DECERR
                       elsewhere
peripheral port        ``periph_req_o``, ``periph_we_o``, ``periph_addr_o[31:0]``,
                       ``periph_be_o[3:0]``, ``periph_wdata_o[31:0]``; ``periph_rvalid_i``,
                       ``periph_rdata_i[31:0]``, ``periph_err_i``
interrupts             ``irq_i[IrqSources-1:0]``, ``nmi_i`` (level, held until taken)
APB4 debug             ``dbg_pclk_i``, ``dbg_presetn_i``, ``dbg_psel_i``, ``dbg_penable_i``,
                       ``dbg_paddr_i[11:0]``, ``dbg_pwrite_i``, ``dbg_pwdata_i[31:0]``,
                       ``dbg_pstrb_i[3:0]``, ``dbg_pprot_i[2:0]``, ``dbg_pready_o``,
                       ``dbg_prdata_o[31:0]``, ``dbg_pslverr_o``
watchdog               ``wdt_clk_i``, ``wdt_rst_ni``
faults                 ``fault_o``, ``safe_state_o``, ``reset_req_o``
=====================  ===============================================================

Peripheral port timing
----------------------

A request is one cycle of ``periph_req_o`` with address, write enable, byte enables and write
data. The peripheral answers with one cycle of ``periph_rvalid_i`` (read data and error) in a
later cycle, nominally the next; a later answer is legal. There is one access outstanding at a
time. The port follows the single-cycle non-blocking peripheral bus of "VSRV1 and VSRV2 RISC-V
CPU Cores: Architecture, Design and Implementation" (VLSI Solution Oy, 2026), section 3.4.12,
with a response strobe added so that a slow peripheral can answer late. The response timeout
is programmed in the fault collector (``PERIPH_TIMEOUT``, :doc:`fault`). After a timeout,
until the late response arrives, a new peripheral access completes at once with an error (an
access fault) and makes no request on the port; the late response is dropped.

State of the ports
------------------

The run-control debug unit answers the APB debug port (:doc:`debug`), with run control,
abstract commands and triggers. Every other port is driven by its unit. See :doc:`known_issues`.

Memories
--------

Each TCM is two banks of two 39-bit halves; a half is one ``ib_ram_sp`` of SizeBytes/16 words.
The RAM wrapper maps a half of the ftl TCMs (8192 x 39) onto four ``fakeram7_2048x39`` macros,
16 per TCM; a half of the channel TCMs (512 x 39) onto two ``fakeram_256x64`` macros, 8 per TCM.
The I-cache has one tag and one data RAM per way (:doc:`icache`): ftl 4 x fakeram7_256x32 (tags)
and 20 x fakeram_256x64 (data), channel flop tags and 20 x fakeram7_64x28 (data).
``make elab`` prints the macros it finds in each configuration.
