Unit interfaces
===============

This chapter is the contract between the units of Ibadan-CPU: which module owns which stage, the
ports between them and the timing of every handshake. Structs and encodings are defined in
``rtl/pkg/ib_pkg.sv`` and ``rtl/pkg/ib_isa_pkg.sv``; AXI channel structs are declared with the
macros of ``rtl/pkg/ib_axi_typedef.svh``. Every module takes ``parameter ib_pkg::ib_cfg_t Cfg``
and receives its request and response structs as type parameters whose defaults are the package
structs named below.

Conventions
-----------

* ``clk_i`` and ``rst_ni`` (active-low, asynchronous assert) on every sequential module.
* A *valid/gnt* port: the requester drives ``*_valid_o`` and the payload; the target answers
  ``*_gnt_i`` in the same cycle; the request is taken when both are high. A target derives its
  grant from registered state (bank lock, starvation counter) and the request itself, never from
  a signal that depends on its own grant.
* A *valid/ready* port: the payload is taken when valid and ready are high; valid and payload stay
  stable until then (AXI rule).
* Responses of the memory ports come back in request order; a requester only requests when it can
  take the response (responses are never back-pressured).
* Slot 0 is always the older instruction of a pair. Arrays ``[1:0]`` are indexed by slot.

Module hierarchy and ownership of stages
----------------------------------------

==================  ===========================================================================
module              function
==================  ===========================================================================
``ib_top``          core complex: core, ITCM and DTCM controllers, AXI slave port, routing of
                    the core's memory ports, caches, AXI masters, interrupt controller, fault
                    collector, core-local registers; idle tie-off of the debug port
``ib_core``         the pipeline: instantiates the units below, owns the EX, ME and WB stage
                    registers, forwarding, branch resolution, commit, traps, retirement port
``ib_fetch``        F1, F2, realignment buffer, instruction queue, fetch port
``ib_bpu``          gshare, BTB, return stack (inside ``ib_fetch``)
``ib_idu``          DE (decoders, RVC expansion, direct-JAL redirect) and IS (IS register,
                    pairing, scoreboard, register file read, forwarding selects)
``ib_regfile``      32 x 32 flop array, 4 read and 2 write ports (inside ``ib_idu``)
``ib_alu``          one ALU pipe (combinational, instanced twice in EX)
``ib_mul``          two-stage pipelined multiplier (stage 1 in EX, stage 2 in ME)
``ib_div``          early-out iterative divider in EX
``ib_lsu``          address generation, region decode, alignment, TCM and device ports, store
                    buffer with forwarding and drain, LR/SC reservation, AMOs, fences
``ib_csr``          CSR file, counters, trap and return sequencing (inside ``ib_core``)
``ib_tcm_ctrl``     one TCM (instanced as ITCM and DTCM): banks, SECDED, arbitration, RMW,
                    write-back of corrected reads, error injection
``ib_tcm_scrub``    background scrubber of one TCM (on the controller's scrub port)
``ib_tcm_regs``     TCM configuration page of the core-local block (starvation limit,
                    scrubbers)
``ib_csr_pmp``      PMP registers and their per-entry decode (inside ``ib_csr``)
``ib_pmp_match``    PMP match vector of one address (fetch F1, LSU EX)
``ib_pmp_perm``     PMP lowest match and permission (fetch F1, LSU ME)
``ib_axi_slave``    AXI4 slave into both TCMs
==================  ===========================================================================

Pipeline timing rules
---------------------

Advance
  Each stage holds valid bits per slot plus payload and advances when the next stage accepts.
  The two slots of a stage move together. WB never stalls. ``me_adv = !me_stall`` (``me_stall_o``
  of the LSU). ``ex_adv = ex_ready = !me_stall && !div_wait``, where ``div_wait`` is "a divide in
  EX has no result yet"; this holds also when EX is empty, so IS issues a pair into EX only in a
  cycle in which EX, ME and WB all move on. ``ex_adv``, ``me_adv`` below mean "the stage's content
  moves to the next stage in this cycle".

Redirects and flushes
  Redirects are registered by their producers and asserted for one cycle; fetch uses the PC in
  that same cycle (F1). Priority: commit (WB) > execute (EX) > decode (DE) > prediction >
  sequential.

  * Commit redirect (trap, MRET/MNRET, CSR write, FENCE.I, interrupt): in the cycle it is asserted
    every younger instruction is dropped: fetch, instruction queue, DE, IS, EX and ME, and the
    LSU's uncommitted state (``flush_i``). The WB stage itself kills the younger slot in the cycle
    it detects the trap.
  * Execute redirect (mispredict, resolved in EX in cycle t, registered): in cycle t the younger
    slot of the pair is not passed to ME (when the branch is slot 0); in cycle t+1 (redirect
    asserted) fetch, instruction queue, DE, IS and the EX stage (the wrong-path pair that entered
    at the end of t) are dropped.
  * Decode redirect (direct JAL that the BTB missed): decode drops the younger slot of its pair;
    in the next cycle (redirect asserted) fetch and the instruction queue are dropped. While any
    redirect is asserted, ``fe_valid_o`` is zero.

Forwarding
  IS computes, from the destination tags of EX, ME and WB (``ib_dst_t``), one forwarding select
  per source operand, assuming every older stage advances with the pair (which holds whenever IS
  hands a pair to EX). A producer in EX at issue time is forwarded from ME (``FWD_ME0/1``), a
  producer in ME from WB (``FWD_WB0/1``), a producer in WB through the register file's
  write-through (``FWD_RF``). A producer marked ``late`` (load, LR, SC, AMO, multiply, CSR read)
  cannot be forwarded from ME, so IS holds its consumer while the producer is in EX (one bubble).
  The EX stage applies the selects; while EX holds, it captures the forwarded operand values each
  cycle and afterwards uses the captured values, so a producer leaving ME or WB is not lost.
  Younger slot wins when both slots of a stage write the same register.

Results by stage
  ALU, branch link and divider results are complete at the end of EX and registered into ME.
  Multiply results complete at the end of ME. CSR read values are read in ME and registered
  into WB. Load, LR, SC and AMO results are produced combinationally in WB (alignment, sign
  extension, ECC flags). Every result is written to the register file at the end of WB.

Commit
  WB commits slot 0 then slot 1 in one cycle. Exceptions travel with the instruction and are
  taken only at WB; a trapping slot 0 kills slot 1. Interrupts and NMI are taken at WB before the
  oldest instruction there, except before an instruction whose device access or AMO has already
  been performed (``wb_noint_o`` of the LSU); with WB empty, except while the memory uop in ME
  has its device access, AMO, SC or D-cache sequenced operation granted (``me_noint_o``). While
  an interrupt or NMI is requested, no such request is presented (``me_oldest_i`` is held low),
  so the request is taken before the waiting access, which runs again after the handler. CSR writes, MRET, MNRET, WFI,
  FENCE.I and traps refetch
  (commit redirect).

ib_core
-------

Parameters: ``Cfg``, ``imem_req_t = ib_imem_req_t``, ``tcm_req_t = ib_tcm_req_t``,
``mem_rsp_t = ib_mem_rsp_t``, ``dev_req_t = ib_dev_req_t``, ``dev_rsp_t = ib_dev_rsp_t``.

================================  ===  ====================================================
port                              dir  function
================================  ===  ====================================================
``clk_i``, ``rst_ni``             in   core clock, reset
``hart_id_i[31:0]``               in   mhartid
``boot_addr_i[31:0]``             in   first PC after reset
``fetch_enable_i``                in   fetch starts when high (sampled continuously)
``imem_valid_o/imem_req_o``       out  fetch port (valid/gnt), ``imem_req_t``
``imem_gnt_i``                    in
``imem_rsp_valid_i/imem_rsp_i``   in   fetch response, ``mem_rsp_t``, in order
``imem_flush_o``                  out  fetch restarts: requests not answered by the end of
                                       this cycle are abandoned (no response)
``itcm_valid_o/itcm_req_o``       out  core data port into ITCM (loads), ``tcm_req_t``
``itcm_gnt_i``                    in
``itcm_rsp_valid_i/itcm_rsp_i``   in   one cycle after a granted read
``dtcm_valid_o/dtcm_req_o``       out  core data port into DTCM (loads, AMO read and write)
``dtcm_gnt_i``                    in
``dtcm_rsp_valid_i/dtcm_rsp_i``   in
``dc_valid_o/dc_req_o``           out  core data port into the D-cache (cacheable loads)
``dc_gnt_i``                      in
``dc_rsp_valid_i/dc_rsp_i``       in   in order, one or more cycles after the grant
``drain_valid_o/drain_req_o``     out  store-buffer drain (writes), routed by address to ITCM,
                                       DTCM or D-cache
``drain_gnt_i``                   in
``dev_valid_o/dev_req_o``         out  device access (valid/ready), ``dev_req_t``
``dev_ready_i``                   in
``dev_rsp_valid_i/dev_rsp_i``     in   ``dev_rsp_t``
``dma_wr_valid_i/dma_wr_i``       in   AXI slave wrote a TCM word (reservation clear)
``irq_i``                         in   ``ib_irq_t`` (level; NMI is a level held until taken)
``mtime_i[63:0]``                 in   machine timer for the ``time`` CSR
``retire_o[1:0]``                 out  ``ib_retire_t`` per slot, every cycle
``fp_done_o``                     out  ``ib_fp_done_t``: completion of an FP-unit op with an FP
                                       destination after its retirement (zero without HasFpu;
                                       :doc:`fpu`)
``irq_ack_o``                     out  registered pulse: a maskable interrupt was taken
``irq_ack_id_o[6:0]``             out  with ``irq_ack_o``: its ``irq_i.ext_id`` when it was
                                       the external one, else 0
``irq_ack_cause_o[4:0]``          out  with ``irq_ack_o``: its ``mip`` bit (3 software,
                                       7 timer, 11 external)
``nmi_ack_o``                     out  registered pulse: an NMI was taken
``mret_o``                        out  registered pulse: an MRET committed
``dcs_valid_o/dcs_req_o``         out  D-cache sequenced port (AMO, SC, cache-block
                                       operations, FENCE.I clean), ``dcs_req_t``
``dcs_gnt_i``                     in
``dcs_done_i/dcs_rsp_i``          in   one-cycle answer, ``dcs_rsp_t``
``dc_evict_valid_i/_addr_i``      in   a line left the D-cache (reservation clear)
``dc_evict_set_i``                in   with ``dc_evict_valid_i``: only the set of the address
                                       is known (tag parity error); a reservation in AXI
                                       memory in that set is cleared
``dc_miss_i``                     in   performance event: a D-cache miss took an MSHR
``dc_deny_o``                     out  the read in the D-cache's lookup is PMP-denied (no
                                       access, answered with an error)
``dc_live_o``                     out  the read the D-cache answers next belongs to the live
                                       uop in ME (registered terms); when low the read takes
                                       no action and is answered with an error at once
``dc_oldest_o``                   out  ``dc_live_o`` and that uop is the oldest: an uncached
                                       read of AXI memory may go to the bus
``itcm_rd_drop_o``,               out  registered: the LSU's ITCM / DTCM read granted in the
``dtcm_rd_drop_o``                     last cycle was dropped (a load held in EX); to the TCM's
                                       ``data_drop_i``
``exc_ack_o``                     out  registered pulse: a synchronous exception was taken
``dbg_halt_req_i``                in   debug halt request: ends the WFI wait state
``sleep_o``                       out  WFI wait state settled, store buffer empty: the core
                                       clock may be stopped (``ib_core_clk_ctl``)
``cache_ctl_o``, ``cache_sts_i``  i/o  cache control and status (`Cache control`_)
``ic_miss_i``                     in   I-cache performance event: demand miss
``ic_fill_wait_i``                in   I-cache performance event: fetch waits for a fill
``dbg_trig_cfg_i``                in   ``ib_trig_cfg_t`` (``ib_dbg_trig_pkg``): the fields of
                                       the four triggers, levels of the debug registers
``dbg_trig_fire_o``               out  ``ib_trig_hit_t``: registered pulse, the triggers whose
                                       exception or halt was taken (sets their HIT)
``dbg_ctrl_i``                    in   ``ib_dbg_ctrl_t``: run-control levels of the debug
                                       registers (:doc:`debug`)
``dbg_sts_o``                     out  ``ib_dbg_sts_t``: halted, cause, privilege, DPC
``dbg_abs_cmd_i``                 in   ``ib_abs_cmd_t`` (``ib_dbg_abs_pkg``): abstract
                                       command of the debug registers (start pulse, kind,
                                       REGNO, SIZE, ABSDATA0, ABSADDR)
``dbg_abs_rsp_o``                 out  ``ib_abs_rsp_t``: its answer (done pulse, ERR 0, 3 or
                                       4, read value) from the command engine
``imem_dbl_o``                    out  with ``imem_valid_o``: the request also asks for the
                                       following 64-bit block (first request after a
                                       fetch restart)
``imem_dbl_gnt_i``                in   with ``imem_gnt_i``: the following block is granted
``imem_rsp_hi_i``                 in   ``mem_rsp_t`` of the following block, with the
                                       response of a double-granted request
``imem_deny_o``                   out  with ``imem_valid_o``: the PMP denies execution of
                                       both 4-byte granules of the block (no bus read)
``fetch_nonspec_o``               out  no older instruction in flight: nothing offered to
                                       decode, IS, EX, ME and WB empty, no redirect
                                       (the I-cache's device fetches wait for it)
``pmp_entry_o``                   out  decoded PMP entries (the I-cache checks its own
                                       prefetch and upper-block reads with them)
================================  ===  ====================================================

``imem_req_o.user`` is set by the core for a fetch in U-mode (current privilege). The memory
side may ignore ``imem_dbl_o`` (``imem_dbl_gnt_i`` low); in ``ib_cpu`` both the ITCM and the
I-cache grant double reads (:doc:`fetch`, :doc:`icache`).

ib_fetch
--------

Parameters: ``Cfg``, ``imem_req_t``, ``mem_rsp_t``.

================================  ===  ====================================================
port                              dir  function
================================  ===  ====================================================
``boot_addr_i``                   in   as ``ib_core``
``fetch_enable_i``                in   as ``ib_core``
``commit_redirect_valid_i``       in   registered commit redirect
``commit_redirect_i``             in   ``ib_redirect_t``
``ex_redirect_valid_i``           in   registered execute redirect (mispredict)
``ex_redirect_i``                 in   ``ib_redirect_t``
``de_redirect_valid_i``           in   registered decode redirect
``de_redirect_i``                 in   ``ib_de_redirect_t``
``bp_update_valid_i``             in   registered resolution of a control transfer in EX
``bp_update_i``                   in   ``ib_bp_update_t``
``imem_*``                        i/o  fetch port, as ``ib_core`` (``imem_flush_o`` included)
``fe_valid_o[1:0]``               out  instruction-queue head valid (``[1]`` implies ``[0]``)
``fe_instr_o[1:0]``               out  ``ib_finstr_t``, slot 0 older
``de_take_i[1:0]``                in   decode takes these (thermometer, subset of valid)
``icache_miss_o``                 out  performance event, always zero: the I-cache drives its
                                       events into ``ib_core`` directly
``priv_i``                        in   privilege of fetches (PMP check, ``imem_req.user``)
``pmp_entry_i``                   in   decoded PMP entries (``ib_pmp_pkg::ib_pmp_entry_t``)
``imem_dbl_*/imem_rsp_hi_i``      i/o  double-width fetch, as ``ib_core``
================================  ===  ====================================================

F1 presents the next fetch block address on the fetch port; a block not granted is requested
again. F2 receives the block (fixed one cycle from a TCM, later from the I-cache), checks the
error flags and writes the four halfwords into the eight-halfword realignment buffer; a 32-bit
instruction whose halves lie in two blocks is assembled there. Up to two instructions per cycle
are extracted into the six-entry queue, or bypass it when it is empty. Branch prediction looks up
the fetch block in F1; the prediction of the instruction it concerns is stored in that
instruction's ``bp`` field. On a redirect or repair ``imem_flush_o`` abandons the requests not
yet answered; the memory side sends no response for them. ``imem_valid_o`` comes from registers
and this cycle's redirects and extraction, never from ``imem_rsp_valid_i``.

ib_idu (decode and issue)
-------------------------

Parameters: ``Cfg``.

================================  ===  ====================================================
port                              dir  function
================================  ===  ====================================================
``fe_valid_i[1:0]/fe_instr_i``    in   from fetch
``de_take_o[1:0]``                out  to fetch
``de_redirect_valid_o``           out  registered direct-JAL redirect
``de_redirect_o``                 out  ``ib_de_redirect_t``
``flush_i``                       in   drop DE and IS contents (commit or execute redirect)
``single_issue_i``                in   issue at most one instruction per cycle (debug step,
                                       and while halted: abstract-command sequences)
``is_valid_o[1:0]``               out  issued pair (``[1]`` implies ``[0]``)
``is_o[1:0]``                     out  ``ib_issue_t``
``ex_ready_i``                    in   EX takes the pair this cycle
``ex_dst_i[1:0]``                 in   ``ib_dst_t`` of EX slots
``me_dst_i[1:0]``                 in   ``ib_dst_t`` of ME slots
``wb_dst_i[1:0]``                 in   ``ib_dst_t`` of WB slots
``rf_we_i[1:0]``                  in   register-file write from WB
``rf_waddr_i[1:0]``               in
``rf_wdata_i[1:0]``               in
``perf_dual_issue_o``             out  a pair issued
``perf_issue_stall_o``            out  an instruction was held in IS
``perf_issue_empty_o``            out  IS had nothing to issue
``perf_load_use_o``               out  held for a late producer in EX
================================  ===  ====================================================

Pairing (slot 1 held back, issued as slot 0 of a later pair): slot 1 reads a register slot 0
writes; both are memory operations; both are multiply or divide; both are control transfers;
slot 0 or slot 1 is serializing (``uop.serialize``: CSR, FENCE, FENCE.I, ECALL, EBREAK, MRET,
MNRET, WFI, AMO, LR, SC), or slot 0 carries an exception; ``single_issue_i``. Slot 0 is held by
the scoreboard (late producer in EX) or when EX does not advance.

ib_alu
------

Combinational: ``op_i`` (``ib_alu_op_e``), ``a_i[31:0]``, ``b_i[31:0]`` -> ``result_o[31:0]``.
Operand selection (rs1/pc/zero, rs2/imm) is done by the caller.

ib_mul
------

================================  ===  ====================================================
``ex_valid_i``                    in   a multiply is in EX (stage 1 operands)
``ex_op_i``                       in   ``ib_md_op_e`` (MUL..MULHU)
``ex_a_i``, ``ex_b_i``            in   operands
``ex_adv_i``                      in   EX advances: capture stage 1 into the ME register
``me_result_o[31:0]``             out  result, combinational in ME from the stage-1 register
================================  ===  ====================================================

One multiply per cycle. The ME register holds while ME stalls (it is written only on
``ex_adv_i``).

ib_div
------

================================  ===  ====================================================
``start_i``                       in   start a division (first EX cycle of a DIV..REMU)
``op_i``, ``a_i``, ``b_i``        in   ``ib_md_op_e`` (DIV..REMU), operands (held by EX)
``kill_i``                        in   abandon (trap, interrupt, flush)
``busy_o``                        out  iterating; EX holds
``done_o``                        out  one cycle: ``result_o`` valid
``result_o[31:0]``                out
================================  ===  ====================================================

Radix-2 with leading-zero normalization (early out); division by zero and overflow finish in at
most two cycles. ``done_o`` may come in the cycle after ``start_i`` at the earliest.

ib_lsu
------

Parameters: ``Cfg``, ``tcm_req_t``, ``mem_rsp_t``, ``dev_req_t``, ``dev_rsp_t``.

================================  ===  ====================================================
``ex_valid_i``                    in   a memory uop is in EX (of either slot, not killed)
``ex_uop_i``                      in   ``ib_uop_t`` of that slot
``ex_rs1_i``, ``ex_rs2_i``        in   forwarded operands (base, store data / AMO operand)
``ex_adv_i``                      in   EX advances
``me_valid_i``                    in   the memory uop in ME is valid (not killed)
``me_oldest_i``                   in   it is the oldest uncommitted instruction
``me_stall_o``                    out  hold ME
``me_adv_i``                      in   ME advances
``wb_valid_i``                    in   the memory uop in WB is valid
``wb_commit_i``                   in   it commits this cycle (stores become drainable)
``wb_exc_o``                      out  exception of the memory uop in WB
``wb_exc_cause_o``                out  ``ib_exc_cause_e``
``wb_exc_tval_o``                 out  faulting address
``wb_result_o[31:0]``             out  load, LR, SC, AMO result (aligned, extended)
``wb_noint_o``                    out  device access or AMO performed: no interrupt before it
``me_noint_o``                    out  the ME uop's access is granted and completes first
``wb_mem_valid_o`` ...            out  retirement memory fields: ``we``, ``addr``, ``be``,
                                       ``wdata``, ``rdata``
``flush_i``                       in   commit redirect: drop uncommitted state
``resv_clear_i``                  in   trap or MRET: clear the reservation
``dma_wr_valid_i/dma_wr_i``       in   AXI slave write into a TCM
``sb_empty_o``                    out  store buffer empty
``itcm_*``, ``dtcm_*``, ``dc_*``  i/o  data ports, as ``ib_core``
``drain_*``                       i/o  store-buffer drain, as ``ib_core``
``dev_*``                         i/o  device port, as ``ib_core``
``perf_sb_full_o``                out  a store waited for a store-buffer entry
``perf_dev_wait_o``               out  ME waited for a device access
``dcs_*``, ``dc_evict_*``         i/o  D-cache sequenced port and evictions, as ``ib_core``
``dc_en_i``                       in   ``mcachectl.DC_EN`` (LR, SC, AMO on AXI memory fault
                                       while 0)
``dc_op_clear_i``                 in   a whole D-cache operation committed (reservation in
                                       AXI memory cleared)
``priv_user_i``                   in   U-mode (cache-block operation legality)
``menvcfg_cbie_i``, ``_cbcfe_i``  in   ``menvcfg`` CBIE and CBCFE
``dc_deny_o``                     out  as ``ib_core``: the PMP-denied read in ME
``dc_live_o``, ``dc_oldest_o``    out  as ``ib_core``
``wb_bus_err_o``                  out  with ``wb_exc_o``: the exception is a bus error
                                       (SLVERR, DECERR, peripheral error or timeout,
                                       uncorrectable ECC or parity), not a misalignment,
                                       map or PMP fault (abstract commands: ERR 4 or 3)
``itcm_rd_drop_o``,               out  as ``ib_core``
``dtcm_rd_drop_o``
``data_priv_i``                   in   effective privilege of data accesses (MPRV, MPP)
``pmp_entry_i``                   in   decoded PMP entries
``me_trig_i``                     in   a debug trigger fired on the ME uop (registered): no
                                       access, handled as a PMP denial
================================  ===  ====================================================

EX: address generation, alignment check, region decode, data-port request of loads (the RAM
samples the address at the end of EX). ME: read data (corrected, with flags) or the request
again when it was not granted; store-buffer forwarding; stores are entered speculatively; device
accesses, AMOs, LR/SC and fences wait for ``me_oldest_i`` and, for device accesses and fences,
an empty store buffer. WB: alignment and extension of the result, commit of the store entry.

ib_tcm_ctrl
-----------

Parameters: ``Cfg``, ``SizeBytes``, ``BaseAddr``, ``ib_err_src_e ErrSrc``,
``tcm_req_t``, ``mem_rsp_t``.

================================  ===  ====================================================
``core_a_valid_i/core_a_req_i``   in   core primary port (fetch for ITCM, data for DTCM)
``core_a_gnt_o``                  out
``core_a_rsp_valid_o/_rsp_o``     out  one cycle after a granted read
``core_b_*``                      i/o  core secondary port (data loads into ITCM; tied off in
                                       DTCM); wins over port A
``drain_valid_i/drain_req_i``     in   store-buffer drain (writes only)
``drain_gnt_o``                   out
``axi_valid_i/axi_req_i``         in   AXI slave (reads and writes)
``axi_gnt_o``                     out
``axi_rsp_valid_o/axi_rsp_o``     out
``axi_wr_err_o``                  out  cycle after a granted AXI write: a partial half was
                                       uncorrectable and not written (SLVERR on B)
``scrub_valid_i/scrub_req_i``     in   scrubber (``ib_tcm_scrub``)
``scrub_gnt_o``                   out
``scrub_rsp_valid_o/_rsp_o``      out
``starve_limit_i[7:0]``           in   lost cycles before the AXI slave wins a bank
``scrub_limit_i[7:0]``            in   lost cycles before the scrubber wins a bank
``inject_arm_i``                  in   error injection armed (``ib_inject_t.itcm_arm`` or
                                       ``dtcm_arm``)
``inject_mask_i[38:0]``           in   ``ib_inject_t.flip_mask``
``inject_done_o``                 out  ``ib_inject_ack_t.itcm_done`` or ``dtcm_done``
``data_drop_i``                   in   the core data port's read granted in the last cycle
                                       was dropped: no error event, no write-back from it
``err_valid_o[3:0]/err_o[3:0]``   out  ``ib_err_event_t`` per detected error, one port per
                                       bank ``b`` and half ``h`` (index ``2b + h``)
================================  ===  ====================================================

Two banks interleaved on 64-bit words (bank = address bit 3); each bank two 39-bit halves
(SECDED (39,32) per 32-bit word). Per bank and cycle one access. Priority: core B, core A,
drain, AXI, the bank's write-back of a corrected read, scrubber, except that after
``starve_limit_i`` consecutive cycles in which the AXI slave requested the bank and lost, the AXI
slave wins the next cycle. A write whose byte enables
cover a 32-bit half partially is a read-modify-write of that half: the bank is held for two
cycles and the requester is granted once. A read with ``lock`` keeps the bank for that requester
until its next access (AMO). Read data is corrected; ``corr`` and ``uncorr`` flag each half; an
uncorrectable half is never re-encoded by a merge (the write of that half is dropped and
reported); a corrected half of a read is written back in a later cycle the bank is free, and the
``inject_*`` port flips bits of the next written code word (TCM chapter, "ECC recovery" and
"Error injection").

ib_axi_slave
------------

Parameters: ``Cfg``, ``aw_chan_t``, ``w_chan_t``, ``b_chan_t``, ``ar_chan_t``, ``r_chan_t``,
``tcm_req_t``, ``mem_rsp_t``.

================================  ===  ====================================================
``aw_valid_i/aw_i/aw_ready_o``    i/o  AXI4 write address
``w_valid_i/w_i/w_ready_o``       i/o  write data
``b_valid_o/b_o/b_ready_i``       i/o  write response
``ar_valid_i/ar_i/ar_ready_o``    i/o  read address
``r_valid_o/r_o/r_ready_i``       i/o  read data
``itcm_*``, ``dtcm_*``            i/o  TCM requester ports (``axi_*`` of each controller)
``itcm_wr_err_i``                 in   ``axi_wr_err_o`` of the ITCM controller
``dtcm_wr_err_i``                 in   ``axi_wr_err_o`` of the DTCM controller
``core_wr_*``                     in   core writes granted into a TCM (monitor clear)
``dma_wr_valid_o/dma_wr_o``       out  a write reached a TCM word (reservation clear)
================================  ===  ====================================================

INCR, WRAP and FIXED bursts up to 256 beats, narrow transfers, 4-bit IDs, several outstanding
transactions, in-order responses. Exclusive accesses (``AxLOCK``) with ``Cfg.ExclMonitors``
monitors, ID ``i`` on monitor ``i mod ExclMonitors``: EXOKAY for a legal exclusive read and a
succeeding exclusive write, OKAY and no write for a failing one (TCM chapter, "Exclusive
accesses"). Full-strobe writes stream at one beat per cycle with no dead
cycle between bursts. DECERR outside both TCMs or for a burst that leaves a TCM; SLVERR on a
read beat with an uncorrectable half.

ib_dev_bridge and ib_local_regs
-------------------------------

The bridge takes one device access at a time from the LSU and routes it by region:

* peripheral port (``PeriphBase``): one-cycle request, response one or more cycles later, timeout
  with quarantine of a late response: until it arrives (and is dropped), a peripheral access is
  answered at once with an error (access fault) and makes no request on the port;
* core-local register block (``LocalBase``, 64 KiB): ``local_valid_o``/``local_req_o`` for one
  cycle into ``ib_local_regs``, whose answer ``local_rsp_i`` is taken in the same cycle;
* AXI device region (``AxiDevBase``): ``axidev_valid_o``/``axidev_req_o``/``axidev_ready_i``
  (valid/ready), then ``axidev_rsp_valid_i``/``axidev_rsp_i`` (one cycle) from the data master's
  uncached path; the master's per-ID timeout bounds the wait;
* anything else: an error answer (access fault).

``ib_local_regs`` splits the block into sixteen 4 KiB pages (``ib_local_page_e``: interrupt
controller, machine timer, fault collector, TCM configuration). Each page is a register file of
its unit with the port ``page_valid_o[p]`` (one-cycle access), ``page_req_o`` (``ib_reg_req_t``:
offset in the page, write enable, byte enables, write data, shared by all pages) and
``page_rsp_i[p]`` (``ib_reg_rsp_t``: read data and error, combinational from the page's
registers in the same cycle). ``page_present_i[p]`` tells that a unit is connected. An access
from U-mode (``dev_req_t.user``), an access that is not a naturally aligned word, a write with
no byte enabled, or an access to a page with no unit answers an error without reaching a page.

Cache control
-------------

The CSR unit drives ``ib_cache_ctl_t`` to both caches and reads back ``ib_cache_sts_t``:

* ``ic_en``, ``dc_en``: the enables of ``mcachectl`` (reset value 1). A disabled cache neither
  allocates nor hits; its accesses take the uncached path.
* ``ic_inval_all``: one-cycle pulse at the commit of a ``mcachectl`` write with operation
  ``COP_IC_INVAL`` or of FENCE.I. The I-cache walks every set; fetch waits until done.
* ``ic_inval_line``/``ic_inval_addr``: one-cycle pulse at the commit of a ``micinval`` write.
* ``dc_op_valid``/``dc_op``: one-cycle pulse at the commit of a ``mcachectl`` write with a
  D-cache operation (clean, invalidate or flush of every line). The D-cache walks every set and
  way in its maintenance engine; ``dc_busy`` reads back in ``mcachectl``.

FENCE.I is sequenced by the LSU: store-buffer drain, then the D-cache clean of every dirty line
(skipped when none is dirty), then commit, which pulses ``ic_inval_all`` and refetches.

Error events
------------

Every unit that detects a fault drives ``err_valid_o[d]`` and ``err_o[d]`` (``ib_err_event_t``:
source, kind, class, requester, address, syndrome) for one cycle per event, one port per
*detector* ``d``: each check that can find an error in the same cycle as another of the unit
has its own port, so no event is lost at the source. Detectors per source (``ib_pkg``):

=================  =====================  ===========================================================
source             count                  detectors
=================  =====================  ===========================================================
ITCM, DTCM         ``IbErrTcmDets`` = 4   bank ``b``, half ``h`` (``2b + h``): any read of the bank
I-cache            ``IbErrIcDets`` = 4    way ``w`` (tag and data parity of that way in one lookup)
D-cache            ``IbErrDcDets`` = 3    lookup; write-back copy row half 0; half 1
AXI instruction    ``IbErrAxiIDets`` = 5  bus error (port 0); timeout of ID ``i`` (port ``1 + i``)
AXI data           ``IbErrAxiDDets`` = 4  MSHR 0, MSHR 1, uncached path, write-back buffer
peripheral port    1                      timeout (made in ``ib_top``)
=================  =====================  ===========================================================

``ib_top`` places the ports in the collector's port table (``ib_fault_pkg``, chapter "Fault
collector and watchdogs"); the collector gives each port its own log slot. No source has a lost-event output: an event is lost
only by log overflow, which the collector counts in ``CNT_DROP``.

D-cache
-------

``ib_dcache`` (:doc:`dcache`) sits behind the LSU's read port ``dc_*`` (loads and LR to AXI
memory), the store-buffer drain for AXI memory, the sequenced port ``dcs_*`` and the AXI device
path of ``ib_dev_bridge`` (``axidev_*``), drives the AXI4 data master and ``cache_sts.dc_busy``.
Its error events are ``dc_err_valid``/``dc_err`` (source ``ESRC_DCACHE``, three ports) and
``axi_d_err_valid``/``axi_d_err`` (``ESRC_AXI_D``, four ports) into the fault collector; its
eviction pulse ``dc_evict_valid``/``dc_evict_addr`` carries ``dc_evict_set`` (only the set of
the address is known: a tag parity invalidation) to the LSU's reservation;
its data master takes ``axi_timeout_limit`` and ``inject.axi_d_timeout``; ``dc_core_idle`` joins
``core_req_active`` (WFI clock gating). ``menvcfg``
holds CBIE and CBCFE (``ib_csr`` outputs ``cbie_o``, ``cbcfe_o``); commit raises an illegal
instruction for a cache-block operation that U-mode may not execute.

Memory attributes
-----------------

``ib_mem_attr`` (page ``LPAGE_MEM`` of the core-local block, :doc:`registers`) drives
``ib_pma_t`` (per region: enable, base bits [31:12], compare mask; all registers) to the I-cache
(``ib_iside.pma_i``) and the D-cache side (``ib_dside.pma_i``), and ``excl_retry`` (the AMO
retry limit) to ``ib_dside.excl_retry_i``; ``ib_dside.excl_fail_o`` pulses for every exclusive
write answered ``OKAY`` and counts in ``EXCL_FAILS``. Both caches match a registered address
with ``ib_pkg::ib_pma_hit``.

Error injection
---------------

The fault collector's injection registers drive ``ib_inject_t`` to the targets and take
``ib_inject_ack_t`` back. ``itcm_arm``, ``dtcm_arm`` and ``dc_arm`` stay high until the target
has written its next data word with ``flip_mask`` inverted over the 39-bit encoded word (one or
two bits: a single- or double-bit error); the target then pulses its ``*_done`` for one cycle
and the collector disarms. ``ic_tag_arm`` and ``dc_tag_arm`` do the same with the parity bit of
the next tag written. ``axi_i_timeout`` and ``axi_d_timeout`` are one-cycle pulses into the
masters' timeout cells (``force_i``).
