Known issues
============

Every failing test, missed target, feature not yet built and known weakness, a line each with its
reason. The README's list is this one. Tests listed in ``TB_KNOWN_FAIL`` of ``dv/tb.mk`` run in
``make test-top`` and print KNOWN-FAIL without failing the suite.

Failing tests and missed targets
--------------------------------

* The I-cache mispredict figure (``make test-top-ftl-axi-branch_perf``) is 3.992 cycles, worst
  single mispredict 4 and mean 4.000 over 290 mispredicts by the retirement trace, the ITCM's
  figures: a restart's lower block is answered at the hit latency also when its upper block
  misses or an allocation holds the RAM port, and fetch requests a restart target also with two
  requests outstanding. Both targets are met with little margin, as for the ITCM (below).
* The ITCM mispredict figure has no margin: every mispredict of the benchmark costs exactly
  four cycles, the penalty (branch retirement to the correct-path successor's retirement, less
  one: the redirect cycle and the four of the target from F1 to EX), the worst single mispredict
  included (``branch_perf``, checked in both configurations: ftl worst 4, mean 4.000 over 289
  mispredicts; channel worst 4, mean 4.000 over 507).
* ``branch_perf`` in channel checks the per-mispredict figures from the retirement trace (worst
  and mean, every mispredict of both measured runs measured on its own, so no learned pattern
  is needed) and the return-stack call loop (30 of 1,024 returns mispredicted behind 347
  mispredicted branches, bound one in eight); the run-difference figure and the taken-branch
  bubbles are printed only there: the 64-entry gshare does not learn the benchmark's reference
  pattern (the alternating run mispredicts 228 times against the random run's 279), so the
  difference of the two runs is not a mispredict cost. The benchmark was not resized for channel.
* Core clock at 425 MHz before placement: missed, after two attempts at the clock and a third
  set of changes (:doc:`implementation`). Best figures, on the core before the merge of the FP
  integration, the memory attribute regions and the coherent D-side (that merged source was
  not synthesized): ``make synth-hier`` (ftl) -397.6 ps at the slow corner (363.6 MHz, 32
  failing endpoints); ``make synth-hier IB_CFG=channel`` -472.9 ps (353.9 MHz, one failing
  endpoint). The remaining paths: fetch's registered room check (``room_q``) behind this
  cycle's I-cache response through the realignment buffer's next-cycle fill (both
  configurations; cut since by a late select on the response valid, measured unit by unit,
  :doc:`implementation`, *Timing changes of decode's take and fetch's room check*); in ftl eleven read registers of the D-cache's valid, dirty and pseudo-LRU arrays behind
  the registered read index (-55.7 ps) and twenty I-cache RAM address pins behind commit's
  redirect register (-22.2 ps). On the merged source (``make synth-hier``, ftl only):
  -742.8 ps, 3006 failing endpoints, nearly all on the coherent D-side's response path (the
  data master's B and R through the bridge, the coherent memory port and the uncached path into
  the LSU's stall and the D-cache read enable, all in one cycle) and one from the FP divider's
  completion through commit and the EX advance into
  fetch's ``room_q`` (-507.6 ps): :doc:`implementation`. Both are cut in the RTL since (the
  data master registers B, the D-side bridge's response channel and the uncached path's answers
  come from registers; the FP unit's acceptance, idle flag and integer completion come from
  registers, :doc:`implementation`, *Timing changes on the merged source*), measured only unit
  by unit (``make synth-unit``). ``make synth-hier`` (ftl) on the source of 56735df, with those
  cuts: -584.4 ps at WC (340.4 MHz, 1,101 failing endpoints, 437,120 cells and 109 macros; hold
  +15.3 ps at WC, +21.1 ps at BC). Its worst path runs from the ME stage's PMP denial through
  the LSU's DTCM sequence request, the AXI slave's write request and the ITCM's bank arbitration
  into fetch's double grant, its next PC and ``room_q``; the next, -297.9 ps, from the debug
  halt flag through fetch's PC into the I-cache's RAM pins. The TCM arbitration (requests of
  the cores last, grants into flops at the receivers), issue's take (a late select on the EX
  advance) and fetch's room check (a late select on the response valid) were restructured after
  that source; ``make synth-hier`` was not run on them, nor ``make synth-hier IB_CFG=channel``
  on any source since the merge. ``make synth`` (flat) was not run on
  this source (last: +9.3 ps on an older one).
* Layout (``make pnr``, :doc:`implementation`): not signed off. With the unit port budgets,
  port hold delays and crossing bounds of the current constraints, ten units are routed with
  no DRC violation, no unrouted net and positive slack at both corners (``ib_mtimer``,
  ``ib_irq_ctrl``, ``ib_dev_bridge``, ``ib_local_regs``, ``ib_tcm_regs``, ``ib_dbg_regs``,
  ``ib_dbg_apb``, ``ib_fault_wdt``, ``ib_axi_imaster``, ``ib_axi_slave``; worst setup +35.9 ps,
  ``ib_local_regs``; worst hold +10.7 ps, ``ib_tcm_regs``), on the RTL before the repairs that
  land with these constraints (``ib_axi_slave`` on the RTL of b853c88), nine of them with the
  port delays still taken from the ideal clock; ``ib_irq_ctrl`` again with the port delays taken
  from its own registers' clock (``make pnr-ib_irq_ctrl``, RTL of 4c34a3c): +132.9 ps setup at
  WC, +30.6 ps hold at BC, no hold buffer (130 before). ``ib_axi_slave``'s layout predates the
  TCM grant entries and its beat register's registered removal; with them it meets every entry
  before placement (+6.9 ps, ``make synth-unit IB_UNIT=ib_axi_slave IB_CFG=channel``), not laid
  out again.
  ``ib_me_stage`` now passes (``make pnr-ib_me_stage``, RTL of 4c34a3c: +1.0 ps setup at WC,
  +32.4 ps hold at BC, 0 DRC, 0 unrouted, no hold buffer; with the ideal reference it stopped at
  clock tree synthesis). ``ib_commit`` now passes (``make pnr-ib_commit``, RTL of 56735df, with
  the LSU's load result entered at 21 %: +5.6 ps setup at WC, +32.4 ps hold at BC, 0 DRC,
  0 unrouted, no hold buffer; with the load result at the ordinary 30 % it failed setup by
  -22.8 ps); its worst path, ``wb_i`` to ``csr_write_o`` (an ordinary output at 30 %), has
  5.6 ps left.
  ``ib_fault`` passes (``make pnr-ib_fault``, RTL of 4c34a3c, unchanged since: 25,041 cells,
  +38.1 ps setup at WC, +15.0 ps hold at BC, 0 DRC, 0 unrouted, no hold buffer; with the ideal
  reference it stopped at clock tree synthesis, 5,010 hold buffers). ``ib_dbg_trig`` passes on
  this source (``make pnr-ib_dbg_trig``: +21.1 ps setup, +65.9 ps hold, routed, 0 DRC; the
  load/store trigger results registered beside the ME register and due at 95 %). ``ib_tcm_ctrl``
  has its port budget entries (grants due at 89 to 96 %, read answers at 42 %, ``make synth-unit IB_UNIT=ib_tcm_ctrl IB_CFG=channel``) and fails
  before placement by -24.5 ps (-147.9 ps before its RAM address multiplexer took the core
  requests last, -442.3 ps before its arbitration was restructured), a miss on the RAM macros'
  address pins only: the LSU's EX request from the forwarded base register (due at 81 %), the
  core's take from its bank bit and the last AND-OR, whose unsized gate drives four macro pins
  in 175 ps (core B's bank bit -24.5 ps, core A's row bit 0 through the double read's increment
  -19.6 ps); every output, register and RAM enable meets before placement. Laid out (``make
  pnr-ib_tcm_ctrl``, RTL of e7bbc85, equivalent to the present RTL by the error events split's
  proof): routed, 12,511 cells and 8 macros, 0 unrouted nets, 0 DRC, -121.3 ps setup at WC on
  256 endpoints (the core request inputs at 81 %, ``core_b_req_i`` and ``core_a_req_i``, into
  the macros' address and enable pins, 75 endpoints, into registers, 157, and through the
  arbitration to the grant outputs, -59.5 ps), hold +10.2 ps at BC; -7.8 ps after the
  floorplan, -153.4 ps after clock tree synthesis. The clock tree reaches the macros about
  90 ps before the registers that the port delays are taken from, which the macro paths lose;
  the standalone layout also carries the double read's increment on core port A, which the
  DTCM instance ties off (first attempt).
  In ftl ``ib_tcm_ctrl`` fails by -215.5 ps (-330.7 ps before; ``make synth-unit
  IB_UNIT=ib_tcm_ctrl IB_CFG=ftl``: the same core request paths into four macros per half, the
  last gate driving eight macro pins, the double read's increment built as a chain, the
  double-read grant -38.9 ps, the read answers -32.5 ps against their channel entry of 42 %). ``ib_fetch`` still fails on the
  ITCM grants (``imem_gnt_i`` -107.6 ps, ``imem_dbl_gnt_i`` -624.5 ps, ``make synth-unit
  IB_UNIT=ib_fetch IB_CFG=channel``; -331.7 and -695.1 ps before): it uses them in its next-pc
  logic of the same cycle and meets them only if it takes them into a flop and advances on the
  registered grant, a fetch change not made.
  ``ib_dcache`` has its port budget entries, with its partners' in ``ib_lsu`` and ``ib_fault``,
  and fails before placement by -80.2 ps (1,477 endpoints, ``make synth-unit IB_UNIT=ib_dcache
  IB_CFG=channel``, 26,564 cells and 4 macros; -339.5 ps on 2,883 before the EX read request's
  change): the read's speculative valid (``rd_spec_i`` at 75 %, the LSU's base register region
  decode) through the grant's AND and the index multiplexer into the 64-set decode and read
  multiplexer of the flop tags (read registers and the write decode of every tag flop, through
  ``ib_ram_sp``'s one address) and the line state read registers; also ``rd_gnt_o`` from
  ``rd_oldest_i`` (-18.3 ps) and ``perf_miss_o`` from ``ms_line_i`` (-7.9 ps), logic not
  changed, met before (+30.7 ps). The data RAM addresses, the lookup's registers and the other
  outputs meet. ``make pnr-ib_dcache`` was started on the source before the change and stopped
  before it finished (after clock tree synthesis -520.8 ps at WC, 3,247 endpoints, all in the
  arrays); laid out again after the change (the layout entry below).
  The I-cache's units have their port budget entries (the units at the other ends:
  ``ib_axi_imaster``, ``ib_csr``'s cache control registers, and ``ib_fetch``'s response inputs,
  now due at 76 %) and meet them before placement (``make synth-unit IB_UNIT=<unit>
  IB_CFG=channel``, no failing endpoint); four are routed with 0 DRC, 0 unrouted nets and
  positive slack at both corners, no hold buffer (RTL of 56735df): ``ib_icache_maint``
  (``make pnr-ib_icache_maint``: +433.2 ps setup at WC, +22.1 ps hold at BC),
  ``ib_icache_plru`` (+48.0, +51.6), ``ib_icache_prefetch`` (+22.6, +19.8) and
  ``ib_icache_lookup`` (+9.7, +77.9; combinational, timed against the virtual core clock).
  ``ib_icache_lfb`` passes too (``make pnr-ib_icache_lfb``: 10,279 cells, +8.8 ps setup at
  WC, +41.1 ps hold at BC, 0 DRC, 0 unrouted; its allocation data due at 51 %, its block view
  at 57 %); ``ib_icache_arrays`` was not
  laid out (its synthesized netlist: +12.2 ps setup with the entries, -5.7 ps hold at BC on the
  RAM macros' write data, for the layout's hold repair).
  ``ib_csr`` passes (``make pnr-ib_csr``, RTL of 4586c08: 12,809 cells, +15.2 ps setup at WC,
  +26.4 ps hold at BC, 0 DRC, 0 unrouted).
  The other units are not laid out with these constraints: ``ib_idu``, ``ib_fetch`` and
  ``ib_trace`` were never laid out, ``ib_ex_stage`` not to the end (below).
* ``ib_lsu`` and ``ib_dcache`` layout (``make pnr-ib_lsu``, ``make pnr-ib_dcache``): missed
  after two attempts each (``ib_lsu`` three), with the RTL changes of the EX read request
  (speculative array read, core read selected last, narrow add of the set), the ME stall (a
  late select on the D-cache's answer valid), the DTCM grant (one flop) and, in the third
  ``ib_lsu`` run, the request valids' window hit as the last gate (:doc:`implementation`, the
  unit table). Best figures: ``ib_lsu`` (RTL of 7f3265f, equivalent to the present RTL) routed,
  9,602 cells, 0 unrouted nets, 0 DRC, -33.6 ps setup at WC on 19 endpoints, hold +27.6 ps at
  BC: the ITCM grant (``itcm_gnt_i`` at 89 %) into the kept-read flags, the ME valid into
  ``perf_sb_full_o``, ``dc_live_o`` and ``perf_dev_wait_o``, the D-cache answer valid into
  ``me_stall_o``, the sequenced-port grant into the reservation valid, and ``dc_deny_o``,
  ``dcs_req_o``, ``dev_req_o`` (-5.8 to -33.6 ps); the EX region decode into the TCM request
  valids, which failed the second run by -88.8 ps, meets. Before placement on the present RTL
  (``make synth-unit IB_UNIT=ib_lsu IB_CFG=channel``) ``perf_dev_wait_o`` misses by -68.9 ps
  (+14.2 ps on the laid-out RTL: the split's mapping differs), in ftl ``dcs_req_o`` and
  ``dev_req_o`` by -75.7 ps (``data_priv_i``). ``ib_dcache`` (RTL of e7bbc85, equivalent to the
  present RTL) routed, 30,456 cells and 4 macros, 0 unrouted nets, 0 DRC, -264.2 ps setup at
  WC on 3,334 endpoints, hold +28.0 ps at BC: the read's speculative valid (``rd_spec_i`` at
  75 %, the LSU's base register window hit) through the grant and the index multiplexer into
  the flop tags' read registers and write decode (3,122 endpoints), the MSHRs' active flags
  into ``core_idle_o`` and the MSHR outputs (-172.5 ps), ``cache_ctl_i``; -252.6 ps after
  clock tree synthesis, -520.8 ps at that stage on the first attempt's RTL.
  ``ib_dcache`` needs the flop tags read at two addresses with the core's
  selected after the read multiplexer (the ``ib_ram_sp`` wrapper takes one address).
* ``ib_ex_stage`` (``make pnr-ib_ex_stage``, RTL of 0532bd0, unchanged since): -29.4 ps setup
  at WC after global routing on 37 endpoints (the load/store trigger results registered beside
  the ME register, ``me_trig_fire_q``); stopped in detailed routing, not finished (first
  attempt).
* Unit budget exceeded (``make synth-hier IB_CFG=channel`` with the third set of changes, the
  one failing endpoint): the I-cache's response leaves ``ib_icache`` at 62 % of the cycle and
  ran through fetch's realignment buffer and queue into ``room_q`` (inputs are due at 30 %).
  Fetch now forms the room check for each response case and the response valid selects one
  (``make synth-unit IB_UNIT=ib_fetch IB_CFG=channel``: 357 ps from ``imem_rsp_valid_i`` to
  ``room_q``, 1,134 ps before; 62 % of the cycle and 357 ps is 77 %, measured with the response
  valid at the ordinary 30 %); ``make synth-hier`` was not run on the change. With the I-cache's unit entries the response reaches ``ib_fetch`` at 76 % (``imem_rsp_i``,
  ``imem_rsp_hi_i``, ``imem_rsp_valid_i``; ``imem_hi_valid_i`` 77 %): the cache enable register
  through the fill buffer under allocation, the lookup's compared tag (49 %), its hit and block
  (67 to 70 %) and the hit decision of ``ib_icache``'s glue, selected in ``ib_cpu``'s glue by
  the response valid. Fetch's path from the response data into ``room_q`` (about 1,305 ps,
  measured with the ITCM's data at 42 %) does not fit behind 76 %; ``ib_fetch`` was not
  synthesized with both changes. A tag compare on the lookup stage's own address alone, or a
  registered response, would cut it.
* ``make netlist-test`` from the unknown start (``NL_INIT=x``) fails on the zero-delay gate
  simulation's pessimism, not on a design fault (:doc:`implementation`, *Netlist tests*: RTL
  argument, and the unknown address bits proved constant on channel's netlist and on that of
  ``ib_top_ls``); the target starts the registers without reset from a seed (``NL_INIT=1``)
  and passes; only seed 1 was run. The reset check keeps the unknown start and passes.
* Mutants stage (``make mutants``, :doc:`mutants`): of the 30 faults (27 drawn on one commit, three
  drawn again after a merge changed their lines), 29 are marked killed and 1 is waived (M05).
  The four survivors of the landed source's run got stronger checks, each run with the stage on
  this source: M12 and M24 (not observable at the ports of ``ib_top``, argued in
  :doc:`mutants`) are killed by the new unit proofs ``formal-ib_decoder`` and
  ``formal-ib_lsu_seq``, M22 by the new testbench assertion of the load-store unit's WB stage,
  M27 by a HIGHEST read in ``irq_rand``'s handler. The other 26 rows were not run again on this
  source (their tests and limits changed: ``rand``, ``rand_pmp``, ``reset_traffic``,
  ``irq_rand``, ``dbg_regs``, ``dbg_step``, ``dbg_regacc`` have tighter cycle limits, checked
  against their runs on the unmodified source only). All 31 rows (with the directed M31) ran on
  this source in one ``.ci/run`` on a clean clone: 30 killed, M05 waived. That ``.ci/run`` took
  2,503 s (42 minutes) on a machine shared with two layouts, the mutants stage 1,170 s of it and
  ``make test`` 1,159 s: above the half hour the requirements aim at.
* ``axi-ic_err`` and ``axi-ic_mlp`` failed in channel on the source with the coherent D-side
  (``ic_err``: "no error beat in the window of pf_next: scenario not reached"; ``ic_mlp``: at
  most two instruction reads outstanding where three are expected) and passed without it; both
  pass in both configurations since their programs start the scenario after a delay loop
  (``ic_mlp`` then reaches four reads outstanding in channel). Their scenarios depended on the
  timing of the start-up code's last D-side traffic; what in the I-cache's fills and
  prefetches that timing changed was not analysed.
* ``irq_dc_xlat`` fails in both configurations (``TB_KNOWN_FAIL``): requirement 3 (20 cycles) is
  not met behind an SC's or AMO's exclusive write on non-cacheable AXI memory. From the write's
  grant to its B the operation cannot be flushed (a successful SC or AMO is performed once and
  must retire), so the latency is the take's 14 cycles plus the time from the write's grant to
  ME's completion: with B 10 cycles after the last W, worst 33 cycles for the amoadd.w (both
  configurations; 31 before the data master registered B and the uncached path its answers,
  which add two cycles to the write's answer); takes during the AMO's exclusive read and the LR
  stay within 20 cycles. The LR/SC increment now shows 14 cycles, not because its SC's write
  stopped holding the interrupt: the test raises the interrupt 0 to 23 cycles after its marker,
  and that sweep no longer reaches the SC's write, which comes a cycle later since the LR's
  answer does (31 cycles at the sweep's last step before): the test's sweep is too short to
  measure that case. A slower B adds its time; the bound is the B timeout of ID 3.
* After ``mcachectl`` enables the D-cache while a store is still to drain, drained stores stay on
  the uncached path until a cycle with no drain request and no store held in the cache
  (``ib_dcache_cacheable``, ``st_nc_q``): the cache does not know which stores of the store buffer
  are older than the enabling write, so younger stores drained before such a cycle are written
  to memory too (and to their line if it is cached), one at a time on the uncached path. A store
  stream that keeps the store buffer from ever emptying keeps them uncached for as long
  (correct, slower); not measured. The mcachectl write is taken to commit alone (serialized
  issue): a store committed in the same cycle would be missed.
* With the D-cache disabled, a whole-cache walk (clean, flush, invalidate) does not wait for a
  posted uncached store to reach memory; only FENCE's wait for the posted-store flag orders it
  (reasoned, not tested).
* A store drained after ``mcachectl`` disables the D-cache still writes a line that is in the
  cache (the :doc:`dcache` chapter's rule; software cleans before disabling).
* Cluster streaming (``make test-cluster-ftl-cl_stream``, ``-channel-cl_stream``, listed in
  ``CL_KNOWN_FAIL``): missed. Both cores loading 32 lines each that hit in the L2 receive a line
  per 10.47 cycles each in ftl (target 4, the architecture's cluster section) and per 20.59 in
  channel (8, eight 32-bit beats a line, :doc:`l2`). The L2 is not what limits it: each core's
  D-side L1 has at most its MSHRs' requests outstanding (the monitor's count: 2 in ftl, 1 in
  channel) and asks for a line every 10.68 cycles in ftl and 21.00 in channel, so a core's load
  stream cannot reach a line per four cycles whatever the L2 delivers (each L2 hit answers its
  critical word 9 cycles after the miss, ``cl_l2lat``); the L2's rate behind more requests is
  not measured at the cluster level.
* Cluster upgrade latency in channel (``make test-cluster-channel-cl_upg``, listed in
  ``CL_KNOWN_FAIL``): missed. A store to a line Modified in the other core takes up to 44 cycles
  from its L1 miss to the last beat of the answer that makes the line unique (31 of the 32
  measured take 43, 42 from the request's handshake); target 40 (the architecture's cluster section, which
  names no configuration). In ftl it takes 35 (``make test-cluster-ftl-cl_upg`` passes): in
  channel the snoop's dirty data and the answer are eight 32-bit beats each instead of four
  (reasoned from the beat counts; the 8 cycles are not traced stage by stage).

Features not built
------------------

* Coherent L1 interface (:doc:`coherence`): the D-side L1 (``ib_dcache_l1``) speaks it with
  the MESI states (valid, unique, dirty flops, not under the tag parity), its snoop port, and
  ``ib_dside`` bridges it to the data master (``ib_dcoh_axi_bridge``) in ``ib_top``; in
  ``ib_cluster`` it reaches the L2 (:doc:`cluster`). The dirty data a snoop takes leave
  through the snoop line, not as the L2's WriteBack.
* I-side L1 (``ib_icache_l1``): the memory side's timeouts reach it as per-ID expire and
  quarantine vectors beside the response channel, not as response beats (several IDs can
  expire in one cycle); an L2 without timeouts ties them low. No unit bench drives
  ``ib_icache_l1`` alone: its coherent channels and their assertions run only inside
  ``ib_top`` behind ``ib_icoh_axi_bridge``, and the I-cache unit bench tests ``ib_icache`` with
  ``ib_axi_imaster``.
* D-side L1: a line invalidated for a tag parity error (its address is lost) leaves without an
  Evict; the L2's directory then still counts the core (a later snoop answers was-present
  clear), and a directory that checks presence strictly (the coherent unit bench, which
  injects no parity error) would flag the core's next request of the line. A clean line with a
  double-bit error found while the evict line is busy (or while a buffer line or an MSHR holds
  the line) is kept rather than dropped, so the next access finds the error again; no test
  makes that coincidence.
* D-side L1: the LR's coherent handling (a ReadUnique on an LR miss, the upgrade an LR hit of
  a Shared line starts) runs only in the coherent bench's directed requests (an LR miss, an LR
  hit of a Shared line, an LR of a line whose every upgrade fails): its random LR/SC pairs read
  without ``lock``, the AXI bridge of ``ib_top`` grants every line Exclusive, and no cluster
  test checks it.
* D-side L1: a store waiting for an upgrade answered with an error is reported with class
  fatal at the answer and dropped by its next lookup even when a to-Invalid snoop took the line
  while the upgrade waited (the L2 then answers with data): a store that a ReadUnique could
  still perform is lost (reported, never silent).
* D-side L1: a store of a disabled cache to a Shared line writes the copy and keeps it clean (the
  WriteNoSnoop writes memory), so no dirty Shared line arises; no test disables the cache with
  Shared lines in it.
* D-side L1: CBO.INVAL of a line that a fill granted Modified drops the dirty data the L2
  passed on (the cache cannot tell it from the core's own stores: no per-line record of the
  grant); the interface chapter lets inval drop dirty data, so the coherent bench accepts it.
* D-side L1: the snoop path, the Shared state, the upgrades, the evict line and a Modified
  grant are exercised only by the coherent unit bench (``make test-dcache-coh``, all four
  modes pass in both configurations, seeds 1 and 2); the AXI bridge of ``ib_top`` never snoops
  and grants Exclusive only.
* An LR's exclusive read follows the uncached-read rule (the oldest instruction), not the device
  rule: older stores may still wait in the store buffer; the LR forwards their bytes as any load
  and the exclusive pair still brackets the later SC.
* The first beat of an AXI slave exclusive write into the DTCM also waits while the core's data
  port carries any SC or AMO write (its address is not compared, being late), not only one into
  its region.
* A region write takes effect without a refetch; the software sequence of :doc:`registers` ends
  with ``FENCE.I``. A line left in a cache after a region change without the sequence is neither
  hit nor allocated, but a dirty one is still written back (stated there).
* Shared L2 (:doc:`l2`): ``ib_l2`` is built in RTL (both configurations), checked by
  ``make lint`` and ``make elab`` as a top of its own and inside ``ib_cluster``, and by its unit
  bench (``make test-l2``, :doc:`verification`); its figures are measured only in the cluster
  (hit latency 7 cycles from the request's handshake; streaming limited by the L1s, above).
* Two-core cluster (:doc:`cluster`): ``ib_cluster`` (two complexes in their cluster variant,
  the L2, the cluster register block with timer, MSIP, halt groups, L2 control, injection and
  counters, the cluster fault collector, the debug APB split) is built in RTL, checked by
  ``make lint`` and ``make elab`` in both configurations, by one smoke test
  (``make test-cluster-smoke``) and by the cluster bench (``make test-cluster``,
  :doc:`verification`, cluster bench): coherent accesses of AXI memory by both cores, AMOs,
  LR/SC, fences, D-cache and L2 evictions and L2 flushes, bus errors of the L2's line reads and
  of a write-back, the L2's data and tag error injection; the rest of its behaviour (below) is not
  simulated. Of the cluster targets the L2 hit (9 cycles, within 14) and the upgrade (35 in
  ftl, within 40; 44 in channel, missed) are measured, streaming is measured and missed (above),
  and the two-core IPC of dc_ftl_ipc is measured and met (``cl_ipc``, Two-core cluster below).

* Formal proofs of the I-cache's and the D-cache's control.
* The layout (``make pnr``) is not part of CI; CI runs lint, elab, test, coverage, formal and
  mutants.
* Split-lock, split mode: the ``ls_split_*`` tests (:doc:`lockstep`, *Verification*) run eight
  existing tests on each port set under its own environment (program pairs from ITCM and AXI
  memory, ``rand``, ``irq_rand``, ``dma_wait``, ``dc_rand``, ``reset_traffic`` beside ``rand``).
  Not run in split mode: the debug tests other than ``ls_split``'s visits (one APB port, one
  debug reset), the fault, ECC, scrub, I-cache and exclusive-access tests, the trace tests; no
  split-mode test configures AXI error injection or peripheral-port errors (the agents of port
  set 1 have them, unused).
  Port set 1 has no D-cache or I-cache RAM backdoor and no core-write observation of its TCMs
  (``ib_tb_vifs`` p1: ``dc_bd``, ``ic_bd``, ``tcm_wr`` null), so tests that use them cannot run
  on it. ``ls_split`` itself still checks complex 1 with its own retirement checker and a short
  hand-encoded program (port set 1's masters, peripheral port and interrupts idle).
* Instruction trace: no unit bench of ``ib_trace`` in the repository (a bench outside it was
  run on an earlier source); the unit is tested at the top level by the trace tests of
  ``make test`` (``TB_TRACE_TESTS``, both configurations, all passing).
* Floating point (RV32F), ftl (:doc:`fpu`, *Core integration*): decode, issue, execution,
  commit and completion, ``fcsr``, ``mstatus.FS``/``SD``, ``misa.F``, the retirement fields and
  completion records and debug access to the FP registers are built. An FLW to FP-reader pair
  loses 2 cycles (integer loads 1); a misc operation with an FP destination (FSGNJ, FMIN, FMAX,
  FMV.W.X, FCVT.S.W[U]) reaches its FP reader 4 cycles after its request (the unit's latency is
  2: the commit that releases its result is registered). Every CSR instruction on ``mstatus`` (not only on FS) waits until no FP
  operation is in flight, up to the 16 cycles of an FDIV; a trap handler's first ``mstatus``
  access can wait that long (interrupt entry itself does not). The FP register file has no
  reset (RV32F leaves its values undefined): a program that reads an FP register before writing
  it sees the flops' power-up values.
* The RV32F integration is not synthesized: ``make synth-hier`` was not run on it, so its timing
  at 425 MHz is not reported. Paths to watch: the FP unit's refusal (``req_ready_o``, from the
  uop's operation and the unit's registered state) in EX's advance, the unit's response into the
  EX FP operands (forwarding), the announced next response into the IS holds.

Weaknesses
----------

* Netlist tests: zero-delay simulation (no cell or wire delay, no timing check); one program
  (``isa_alu``); the reset check runs with fetch disabled and no traffic, 2,000 cycles; the
  RAM models are the project's own, written from the macros' pin lists and the one-port,
  no-mask behavior, not from a vendor model. The check on ``ib_top_ls`` (``make netlist-xcheck
  NL_TOP=ib_top_ls``, lock and split mode, :doc:`implementation`) has the same limits, with
  both port sets idle.
* Layout: the stated port budgets of ``syn/ib_unit.sdc`` (``ib_port_budget``) come from the
  synthesized units measured so far (:doc:`implementation`, *Layout of channel, unit by unit*);
  ``ib_fetch``, the D-cache, ``ib_trace``, ``ib_lsu`` and ``ib_tcm_ctrl`` have
  ports that fail their budgets (the I-cache's units meet theirs; its entries rest on the glue
  of ``ib_icache``, which is not laid out alone, counted at 25 ps a gate, not measured)
  (``make synth-unit IB_UNIT=<unit> IB_CFG=channel``, WC, before any wire): ``ib_fetch``'s request outputs (``imem_req_o``, ``imem_deny_o``, ``imem_itcm_o``,
  ``imem_dbl_use_o``) and decode view (``fe_valid_o``), combinational through the PC select from
  the commit and EX redirect valids, which arrive at 30 % (registers in their senders, without
  entries there), and the TCM grant inputs below; the LSU's EX request to a TCM
  from the forwarded base register (607 ps after ``ex_rs1_i``, entered at 74 and 81 %), the
  TCM's bank select in front of the RAM address pins and the requester's grant use (-24.5 ps in
  ``ib_tcm_ctrl``, -624.5 ps in ``ib_fetch``; ``ib_axi_slave`` and ``ib_lsu`` now meet their
  grants); the EX base register's region decode into the LSU's TCM request valids (-80.4 ps in
  ``ib_lsu`` after the layout's floorplan, -88.8 ps routed, on the source before the window
  hits; with them it meets, routed); the same EX request's speculative valid into
  the D-cache's flop tags and line state (-80.2 ps in ``ib_dcache``). The LSU's ME stall now
  meets its entry behind the D-cache's answer (a late select, the answer due at 45 %). The EX
  address chain (WB result, forwarding, address add, TCM or D-cache request and grant) is
  longer than one cycle across its units: RTL paths that entries cannot make meet (misses of
  the unit port budget rule), not fixed here. The rest of the advance chain (``ib_ex_stage`` ``ex_ready_o`` at
  73 %, issue's take, fetch's queue and room check) now fits: the take is a late select on
  ``ex_ready_i`` (``de_take_o`` 192 ps after it, due at 83 %) and fetch meets ``de_take_i`` at
  83 % (+64.7 ps, ``make synth-unit IB_UNIT=ib_fetch IB_CFG=channel``). ``ib_ex_stage``,
  ``ib_dbg_trig`` and ``ib_csr`` meet every budget after synthesis (worst +47.8, +126.4 and
  +6.4 ps; ``ib_csr``'s on the source of 56735df, ``instret_i`` into ``minstret``), also the
  three chains that were longer than the cycle: the WB result into the
  multiplier (+423.1 ps), the load/store trigger compare into its register beside the ME
  register, and the WB round trip before ``minstret``'s increment; of the three only
  ``ib_dbg_trig`` was laid out again (``make pnr-ib_dbg_trig``: +21.1 ps WC setup, +65.9 ps BC
  hold, routed). The port delays of a unit are taken from the clock at one of its own registers
  (balanced clock trees): the skew between that register and the register at the other end of a
  boundary is not modelled, and a combinational unit (``ib_dbg_trig``) keeps the ideal clock. A
  port tied to a constant in channel (``ib_commit``'s FP result) is held at its value
  (``ib_port_const``), so the layout does not time paths that the chip does not have; in ftl it
  is timed. The die size rule assumes a square core and the 96 nm pin pitch of M4 and M5.

Verification infrastructure

* Repeated testbench code: the cluster smoke bench (``dv/cluster_smoke/tb_cluster_smoke.sv``)
  repeats about forty lines of the cluster bench's harness (``dv/cluster/tb_cluster.sv``: clock,
  reset and the peripheral-port answers), and the cluster bench's validation top
  (``tb_cl_ls``) repeats its set-up blocks; the smoke test's shared AMO counter is also a
  program of the cluster bench (``cl_amo_cnt``), so the smoke bench could be folded into it.
  ``ib_test_atomic_irq`` (a TCM test, outside the D-cache frame) repeats the watcher of the
  handler's peripheral store of ``ib_test_irq_axi_base``. The new
  ports of the complex's cluster variant are tied off in both ``ib_top`` and ``ib_ls_core``
  with the same lines.
  The programs ``cl_l2inj`` and ``cl_l2tag`` share their injection sequence; not yet folded
  into ``cl_asm.h``. The interrupt D-cache tests share their take count, delayed raise and
  checked take (``ib_test_irq_axi_base``) but still repeat the shape of their round loops,
  marker counts and AR watchers, each with its own conditions and messages.
  ``ib_test_dc_lsu`` repeats about twenty lines of ``ib_test_dc_rand``'s program loop and
  memory comparison, ``ib_test_dc_lsu_irq`` the interrupt stimulus set-up of
  ``ib_test_irq_rand`` and ``ib_test_irq_cost``, ``ib_test_dbg_absdone`` the abstract-write
  steps of ``ib_test_dbg_absord``, and ``cl_dbgabs.S`` the halt loop of ``cl_haltgrp.S``
  (``duplicates``); not yet folded into shared bases. Likewise ``ib_test_amo_rl_order`` repeats
  the DMA observer set-up of ``ib_test_dbg_absdone`` and ``ib_test_dbg_absord``, its program
  ``amo_rl_order.S`` one case's steps for the second, ``lr_sc_dma_sweep.S`` ten lines of
  ``lr_sc_dma.S``, and ``region_cross.S`` the set-up runs of ``periph.S`` and
  ``periph_timeout.S``.
* The instruction-fetch region check (``ib_ifetch_region_monitor``: every instruction-master
  read in a line of the image or the next one) runs in ``ras_reset`` (image in the ITCM: no read
  at all) and in the tests whose image has its entry point in AXI memory (``axi-prog``,
  ``axi-ftl_ipc``, ``axi-branch_perf``, ``axi-trace_prog``, the I-cache tests, ``ic_rand``); it
  did not fire in any of them (both configurations). Tests with a TCM entry point that fetch
  code they place in AXI memory (``axi_excl_mem``, ``pma``, ``fault_axi_i``) and the TCM-image
  runs of ``prog`` do not run it. Its rule allows the line after every line of the image, data
  lines included, so a wrong-path fetch one line past any part of the image is not caught.
* Mutants stage: the top-level tests of the table end a hang at cycle limits of a few times
  their measured length (``rand``, ``rand_pmp`` and ``rand_sys``, ``reset_traffic``,
  ``irq_rand``, ``dbg_regs``, ``dbg_step``, ``dbg_regacc``, ``dc_rand``, ``ic_uncached``; the
  ``fault_*`` and ``dc_envcfg`` tests had limits of 100,000 and 200,000 cycles already), within
  the 900 s wall-clock limit at the about 350 simulated cycles a second of an unoptimized build
  on the loaded machine (``irq_rand`` in channel: 57,000 cycles in 161 s). ``prog`` (M07's
  ``prog:traps``) and the other program and I-cache tests keep 2,000,000 cycles (not every
  program's length was measured): a fault that hangs one of them runs into the wall-clock limit,
  which is no kill.
* Mutants stage, M05 waived: the load unit's TCM response flag reset to 1 survives its tests;
  argued to have no effect (it is read only under the ME valid, which is reset), not proved
  (:doc:`mutants`, *Survivors*).
* The proofs of ``ib_store_buffer`` and ``ib_axi_id_timeout`` hold within the environment rules
  they assume (no push when full or in a flush cycle, a commit only with a speculative entry; a
  start only on a free ID, responses only for an outstanding or quarantined ID, a limit below
  15); the store-buffer reference keeps four address and data bits per entry.
* ``irq_rand`` and ``dbg_rand`` generate their programs at run time from ``$urandom``, which in
  Verilator draws from the same generator as the random initial state of
  ``+verilator+rand+reset+2``: a change of the RTL's set of variables (a module split with no
  change of behaviour included) gives them other programs for the same seed, and so other cycle
  figures. With ``+verilator+rand+reset+0`` (no random initial state) they do not change.
* The reference model takes a slave-port write at its report (the cycle after its TCM grant)
  and an SC at its retirement, three cycles after the SC's DTCM grant: a write into the reserved
  granule granted in the SC's grant cycle or the two after it reaches the model before the SC,
  so the model expects a failure where the load-store unit chapter's order gives a success (a
  mismatch). ``lr_sc_dma_sweep`` applies its writes to the model itself in the chapter's order;
  the other tests use the write monitor's order and land no such write in that window
  (``lr_sc_dma`` starts its SC after the write's B; ``atomic_irq`` writes a window of its own).
  Found by reasoning while writing ``lr_sc_dma_sweep``; the model is unchanged.

Core and fetch

* Return stack: a restore sets the pointer and the top entry from the checkpoint; entries below
  the top that a longer wrong path overwrote (two or more returns followed by calls before the
  redirect) are not restored. Measured: ``branch_perf``'s call loop, 0 of 1024 returns
  mispredicted behind 256 mispredicted branches (ftl), 30 of 1024 behind 347 (channel, two
  entries); ``prog:trap_ras`` passes (fewer than one mispredict per iteration).
* Faults that the top-level tests missed in an earlier planted-fault run on an older source
  (not rerun; not part of the table of :doc:`mutants`): reserved SYSTEM encodings decoded as
  legal (no test executes them); predictor training and history faults that only cost cycles.
* ``mcycle`` and the event counters do not count while WFI gates the core clock.
* A device access, AMO, SC or cache-block operation that PMP or a trigger stops completes in its
  second ME cycle (the registered fault flag that keeps the PMP check out of the ME stall), one
  cycle later than an unregistered decision would.
* The LR/SC reservation sees a D-cache eviction one cycle after the D-cache makes it (the pulse
  is registered in the LSU): an eviction in the cycle before an LR enters ME invalidates that
  LR's reservation (an SC that could have succeeded fails); an SC that starts in the cycle of
  its line's eviction is failed by the D-cache's own lookup (the line is gone and nothing
  younger refills it while the SC holds ME). That argument is reasoned from the D-cache's
  lookup and the LSU's port rules; no test aims an eviction at the cycle of an SC's start
  (``dc_resv`` and ``lr_sc_dma`` pass in both configurations).
* An AMO or SC on the DTCM waits for every store drained to the D-cache to be performed, so
  that ``.rl`` orders it behind a store still held in an MSHR or awaiting its B. ``amo_rl_order``
  starts ``amoswap.w.rl`` and ``sc.w.rl`` behind an uncached store whose B comes 300 cycles
  after its W and behind a store miss whose refill answers 300 cycles after its AR, reads the
  DTCM words through the slave port meanwhile (one word about every 30 cycles) and passes in
  both configurations; a copy of the RTL whose AMO and SC start without ``dc_wr_idle_i`` fails
  it in all four cases. Not run: an AMO or SC behind a store merged into a load miss's refill,
  behind the upgrade of a line granted Shared, or with an interrupt during the wait. Its start
  can so wait a whole refill or B behind an older store to AXI memory (still interruptible: the
  sequencer has not started); that latency is not measured.
* The LSU takes the DTCM grant into one flop in ``ib_lsu_port`` (``dtcm_gnt_q``, the raw grant)
  and another in ``ib_lsu_seq`` (``gnt_q``, the grant of its own request): two flops of one
  grant. The port's flags rely on the TCMs never granting without a request: ``ib_lsu``
  asserts it for the ITCM and DTCM data ports (``a_itcm_gnt_req``, ``a_dtcm_gnt_req``) and the
  TCM controller of its ports (simulation only, no formal proof of the TCM). The D-cache's
  read, drain and sequenced-port grants come from registered state without the port's valid
  (valid/gnt: a grant without a request is legal), and the LSU takes each of them only
  together with its own request; ``ib_dcache_l0`` asserts that a port's lookup enters L1 only
  from a request and its grant (a read only with its full valid). Found by reading the RTL,
  not by a test. With the registered grant the reservation is cleared
  by a granted SC write one cycle later (in the cycle ME completes); the order of a slave-port
  write against the SC is tested by ``lr_sc_dma_sweep``: 128 SCs with a write reported at every
  cycle from 6 before to 6 after the SC's check or grant cycle (into the reserved word, another
  word of the granule in either bank, or the next granule); the SC must fail exactly when a
  write into the granule was granted before the SC's write. It passes in both configurations; a
  copy of the RTL whose DTCM SC check ignores a write reported in its own cycle fails it at
  offset 0. Not tested: slave writes racing an SC while an interrupt withdraws its request.
* The fetch room check of the next cycle counts, for the queue's two-entry credit, the
  instructions that would be extracted before the consistency check; before a repair that is
  more than are extracted, so the request of the cycle before a repair can be held back where
  the check on the cycle's own state would have let it go (the repair drops it anyway).

Floating-point unit

* Unit bench (``make test-fpu``): one seed of 1,000,000 operations in CI. The acceptance check
  decides refusals exactly only where the bench can count the unit's contents: while a queue
  entry of a killed operation may still be present (it counts until it reaches the head) the
  bench accepts either answer when the count is between its bounds, and it checks the exact
  latency only for responses no such entry can precede.
  ``tb_fpu_regfile`` never writes one register from both ports in a cycle (port 1 over port 0
  is not run: the unit's assertion stops the run). ``cg_fpu`` crosses the operation with the
  rounding mode and the operand class, and the operation with the rounding mode and the flags,
  not all four at once (most bins of a four-way cross cannot occur and Verilator ignores
  ``binsof``, so they could not be excluded). The bench was run
  against two planted faults only (:doc:`fpu`), not against the mutants stage.
* The reference model's RV32F arithmetic was cross-checked with the host in four rounding
  modes (RMM only against hand-derived vectors); FMADD's flags only against hand-derived
  vectors (the host's ``fmaf`` is a library routine).
* One FDIV or FSQRT at a time, the next 14 cycles after the previous one; the recurrence runs
  its 13 steps for special operands too (fixed latency).
* Completion-slot conflicts cost a cycle: a misc operation three cycles after an FMA
  operation, and an FMA or misc operation that would complete with the divider, wait one
  cycle; the slot of a killed operation stays reserved.
* Combinational paths of the interface the core integration must budget: ``req_ready_o`` from
  ``req_i.op``; ``rsp_valid_o`` from ``commit_i`` (a result presented in its commit cycle).
* ``make synth IB_UNIT=<unit>`` writes the unit's timing report, then fails on the closing
  summary, which reads the report of ``ib_top``.

Floating point at the top level (tests)

* The FP tests need the core's FP retirement interface (``ib_fp_done_t`` in ``ib_pkg``): on an
  RTL without it the testbench runs the model without F (``IB_TB_FP_IFACE`` undefined) and the
  FP tests of ``TB_FTL_TESTS`` fail, as they must there.
* The model's FP registers are zero after reset, the core's are undefined (RV32F): the programs
  and the generator write every FP register before reading it; a read of an unwritten FP
  register is not checked (it would be a mismatch).
* Flags are compared per instruction with the model (completion records, integer-destination
  records) but with Spike only where software reads them (``fflags``, ``fcsr``).
* ``fp_tput``'s slopes carry the ``mcycle`` read's uncertainty of a few cycles at each end
  (the dot product's 0.508 FMADD per cycle is above the 0.5 that one FLW per cycle allows; the
  independent stream measures 1.000 cycles per FMADD).
* Not in the random stream: FLW and FSW to AXI memory through the D-cache and to device
  regions, C.FLWSP and C.FSWSP (the stack pointer is a random register there; they run in
  ``fp_arith``), FP ops under trigger halts and single-step, FP instructions in U mode.
* ``cg_fp_cls`` and ``cg_fp_flag`` are filled by ``prog:fp_class`` whatever the random
  stream hits; the other FP bins by the random tests and programs (all 270 bins hit in the run
  against the FP integration). The full per-configuration coverage check of ``make test-top``
  was not run here (it needs every test of the configuration).

Caches and AXI masters

* D-cache read port: the L1 registers take a read on ``rd_valid_i`` and the read's grant, not
  on the speculative valid that made its array read (``rd_take`` in ``ib_dcache_l0``); that the
  full valid implies the speculative one is a rule of the LSU, checked by assertions in
  simulation (``ib_lsu``, ``ib_dcache_l0``), not by the cache's logic. While a load waits in EX
  behind the divider or the FPU, its speculative read holds the cache's walk step, sequenced
  port and drain for the whole stall (the drain went on during a divide before); no test
  measures that cost. Found by reading the RTL. ``ib_dcache_l0`` asserts that at most one
  requester takes L0 per cycle and that each take's lookup is the one in L1 in the next cycle;
  which requester wins when several could (the priority order itself) is stated only by the
  grant terms and the lookup's selection, not by an assertion of its own.
* ``dc_lsu`` and ``dc_rand`` pass (channel) on a copy of ``ib_dcache_l0`` whose read grant
  leaves out ``!l1_read_waits`` (a read granted while the read in L1 will wait behind a pending
  one); the copy was not run against the other tests, and it was not shown equivalent or
  inequivalent. The other six faults planted on the path between the LSU and the D-cache fail
  ``dc_lsu`` (test plan).
* PMP and fetch: the I-cache's PMP gate is per fetch block and its reads are lines: a block
  with one executable granule is read, and so is the rest of its line; the next-line prefetch
  checks the first granule of its line only. A region that must see no instruction read is
  aligned to 32 bytes (``axi-ic_spec`` uses 64-byte regions).
* Device fetch: an interrupt taken after a device block was read (the pipeline empty, the read
  made) discards it and reads the block again after the handler; device code runs one block
  at a time after the pipeline drains (the rate is in the README).
* Fetch after a restart to halfword 0 or 1 of its block: the eight-halfword realignment buffer's
  room check (registered a cycle ahead, before the double response's instruction lengths are
  known) holds back the request after the double-width one (:doc:`fetch`), so the stream behind
  the two blocks of that response loses one fetch cycle. That is dual-issue throughput, not the
  penalty (every mispredict of ``branch_perf`` costs four). Kept: the requirements fix the
  buffer at eight halfwords.
* I-cache double grant: the upper block is answered with the lower one only when it hits in the
  read of the grant cycle; a restart whose target line is still in a fill buffer (its allocation
  pending) gets the lower block from the buffer at the hit latency and the upper block, from the
  same buffer, one cycle later, so the stream behind the target loses that cycle. A parity error
  of the second tag copy is found only when its set is looked up as the request's own set (the
  upper block's fast path only declines).
* I-cache RAM port: a restart's read goes before a pending allocation write, so restarts in
  consecutive cycles delay the write (the line stays in its fill buffer and keeps answering);
  no bound is argued beyond one write per cycle without a restart, and no test aims restarts at
  every cycle.
* D-cache: a wrong-path load may still start a refill (a miss allocates before the load's
  branch resolves); a bus error on that refill is reported by the data master (event, no trap).
* D-cache: an uncached read of AXI memory (cache disabled) waits until its load is the oldest;
  an interrupt taken before the load commits makes it read again.
* D-cache: after a write timeout the next write on the same ID waits for the late B
  (quarantine); a slave that never answers stops the write-backs (the NMI reports it).
* D-cache: the write-back buffer has two lines in ftl (write IDs 4 and 6) and one in channel,
  where a B latency of 20 cycles costs the miss streams nothing (``make
  test-top-channel-dc_wb_stream_b20``; :doc:`dcache`, performance). A waiting request is still
  looked up again only when a buffer line can be loaded, also when it needs no victim line; a
  CBO clean or flush and the FENCE.I clean complete when the whole buffer is idle, not only the
  line they wrote; a dirty victim or walk line whose set and way a busy buffer line was copied
  from waits for that line's B even when the way holds a newer line (conservative matches,
  reasoned from the rules, not measured).
* D-cache: two write-back completions in one cycle (a B on one write-back ID and the other's
  timeout, or two timeouts) are serialized by the bridge's response channel, the second one
  cycle or more later (held per ID); no test makes the two coincide (``make test-dcache`` and
  ``fault_axi_d`` time out one write at a time); the rule is reasoned.
* D-cache: an AMO, SC or cache-block operation or FENCE.I answered "again" completes at the first
  execution after which no interrupt is requested until the work it then starts has ended
  (:doc:`dcache`, forward progress; ``irq_dc_fencei``, ``irq_amo_evict``, ``irq_amo_nc``). What a
  handler can still undo at every take: a ``cbo.clean`` or ``cbo.flush`` of a line the handler
  writes, or a FENCE.I behind lines the handler dirties, needs the write-backs of those lines
  without an interrupt (a handler that stores to more lines needs a longer window); an AMO's line
  that the handler itself flushes or invalidates (a CBO or whole-cache operation on it) is refilled
  again; a handler's own exclusive access or store to a non-cacheable AMO's word makes the AMO read
  again; in a coherent configuration snoops that take the line each time undo an AMO's or SC's
  refill or upgrade (the pinned way is a victim choice only). With takes some thirty times the take
  cost apart these cases complete, each take aimed at the work it would undo (both configurations,
  ``make test-top-<cfg>-irq_amo_flush``, ``-irq_cbo_dirty``, ``-irq_walk_wide``, ``-irq_amo_ncst``,
  ``make test-cluster-<cfg>-cl_amo_prog``; figures ftl, channel): ``irq_amo_flush`` (48 AMOs and 48
  LR/SC increments whose line the handler flushes or cleans, a take at most every 1,500 cycles
  raised at the operation's refill: each done after at most one take, worst 282 and 270 cycles from
  the previous operation against the bound 510 and 526), ``irq_cbo_dirty`` (64 ``cbo.clean`` and
  ``cbo.flush`` of a line the handler makes dirty, the take raised at the CBO's write-back: at most
  one take each, worst 299 and 287 cycles, memory holds the handler's and the program's words at
  each CBO's retirement), ``irq_walk_wide`` (FENCE.I and the ``mcachectl`` clean-all under handlers
  that dirty 16 lines, takes 1,200 to 1,800 cycles apart raised at a walk's write-back: every round
  within its bound, worst FENCE.I round 465 and 993 cycles against bounds of 3,544 to 4,104 and
  3,484 to 4,044, worst clean-all round 304 and 996 against 1,552 to 1,776 and 1,492 to 1,716) and,
  for snoops, ``cl_amo_prog`` (two cores, 300 turns of AMOs on one word, on the two halves of one
  line and on neighbouring lines, and LR/SC increments of one word, then 200 back-to-back LR/SC
  increments, random memory latency: worst AMO 103 and 108 cycles against 600, worst LR/SC increment
  70 and 90 against 2,400, no SC failed) and ``irq_amo_ncst`` (64 AMOs on non-cacheable memory whose
  word the handler loads and stores, the take raised at the exclusive read: at most one take each, 5
  takes, worst 352 and 332 cycles against 552). Not run: a take interval shorter than the work (the
  operation then does not complete, as the rule says), and a handler's own exclusive access (LR, SC,
  AMO) to a non-cacheable AMO's word (reasoned). An AMO whose own refill failed faults on its next
  lookup only if that is the next lookup of the sequenced port and of the same line; otherwise it
  refills again.
* D-cache: FENCE and FENCE.I, the start of an AMO or SC (on the D-cache or the DTCM) and the
  end of an abstract command of the debug unit wait for the D-cache's flag of performed stores
  (``wr_idle_o``), which is low for two cycles after any store drained to the D-cache, also one
  that hits a unique line: such a fence, atomic or command completes two cycles later than the
  empty store buffer alone would allow, and one behind a store held in an MSHR (a store miss, a
  store merged into a refill) waits for that line's refill (reasoned from the flag's terms; the
  AMO and SC do not decode ``.rl``, so a plain one waits as well). In the coherent L1 a refill
  granted Modified (a load miss answered with the line dirty) holds the flag low as a store
  does, so all of these, an abstract command that stores nothing included, can wait for the
  refill of a load, also of a load flushed by a halt; no test measures that wait (reasoned from
  the MSHR's dirty flag). The cluster's L2 grants a ReadShared Shared or Exclusive only
  (:doc:`l2`, Transactions), so in ``ib_cluster`` no refill is granted Modified and that wait
  does not arise there: ``cl_dbgabs_mod`` saw no Modified grant among core 0's read responses,
  and its register commands answered with the halted loop's refill landing up to the answer's
  own cycle, without waiting for it (ftl and channel). The coherent interface allows a Modified
  grant (:doc:`coherence`, Transactions): an L2 that passed dirty data on would bring the wait
  back (reasoned).
* D-cache: the completion of a timed-out write with W beats still owed is not exercised by any
  test (``fault_axi_d`` times out B with the W beats accepted): the AXI memory model has no rule
  that holds WREADY low past the timeout (its stalls hold every channel for at most
  ``stall_max`` cycles); not written. The injection hooks are tested on a store hit's word and a
  fill's tag, not on a fill, scrub or AMO word.
* D-cache: a tag parity error invalidates the line with its address unknown: the event carries
  the set and way, and the reservation is cleared when it lies in AXI memory in that set (a
  reservation on another line of the set is cleared too, so its SC fails); with the cache
  disabled, uncached reads do not see dirty data still in the cache (software cleans before
  disabling).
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
* I-cache unit bench (``make test-icache``): no bit is flipped in the tag or data arrays (tag
  parity is reached only through the injection port, data parity not at all), the timeout
  injection input of the instruction master is tied low, the timeout limit is 200 cycles in
  every run and the performance-event outputs are not connected. A block may be answered with
  err up to 4 x limit + 4,000 cycles after an error beat or stall covered it, so a line wrongly
  allocated from an erring fill is caught only by its data after that window.
* The I-cache chapter does not say that a line invalidate is never pulsed while another one
  runs; ``ib_icache_maint`` asserts it (``a_linv_single``) and the unit bench keeps to it.
  Whether the core can commit a second ``micinval`` write before a line invalidate delayed by
  allocation writes ends was not analysed.
* Coherent D-cache bench (``tb_dcache_coh``): a request that comes while the L1 holds a snoop
  of its line not yet answered (taken, its answer's beats not all accepted) is checked against
  the directory that snoop's answer leaves, not the one before: the L1 changes the line's state
  at the snoop's lookup and may ask from the new state before the answer reaches the L2 (a
  CleanUnique of the line a to-Shared made Shared), and the bench cannot see when the lookup
  ran. A CleanUnique asked from a unique line just before the L1 took a to-Shared snoop of it
  is therefore not caught in that window. The snoop mode's upgrade races (a to-Shared answer
  held while a store upgrades, a to-Shared snoop of a Shared line whose CleanUnique the L2
  holds) are reached by its directed section in both configurations; ``DCC_KNOWN_FAIL`` is
  empty.
* Coherent D-cache bench (``tb_dcache_coh``): a load miss asking ReadShared, a store miss
  ReadUnique and a store or AMO to a Shared line CleanUnique are checked by directed requests
  only; in random traffic the bench cannot tell which access made a request. The other core's
  writes go only to words no store of the core waits for, so the order of two cores' writes
  to one byte is never decided by the bench. The history check accepts any earlier value of a
  byte back to the last one shown: a lost store is found by a later load or the final memory
  comparison, not when the data leaves. An SC whose line a snoop takes after the SC's grant is
  checked through evict pulses and its data only (no other core's write races it). Its random
  reads never set ``lock`` (LRs run in the directed requests only), and upgrades are answered
  with errors in the directed requests only (a random one would drop a store the reference
  cannot attribute to it). The L2's
  record of whether a WriteBack left the line (victim, flush) or kept it (clean) comes from the
  evict pulses. Mode ``excl`` accepts a clean line that leaves without Evict (the AXI bridge's
  contract); mode ``mei`` a line given up at a to-Shared snoop, and a line the L2 records
  Shared leaving without Evict (an L1 without a Shared state). No injection phase (``tb_dcache`` covers the error injections) and no bridge
  timeouts (only error answers flagged as timeouts). Snoop IDs are 4 bits, two snoops
  outstanding at most.

Debug

* The debug cover points (``cg_dbg``) declare two bins as ignored: an exception-action trigger on
  a load and on a store in slot 1 of a pair (no test makes one); the trigger kind of a hit is
  inferred (load or store when a fired trigger has LOAD or STORE set and the instruction is one).
* Not tested at the top level: ERR 4 from a parity error of an abstract access (an
  uncorrectable DTCM word and an AXI timeout at the reset value of the limit are tested);
  writing HIT = 1; CHAIN of trigger 3 read back; a trigger chain mixing EXEC with STORE (EXEC
  with LOAD is tested); abstract commands with MPRV set while halted in M-mode (tested halted
  in U-mode, ``dbg_trigger``); the APB timeout at clock ratios other than the three of
  ``dbg_timeout``, ``dbg_timeout_c200`` and ``dbg_timeout_dfast``. The random trigger test uses
  ACTION 0 only for exact load/store triggers.
* An error of a store command's store found after it entered the store buffer (uncorrectable
  read-modify-write word, failed write-allocate refill, an error answer on B) goes to the fault
  collector only and is not ERR 4, although the command waits until that store is performed (as
  the debug chapter specifies).
* Code written by memory commands into AXI memory is not seen by the I-cache until the debugger
  invalidates it (a CSR command on the I-cache control CSRs); ITCM writes are seen.
* Without DCTRL.STOPCOUNT the performance counters count the events of the command sequences
  (issue, D-cache misses); ``minstret`` never counts them.
* A timed-out APB access whose request never entered the crossing leaves nothing behind, so
  each following access also waits the full 256 debug cycles until the core clock runs again.
* The D-cache checker of the testbench tells an abstract command's AXI device write from a
  program's by the core's debug-halted state at its AW handshake (``dbg_memacc`` makes a
  program device store after one); a program store whose AW would come while the core is
  halted is not possible by the debug chapter (a device store is performed before it retires,
  and the halt waits for it), and would go unchecked.
* The terms that CSR writes without refetch added (WB registers into the commit redirect's
  refetch decision, IS and EX registers into the issue decision) are in the source of the
  channel ``make synth-hier`` run and in none of its failing endpoints; in ftl they are not
  measured (the ftl run of that source did not finish).
* Abstract commands other than GPR accesses take two cycles more than before CSR writes stopped
  refetching (``dbg_abs_lat``, ftl and channel: CSR 14, TCM read 16, TCM write 17, peripheral
  read 19 cycles): the issue stage
  holds a CSR instruction behind a writing CSR instruction in debug mode too, where the command
  sequences need no hold (they read a CSR they wrote three or more instructions later);
  exempting debug mode is not done.
* Trigger compares and the second predictor read of the double-width fetch are timed only as
  part of the synthesis runs above.

TCMs, PMP, interrupts, fault collector

* Smepmp: ``mseccfg`` has no Zkr seed bits (USEED, SSEED read 0) and no pointer-masking field
  in ``mseccfgh`` (reads 0). RLB lifts the lock of the ``pmpaddr`` below a locked TOR entry as
  it lifts the entry's own lock; no directed program writes that register while RLB is set
  (only ``rand_pmp`` programs 4 and 7 may), and the Spike comparison does not cover it.
* AXI slave exclusive monitor: the race of a core write granted just before or during an
  exclusive write's decision is closed (the decision is made with the first beat's grant, the
  first beat waits while a core write into its region may be granted on the other bank); the
  rule is checked by the assertion ``a_excl_atomic`` in every test that runs the slave. A
  multi-beat exclusive burst is atomic only up to its first beat's grant: a core write into its
  region granted between its beats lands between them (AXI exclusive bursts of more than one
  beat are rare; the data master's own exclusives are single transfers). The clears are
  conservative (a write granted after an exclusive read's monitor set but before its beats may
  fail the later exclusive write).
* Smepmp cover points (``cg_smepmp``, ``cg_smepmp_nomatch``) take the deciding entry from
  the reference model's state, not from the RTL's PMP; an entry the model and the RTL disagree
  on would show as a model mismatch first. Mode changes by MPRV are not sampled (the record's
  privilege is used).
* ``ib_excl_ref_monitor`` leaves an exclusive write unjudged (either answer allowed) when a
  core write, another write burst in the region or another ID's exclusive read of the group
  falls between the read's AR and the write's B without being definitely before the write's
  AW; only the atomicity of an EXOKAY is checked then. ``ib_dma_write_monitor`` attributes a
  TCM write to an undecided exclusive burst by its word: a failed exclusive write followed in
  the write path by another burst to the same word is taken as written and reported at its B,
  so ``axi_excl_race`` runs with that monitor off (its windows' contents are not checked, the
  program does not read them) and ``axi_excl_sc`` keeps one burst per word in flight.
* The scoreboard accepts an access fault of a core-local access whenever the core-local block
  answered it with an error (``ib_scoreboard``, core-local faults), also where the reference
  model predicts a mapped register: a register the block refuses wrongly (page 5 included) is
  not caught by the scoreboard, only by the programs' own checks and the model's unit vectors.
* The other master of ``axi_excl_mem`` (``ib_axi_mem_peer``) writes a shared word only when
  the core's exclusive read of it is accepted (so that pair must fail); writes at other times
  (between a successful exclusive write and the instruction's retirement, or to other words of
  the monitored range) are not exercised. The AXI memory model's monitor covers the bytes of
  the exclusive read, not a larger granule.
* ``ib_dc_checker`` counts an AMO's attempts as OKAY exclusive writes of one word in a row;
  failed SC.W of a loop on the word count as well, which can only make it accept a retry-limit
  fault where none is due (a fault the DUT does not take is never expected). No test issues
  an SC.W to another word of its LR's granule (the pairing rule the checker enforces).
* ITCM double read after a fetch restart: a double read whose first block is not granted reads
  the other bank for nothing; a read-ahead word with an error that is fetched again before its
  write-back is granted is reported twice (two records of one error).
* A TCM write-back of a corrected word is cancelled by any write to its 64-bit word and dropped
  when its bank's register is full; those errors wait for the scrubber's next pass. A scrubber
  starving under a requester that takes its bank every cycle takes one bank cycle per
  starvation period (``TCM_SCRUB_STARVE`` + 1 cycles or more) from that requester, DMA
  included, while it is enabled.
* The core-local page reads of the TCM page are checked only by its unit bench. The reference
  model predicts the core-local block's access faults of U-mode accesses, addresses not word
  aligned, pages without a unit and offsets past the interrupt controller's and the timer's
  tables (``prog:local_faults``); it does not predict unmapped offsets of the fault-collector,
  TCM and trace pages (taken as mapped: a program access there would be a scoreboard
  mismatch), nor the lockstep page of ``ib_top`` (no unit there; the page exists in
  ``ib_top_ls``).
* Interrupt service rate: the core serves at most one take per take cost (``irq_cost``, ftl:
  47 and 51 cycles for ``irq_rand``'s vectored and direct nesting handlers, :doc:`irq`);
  requests arriving faster keep it in the handlers and the interrupted program retires nothing
  until they stop. This, not a repeated take, stopped ``irq_rand``'s nesting profiles in ftl
  before CSR writes stopped refetching: a take cost 71 and 74 cycles then (``irq_cost`` on that
  source), and the failing run took one interrupt per take cost (269 in 20,000 cycles without a
  program retirement); every take matched the model and none took a source again without a new
  edge, level or software set. At the test's rate of one event per 40 cycles the ftl program
  still spends long runs in the handlers (longest 1,814 cycles; 8,884 on another random stream
  of the same seed; channel 11,227) against the progress check's 20,000; the denser rates tried before (one per
  25 and 32 cycles) exceed the service rate and are not run.
* Interrupt latency margin is one cycle (``irq_lat``, ftl and channel: worst 19 of 20 for a
  first interrupt and, since the handler's ``csrsi mstatus`` no longer refetches, for a
  preemption too (14 before): the handler's AMO, eight instructions after its ``csrsi``, is now under way when the
  preempting request arrives and is completed first, as an AMO of the program delays a first
  interrupt (reasoned from the handler's code, not traced)). The entry path was not shortened: removing the CSR file's request
  register (one cycle on every take) puts the controller's check register and the enables in
  front of the commit decision, not done without a timing run. A device slower than the
  peripheral port's single-cycle response adds its response time, and an AMO or SC on
  non-cacheable AXI memory (exclusive bus accesses, up to ``EXCL_RETRY.LIMIT`` + 1 attempts for
  an AMO) adds its bus transfers. A level source can be taken
  up to two cycles after its synchronized level drops (a spurious entry, as :doc:`irq` states); more
  than 8 open trap entries overflow the running-level stack (``LEVEL.OVF``); the running level
  is not writable by software.
* Error injection: a D-cache data flip taken by a fill, a scrub write or an AMO is not tested
  (the tests make a store hit the next data write); neither are two targets armed at once
  (``fault_inject`` and ``fault_inj_dc`` arm one target per case). Not written.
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
  counts the events a full log dropped (one slot per event port: a port with a second event
  while its first waits behind the queue).
* A load to a TCM held in EX keeps the answer of its first read only when that answer has no
  ECC error: a word with a corrected or uncorrectable error is read again every other cycle of
  the hold (those reads' checks are dropped, so the read the load uses reports the error once),
  and the fetch (ITCM, same bank), the AXI slave and the scrubber lose those cycles as before the
  kept reads. A write to the kept word (any requester but the write-backs) makes the load read
  again; a word written every few cycles (DMA into the word a held load reads) keeps a share of
  the repeated reads. The TCM's stale flag watches one word, that of the data port's last
  granted read.
* The ITCM write-data path (write select, encoders) and the kept-read logic in the LSU were not
  synthesized: ``make synth-hier`` was not run after the change, so the -214.3 ps of the fetch
  redirect copy into the ITCM write data and the timing of the LSU's kept-read flags are not
  measured.
* The scrubbers' starvation bound is ``max(TCM_SCRUB_STARVE, 1) + 7`` cycles, not + 6 as the
  TCM chapter stated: a read-modify-write granted in the scrubber's last lost cycle adds its
  second cycle (chapter "TCM controller and AXI4 slave port", *Starvation counters*). Found by
  the TCM unit bench (channel, a scrub read waiting 11 cycles with limit 4) once its random
  stream changed; the bench now checks + 7. The top-level ``scrub_starve`` still checks
  limit + 6 (14); it measured 8.
* Error injection into a TCM follows the write select: when bank 0's selected write could carry
  the flip but loses its bank to a read, a carrier write granted on bank 1 in the same cycle
  does not take it (the next one does).
* Fault collector: one log slot and one input register per event port (27 ports) instead of
  per source (10): about 2,300 more flops by count of bits; the area was not measured again
  (``make synth`` not run after the change). Repeated events of one error (a word read again
  before its write-back is granted) take slots like new ones, so a burst of them can still
  overflow the log (``fault_tcm`` overflows by design).
* A starving scrubber lengthens the starvation bound of the AXI slave and the drain by up to
  three cycles per scrub starvation grant in between (at most one per grant of the AXI slave
  or the drain); the unit bench checks the bound with that extension.
* The instruction master has timeout event ports for four IDs: ``Cfg.AxiMaxReads`` above 4 is
  refused at elaboration.
* ``fault_multi``, ``dc_ecc`` cases 6 and 7, ``axi-ic_parity`` marker 6 and ``scrub_starve``
  were not run against the design before its one-port-per-detector events, set-only evictions
  and scrub starvation counter: that they would fail there (events lost, the SC succeeding, the
  scrubber waiting without bound) is argued from the old RTL, not shown by a run.

Split-lock

* Comparator self-test: in a group's forced cycle its real comparison runs on a second OR tree
  (every bit but the forced one), which the self-test does not exercise (a stuck second tree is
  latent, and matters only in the 707 cycles of a self-test). A divergence on the forced bit
  itself in its forced cycle fails the self-test (ERR raised, ``ST_FAIL``) instead of naming
  its group in ``ERR_GROUPS``.
* Lock mode needs both complexes' RAMs to start alike: the testbench writes both TCMs by
  backdoor; in a system, every RAM word that is read before it is written (the scrubber reads
  every TCM word) must be written first in both complexes, or the two diverge.
* A core reset asserts in both complexes at once (by design of the reset path): complex 1 loses
  its last ``LsDelay`` cycles before it; state they would change in the debug registers (which
  a core reset does not reset) can differ between the two after the reset. Not seen in
  ``reset_traffic``; not analysed further.
* ``ls_lock_i`` is registered in the cycles of the core reset of port set 0, and is the mode
  itself while that reset is asserted: a change of the strap outside that reset is flagged by an
  assertion only. The X-start check of ``ib_top_ls`` (every control output of both port sets,
  ``dbg_pready_o`` and ``ls_err_o`` known after reset, ``make netlist-xcheck NL_TOP=ib_top_ls``)
  passes in lock and in split mode with the strap fixed from time 0; a strap that changes
  during the reset was not simulated on the netlist.
* ``ls_inject`` (``make test-ls``) ends with a note that the fault checker's NMI prediction
  disagrees after the faults (``nmi_o`` 1, the model 0): the model does not take the lockstep
  event of the fault collector's lockstep port; the test checks the NMI request of each detected
  fault itself and passes.
* The fault-injection targets are a list of 16 flop groups and two TCM word ranges
  (``ib_ls_inject``), not every flop of the complex.
* Split-mode environment of port set 1: complex 1's probes are a copy of complex 0's wiring in
  ``ib_tb`` (``ib_tb_ls_p1.svh``, the same macros of ``ib_tb_paths.svh`` with complex 1's
  hierarchy); a probe added to ``ib_tb`` for complex 0 must be added there too. Model calls made
  by a test class directly (``ib_ref_dpi_pkg``) reach instance 0 only: a test run on port set 1
  must call the model through ``ib_env_pkg``'s ``*_at`` functions with its env's instance
  (``dc_rand`` does; the other tests run by ``ls_split_*`` make no direct call). The shared debug
  reset is pulsed only before both port sets start. The ``IB_TB_LS`` build has no line
  coverage, and its covergroups are not part of the coverage check.
* A reset that starts low gives no edge at the lockstep status flops in simulation: they take
  their random power-up values until the first clock edge in reset. ``ib_ls_checker`` checks the
  split-mode status (no self-test) out of reset only.
* The port structs of ``ib_top_ls`` (``ib_ls_pkg``) are declared for the build's configuration
  (``IbCfgDefault``): ``ib_top_ls`` elaborates only with a ``Cfg`` of the same AXI widths and
  number of interrupt sources (an elaboration check).

Instruction trace

* The packetizer decides the packet of a cycle by walking up to seven items of the head entry
  in one cycle (a chain of map, privilege and sync-count updates); its timing at 425 MHz has not
  been synthesized or estimated.
* The read port's holding register is valid two cycles after ``TRRADDR`` changes or the word
  under it is written; the trace chapter relies on the spacing of accesses through both ports
  (APB crossing, device bridge) and no assertion checks that spacing.
* The encoder's input FIFO holds entries of about 290 bits (8 in ftl: about 2,300 flops), sized
  for the worst cycle (the input stage's branch map and LASTNEXT, two records with PC and next
  PC, a trap, events), not for the common one.
* The input stage's decision which records to pass to the packetizer (its branch-map append,
  the mirror of the stream's open state and privilege, and the push) follows the address
  filters' magnitude compares in the same cycle; its timing at 425 MHz has not been synthesized.
* ``TRSTATUS.BUSY`` stays set while tracing is enabled and the core retires instructions; a
  program that polls it after a FLUSH without clearing ``EN`` may wait without end.

Shared L2

* The unit bench (``make test-l2``) does not exercise invalidation (by address or whole),
  injection and ECC errors, AXI timeouts, SLVERR on write-backs, DECERR or a WriteBack of a line
  the L1 keeps; the L2 disabled, clean and flush by address and the whole-L2 clean run only in
  the directed scenario ``flush`` and the exclusive NoSnoop operations only in the directed
  scenario ``excl`` (not in the random traffic); it collects no functional coverage. So the
  acknowledge the L2 awaits after an answer with an uncorrectable data error (as after a failed
  fill, which the bench's SLVERR on line reads does reach) is reasoned from the RTL, not
  simulated.
* The interface does not tell whether a WriteBack's line stays in the L1 (a Zicbom clean keeps
  it Exclusive): the L2 keeps the core's presence after every WriteBack, so later requests of
  the other core snoop a core that may have dropped the line (answered "was present" clear).
* Requester IDs are 5 bits (the L1's AXI ID and a bit for the I-cache): :doc:`coherence` names
  the AXI IDs alone; ``ib_cluster_join`` sets the bit where it joins a core's two caches.
* The error events carry the source codes of the ``ErrSrcArray`` and ``ErrSrcAxi`` parameters:
  ``ib_err_src_e`` has no L2 sources, so the cluster fault collector logs the L2's array errors
  as ``ESRC_ICACHE`` and its AXI errors as ``ESRC_AXI_D`` (:doc:`cluster`).
* NoSnoop accesses: one read and one write outstanding per core (AXI ID 12 or 13); a core's
  NoSnoop write holds its later requests while its beats wait for the W channel.
* A retried transaction (no victim, MSHR or write-back entry free) waits a fixed 7 cycles and
  retries; no argument of forward progress under a full table is written down.
* Replacement is round-robin among the candidates (no LRU state). One scrub register per bank:
  a second corrected line while one waits is corrected again on its next read, not written
  back. A clean line with an uncorrectable data error answers SLVERR and stays in the L2 (no
  refetch from memory).
* The whole-L2 walk reads one set per row read and requests each valid line; it is not
  pipelined across sets.
* Timing at 425 MHz is not synthesized: the decision stage (ib_l2_dec with the victim and
  write-back conflict compares), the transaction-table compares at P0 (line, tail and victim
  lock of a new request, feeding ``req_ready_o`` of the port's queue) and the path from a
  NoSnoop R beat through the core's response arbiter to ``r_ready_o`` are the likely long
  paths.
* The transaction-table line buffers (eight lines per bank), the MSHR line buffers and the
  response queues (two lines per core and bank) are flops.

Two-core cluster

* The cluster bench (``make test-cluster``, :doc:`verification`, cluster bench) runs programs
  of both cores on cacheable, non-cacheable (attribute region) and uncached (D-cache off) AXI
  memory and the AXI device region, with the cluster timer and MSIP, pin interrupts during
  coherent traffic, the L2 control (enable, invalidate, clean and flush by address and whole,
  status), the counters and the halt groups over the debug APB split, SLVERR and DECERR answered
  to line reads (``cl_buserr``) and SLVERR to a write-back (``cl_wrerr``), a single-bit and a
  double-bit data error injected through ``L2INJ`` (``cl_l2inj``), a single-bit tag error
  (``cl_l2tag``). Not simulated: a double-bit tag or directory error (fatal),
  ``L2INJ.AXI_TIMEOUT`` and AXI timeouts, errors on
  NoSnoop accesses, on a committed store's refill and on instruction fills, a double error on
  a dirty L2 line, ``CLNMI`` set to core 1, a second NMI while one is handled, NMIs from the
  pins, DMA into the TCMs, a reset of the debug or watchdog domain under traffic, a compare or
  ``MTIME`` above 32 bits with a
  take, ``HALTSTS``'s pending-request bits, halt-on-reset and single step in the cluster. The
  bus-error rule of the bench (``ib_cl_err_chk``) allows a load access fault only inside the
  program's error windows and needs one for every load there; the reference model, with its
  fault injection on, checks that mtval is the load's address. A line is counted as faulted
  only at its first load: a second load of a line after its error answer (retried fill, or the
  line the L2 keeps after a double error) is not run. ``L2CNT_LOOKUP``, ``L2CNT_HIT`` and
  ``L2CNT_BINV`` are checked only
  by their relations (HIT + MISS <= LOOKUP, BINV <= SNOOP, and LOOKUP 0 while ``L2CTRL.EN`` is
  low), ``L2CNT_VICTWB`` by an upper bound (the bench cannot tell a victim's write-back from a
  maintenance one). The chapter defines no way mask or partition of the L2. The cluster page's
  model allows 8 cycles between an access and its record and 8 cycles from a register to a
  core's interrupt input, so a delay of that size is not detected.
* Cluster two-core IPC (``make test-cluster-ftl-cl_ipc``, ``-channel-cl_ipc``, both pass; 1.482
  for each core against 1.482 alone in ftl, 0.774 and 0.774 against 0.774 in channel, target
  90 %): in ftl the kernel's data (about 19 KiB) stay in the 32 KiB D-cache, so the measured
  window has no L1 miss and the figure does not load the L2 at all; in channel each core makes
  267 D-side L1 misses in the window, answered by the L2 (its 32 KiB hold both cores' data).
  The memory behind the L2 runs at a fixed latency of 20 cycles without backpressure (the
  single-core test's setting); one seed per configuration; the single-core figure is core 0's
  (core 1 alone is not run).
* Cluster reset under traffic (``make test-cluster-ftl-cl_rst_traffic``,
  ``-channel-cl_rst_traffic``, both pass): one reset per run, of ``rst_ni`` only (the debug and
  watchdog resets stay high), at one random point per configuration in ``make test-cluster`` (one
  seed each; seeds 11, 23 and 37 were also run by hand on the built simulators, both
  configurations, and pass, resets 3,965 to 10,667 cycles after the fetch enable, held 8 to 28
  cycles). The simulator is two-state, so an unknown value cannot appear: the outputs are checked
  for their reset value (0) instead, and only the valids of the AXI ports, the peripheral requests
  and the fault outputs (the readies, the debug port and the payloads are not checked); neither
  this check nor the IPC bound was validated by a planted fault. The memory model drops every
  burst in flight at the reset (a system reset of the slave too); a slave that keeps answering
  across the cluster's reset is not modelled. Run 1's coherence events of its last 64 cycles are
  dropped undecided at the reset.
* Cluster bench: ``ib_l2_dec``'s deferred assertions (``a_one_hit`` first) are not gated by
  reset and judge the L2's pipeline registers before the first reset edge has reached them:
  from a random initial state (``+verilator+rand+reset+2``) ``a_one_hit`` failed at time 0 in
  the first runs of ``cl_amo_cnt`` and ``cl_mp`` (ftl). The bench runs with
  ``+verilator+noassert`` and turns every assertion on at the first clock edge, with the reset
  asserted (``ib_cl_assert_on``, the test fails if they are not on).
* Cluster bench, measured targets (``ib_cl_perf_mon``): time stamps at observation points inside
  the cluster (``ib_cl_paths.svh``): an L1 miss is the D-side L1's MSHR allocation pulse
  (``perf_miss_o``), the critical word answered is its first read answer after the first beat of
  the coherent response, a store's upgrade ends at the last beat (or completion) of that
  response; the fill's installation after it and the store's own write are not timed. The
  figures come from one fixed seed per configuration, one transaction at a time (a dependent
  chain, a FENCE after each store) with no other traffic, so they are the unloaded latencies;
  the latency under load of the other core's traffic is not measured. ``cl_l2inj`` does not
  read ``L2CNT_ECCFIX`` (the page model expects 0 there); the corrected error is checked by the
  cluster collector's record and ``CNT_CORRECTED`` instead.
* Cluster bench: the coherence checker is per byte (the coherence order of each address), so
  ordering between addresses is checked only by the litmus programs' own outcome checks; a
  load's store is found by its value (the programs store unique values per address); loads of
  the cluster page are taken unchecked; IRIW is not run (it needs four harts). The validation
  system ``tb_cl_ls`` (``make test-cluster-ls``) is not part of ``make test``.
* The smoke test ``make test-cluster-smoke`` (:doc:`cluster`, Verification) checks the
  program's end values only (no reference model, no coherence checker).
* The cluster fault collector has one register port and the core-local pages no wait state, so
  its window answers only the core that ``CLNMI`` names; the other core's accesses there are
  access faults (:doc:`cluster`).
* A halt-group halt reports the cause halt request (``DSTATUS.CAUSE`` 3): the debug unit has no
  halt-group cause. There is no resume group.
* Each complex's own ``AXI_TIMEOUT`` register and its AXI timeout injections have no target in
  the cluster (the L2's master has the cluster collector's limit); the cluster collector's own
  injection, windowed-watchdog and peripheral-timeout registers have no target either.
* The cluster smoke test does not check that a load miss of a line the other core holds is
  granted Shared (the D-side L1's MESI states are exercised by the coherent D-cache bench,
  not at the cluster level).
* The request of a core's two L1s is joined without a register (``ib_cluster_join``: the
  round-robin choice and the ID bit are combinational between the L1's request and the L2's
  port queue); its timing at 425 MHz has not been synthesized.
* A cluster-page access is answered in its cycle like every core-local page, but its path
  leaves the complex: the page decode of ``ib_local_regs``, the cluster page decode, the read
  mux of ``ib_cluster_regs`` or of the cluster collector (selected by ``CLNMI``) and back to
  the device bridge's response register; not synthesized, the likely long path of the page.
* ``ib_cluster.sv`` holds about 820 lines, most of them the port list and the by-name
  connections of the two complexes; its logic (page decode, APB split, fault OR) is short.
* ``ib_dcache_l1.sv`` (about 620 lines) and ``ib_cpu.sv`` (about 640) are past the coding
  standard's 600 lines, most of them port lists and by-name connections (the speculative read
  valid and the row address pass through both); not split.
* The ``$isunknown`` assertions of the RTL (``a_known`` and the like, about 130) cannot fail in
  the project's RTL simulations: Verilator is two-state and maps every unknown to a value; they
  would act only in a four-state simulator, and the netlist runs in Icarus carry no assertions.
  Unknown values are checked only by the netlist run from X (``make netlist-xcheck``: the
  control outputs after reset).
* ``ib_lsu_port`` loads the reset control flop ``kept_use_dtcm_q`` from ``kept_dtcm_q``, a
  datapath flop without reset written only when EX holds a read; until the first such hold its
  value is unknown in a four-state start and is masked by ``kept_use_q`` (0) in the kept-read
  request (reasoned from the RTL; not run from X at gate level).
