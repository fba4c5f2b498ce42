Pipeline backbone: EX, ME, WB, commit and traps
===============================================

``ib_core`` ties the units together; its back end ``ib_core_be`` holds the EX, ME and WB
stage registers of both slots, the forwarding multiplexers, branch resolution, commit, precise
traps, interrupts and the retirement port. The front end (F1, F2, DE, IS; ``ib_core_fe``) is
described in :doc:`fetch` and :doc:`decode`, the execution units in :doc:`exec_units`, the
load-store unit in :doc:`lsu` and the CSRs in :doc:`csr`. Ports between the units are given in
:doc:`interfaces`.

The stage handshaking follows the linear pipeline with controlled handshaking between stages and
result forwarding of "VSRV1 and VSRV2 RISC-V CPU Cores: Architecture, Design and
Implementation" (VLSI Solution Oy, 2026), sections 2.2 and 3.4.8, widened to two slots and
extended by a registered execute redirect and a commit stage with precise traps.

Structure
---------

::

        IS (ib_idu)
          | is_valid_o[1:0], is_o[1:0]             ex_ready_o
          v
   +-------------------------------- ib_ex_stage ----------------------------------+
   | EX register (2 x ib_issue_t + valid)                                          |
   |   4 x ib_fwd_mux (rs1/rs2 of both slots: RF, ME0, ME1, WB0, WB1) -> capture   |
   |   operand select -> 2 x ib_alu                                                |
   |   2 x ib_branch_unit -> registered EX redirect and bp update -> ib_fetch      |
   |   ib_mul stage 1 (slot with FU_MUL), ib_div (slot with FU_DIV)                |
   |   memory uop of the slot with FU_LSU -> ib_lsu EX inputs                      |
   | ME register (2 x ib_pipe_t + valid, trigger marks); multiply result for WB    |
   +-------------------------------------------------------------------------------+
          | me_valid[1:0], ib_pipe_t x 2 (uop, result, next pc), registered
          v
   +-------------------------------- ib_me_stage ----------------------------------+
   | ME view       (ib_lsu ME: data, store buffer; ib_mul stage 2; ib_csr read)    |
   | WB register   (+ multiply result; + CSR read value and check, in ib_csr)      |
   +-------------------------------------------------------------------------------+
          |
          v
   +-------------------------------- ib_commit ------------------------------------+
   | WB result select (ALU/branch/div, multiply, ib_lsu wb_result_o, CSR value)    |
   | exceptions and interrupt decision, commit slot 0 then slot 1                  |
   | register-file write (2 ports) -> ib_idu, commit redirect -> ib_fetch, ib_idu  |
   | retirement port retire_o[1:0], interrupt-controller acknowledges (registered) |
   +-------------------------------------------------------------------------------+
          ^ trap, MRET/MNRET, CSR write           | intr request, mtvec, mepc, priv
          +------------------ ib_csr (ib_counters, ib_csr_pmp) <---------+

===================  ==========================================================================
module               function
===================  ==========================================================================
``ib_core``          instantiates ``ib_core_fe``, ``ib_core_be``, debug mode, triggers, WFI;
                     redirect wiring, perf events
``ib_core_fe``       the front end: instantiates ``ib_fetch`` and ``ib_idu``; the decoder's
                     input from the abstract-command sequence while halted
``ib_core_be``       the back end: instantiates ``ib_ex_stage``, ``ib_lsu``, ``ib_me_stage``,
                     ``ib_core_wb`` and, with HasFpu, ``ib_core_fp``; the memory uop and the
                     CSR read in ME
``ib_core_wb``       the WB side: instantiates ``ib_commit``, ``ib_csr`` and ``ib_dbg_abs``,
                     which exchange the CSR access, trap and interrupt signals among themselves
``ib_ex_stage``      EX register, forwarding, operand selection, ALUs, branch units, multiplier
                     stage 1, divider control, EX redirect and branch-predictor update
                     registers, the ME register and the multiply result register for WB
``ib_fwd_mux``       one operand's forwarding multiplexer (five sources)
``ib_branch_unit``   compare, target, link, sequential pc and mispredict of one slot
``ib_me_stage``      ME valid masking, WB stage register, ME and WB destinations
``ib_commit``        WB result select, exceptions, interrupts, commit, register-file write,
                     commit redirect, architectural next pc, retirement port, acknowledges
``ib_csr``           CSR file (read and check in ME, registered into WB; write in WB),
                     privilege, trap entry and return
``ib_csr_trap``      mepc, mcause, mtval, mnepc, mncause, mtvec, mcounteren, mscratch,
                     mnscratch
``ib_csr_intr``      interrupt and NMI request, WFI wake-up (registered)
``ib_counters``      mcycle, minstret, mhpmcounter3..10, mhpmevent3..10, mcountinhibit
``ib_csr_pmp``       pmpcfg0..3, pmpaddr0..15: storage only, no access is checked
===================  ==========================================================================

``ib_core_pkg`` (``rtl/core``) holds the one struct that passes between these modules:
``ib_pipe_t`` = {``uop``, ``result[31:0]``, ``next_pc[31:0]``}. ``result`` is the ALU result,
the link address (``FU_BR``), the divider result (``FU_DIV``) or the CSR source operand
(``FU_CSR``: rs1, or the zero-extended immediate); ``next_pc`` is the pc of the next
instruction in program order as resolved in EX (branch target, or pc + 2/4).

Stage registers and flow control
--------------------------------

Each stage register holds a valid bit per slot and the payload of both slots; slot 1 valid
implies slot 0 valid, except that slot 1 alone can be dropped (below). Control state (valid
bits, redirect registers, divider state, forwarding selects) is reset; payloads have enables
and no reset. The enable of a payload is the stage's advance (the EX payload: advance and the
slot's IS valid bit, as IS offers it), never a kill: kills only clear valid bits.

Signals used below: ``flush`` is the registered commit redirect (asserted in the cycle fetch
takes it); ``ex_redir`` the registered EX redirect (same timing); ``me_stall`` is
``ib_lsu.me_stall_o``; ``div_wait`` is "a divide in EX has no result yet".

============  ===========================================================================
stage         rule
============  ===========================================================================
EX valid      ``ex_v[s] = ex_valid_q[s] & !flush & !ex_redir``: in a flush or EX-redirect
              cycle the pair in EX is dropped (it is younger than the redirecting
              instruction).
EX advance    ``ex_adv = !me_stall & !div_wait``. ``ex_ready_o = ex_adv``: IS hands a pair
              to EX only in a cycle in which EX, ME and WB all move on (also when EX is
              empty), so the forwarding selects computed in IS (which assume exactly that)
              always hold.
EX load       flush or EX-redirect cycle: valid cleared (IS offers nothing then). Else on
              ``ex_adv``: valid and payload from IS. Else hold, with operand capture.
ME valid      ``me_v[s] = me_valid_q[s] & !flush``.
ME advance    ``me_adv = !me_stall``. ME valid loads ``ex_v & ex_adv`` (slot 1 also
              needs "slot 0 did not redirect", see branch resolution); when EX does not
              advance but ME does, ME gets a bubble. The ME payload of both slots is
              loaded on ``ex_adv`` alone, so the branch compare behind the slot-1 kill
              drives one valid bit, not the enable of the payload flops.
WB            ``wb_v[s] = wb_valid_q[s] & !flush``. WB loads ``me_v & me_adv`` every cycle:
              WB never stalls, every valid WB slot commits, traps or is killed by an older
              slot's trap or an interrupt in its cycle.
============  ===========================================================================

The only combinational ready path is ``me_stall`` (registered-derived inside the LSU) and the
divider's registered ``done_o`` -> ``ex_adv`` -> ``ex_ready_o`` -> IS issue decision -> DE
take: two stages. All kills use registered signals (``flush``, ``ex_redir``) except the
same-cycle kill of slot 1 behind a mispredicting slot 0, which only gates the ME valid bit.

Reach of the stall network: ``me_stall`` and ``ex_adv`` are late (the D-cache and device
response valids, the store-buffer compare and the sequencers' states come through them), so they
end in register enables and valid bits inside the core and the LSU and in the IS issue decision.
They do not reach a TCM: the LSU's EX read request to the ITCM or DTCM is made whether or not EX
advances (a read granted while EX holds is dropped and made again, chapter "Load-store unit",
*Read request in EX*), so the TCM bank arbitration, and through it the AXI slave port's and the
fetch unit's grants, never wait for the stall of the same cycle. The D-cache read request of EX
is still made in the cycle EX advances; the D-cache computes its grant from its own registers, so
``ex_adv`` ends there in the lookup register's enable.

Forwarding and operand capture
------------------------------

Each of the four source operands in EX has an ``ib_fwd_mux`` controlled by the select that IS
computed (``rs1_fwd``, ``rs2_fwd`` of ``ib_issue_t``), decoded to one-hot when EX loads the pair
so that the multiplexer is one AND-OR level:

==========  =================================================================================
select      value
==========  =================================================================================
FWD_RF      ``rs1_val``/``rs2_val`` of the EX register (register file read in IS, with
            write-through of WB)
FWD_ME0/1   ``result`` of ME slot 0/1 (ALU, link and divide results are final at the end of
            EX)
FWD_WB0/1   the register-file write value of WB slot 0/1 (ALU/branch/divide, multiply, load
            and CSR read value; all but the load result are flops in WB)
==========  =================================================================================

While EX holds (``ex_adv`` low) it writes the forwarded values back into ``rs1_val`` and
``rs2_val`` every cycle and sets both selects to ``FWD_RF``; from the next cycle on the captured
values are used. So a producer that leaves ME or WB while EX waits is not lost, and the
divider's operands stay stable while it iterates. IS never forwards from ME a producer marked
``late`` (load, LR, SC, AMO, multiply, CSR), see :doc:`decode`.

``ex_dst_o``, ``me_dst_o`` and ``wb_dst_o`` (``ib_dst_t`` per slot) give IS the destination of
each valid stage slot that writes rd; ``late`` is set for ``FU_LSU``, ``FU_MUL`` and
``FU_CSR``. They use the registered valid bits after the registered kills.

Operand selection and execution
-------------------------------

* ALU operand a: rs1 (``OPA_RS1``), pc (``OPA_PC``) or zero (``OPA_ZERO``); operand b: rs2
  (``OPB_RS2``) or ``imm`` (``OPB_IMM``). One ``ib_alu`` per slot.
* Multiply: one ``ib_mul``, fed by the slot with ``FU_MUL`` (at most one per pair);
  ``ex_valid_i`` is that slot's ``ex_v``, ``ex_adv_i = ex_adv``. The result comes out of ME
  (``me_result_o``) and is registered into WB, so a multiply is forwarded from WB only.
* Divide: one ``ib_div``, fed by the slot with ``FU_DIV``. ``start_i`` in the first EX cycle of
  a valid divide (divider state idle); EX holds until ``done_o``; the result is taken from
  ``result_o`` in the ``done_o`` cycle or, if ME stalls then, in a later cycle (it stays valid
  until the next start). ``kill_i`` when the EX pair holding a running or finished divide is
  dropped (commit redirect, which includes an interrupt, or EX redirect); the divide is then
  executed again from the start when it is refetched.
* Memory: the uop of the slot with ``FU_LSU`` goes to ``ib_lsu`` with its forwarded rs1 and
  rs2. ``ex_valid_i`` is that slot's ``ex_v``: it does not include the same-cycle kill of slot 1
  behind a mispredicting slot 0, which would put the branch compare in front of the TCM
  request. Such a killed load may read a TCM; ``me_valid_i`` is low for it in ME, so the LSU
  drops it (no store-buffer entry, no device access).
* CSR: ``result`` carries the source operand (rs1 forwarded, or ``imm`` for the immediate
  forms); the CSR is read and checked in ME and written at WB (below).

Branch resolution
-----------------

Each slot has an ``ib_branch_unit``:

* compare of rs1 and rs2 (equal, signed and unsigned less-than) for ``br_op`` BEQ .. BGEU;
  JAL and JALR are always taken;
* target = pc + imm (branches, JAL) or rs1 + imm (JALR), bit 0 cleared, by a dedicated adder;
  with compressed instructions every target is 2-byte aligned, so there is no
  instruction-address-misaligned exception. The comparison of the target with
  ``bp.pred_target`` does not wait for the adder: base + imm = p holds exactly when the carries
  implied by the bits base ^ imm ^ p equal the carries generated one bit lower
  ((base & imm) | ((base ^ imm) & ~p)), a carry-free test;
* sequential pc = pc + 2 (``is_rvc``) or pc + 4; the link value of JAL/JALR is the sequential
  pc;
* ``next_pc`` = target when taken, else the sequential pc (every slot computes it);
* mispredict when the direction differs from ``bp.pred_taken``, or when both are taken and the
  target differs from ``bp.pred_target``. A slot that is not a control transfer but was
  predicted taken (a BTB alias) mispredicts too, with ``next_pc`` = pc + 2/4.

A pair holds at most one control transfer (the pairing rules of :doc:`decode`), but a BTB
alias can sit beside it. The resolving slot is slot 0 when it is ``FU_BR`` or was predicted
taken, else slot 1; the choice uses registered fields only, so the compare result does not
steer the wide multiplexers of the redirect and update registers. A pair with two candidates
(a control transfer and an alias beside it, or two aliases) is resolved by slot 0 and always
redirects to slot 0's ``next_pc`` (reported as a mispredict): slot 1 is dropped, refetched, and
then resolves as slot 0 of a later pair. In the cycle EX advances with the resolving slot:

* if it is slot 0 and mispredicts (or the pair has two candidates), slot 1 is not passed to
  ME;
* the EX redirect register is set when it mispredicts (or the pair has two candidates):
  ``ex_redirect_o.pc = next_pc``;
* the branch-predictor update register is set for every resolved ``FU_BR`` slot and for a
  mispredicted BTB alias: ``pc``, ``is_rvc``, ``cf_type`` (``CF_BRANCH`` for an alias),
  ``taken`` (0 for an alias), ``target``, ``mispredict``, and the prediction checkpoint ``bp``.

Both registers are asserted for one cycle, the cycle after resolution; ``ex_redirect_valid_o``
and ``bp_update_valid_o`` are masked in a flush cycle (the branch is then younger than the
trapping instruction). In that cycle the EX stage drops its pair (the wrong-path pair IS handed
over at the end of the resolution cycle), and ``ib_idu`` is flushed (``flush_i = commit
redirect | EX redirect``). The redirect is
registered only when EX advances, so a branch held in EX by ME does not redirect until it
moves on, and the pair behind it is still in IS then.

Penalty: branch in EX in cycle t, target in F1 in t+1, in DE in t+3, in EX in t+5: four cycles
(t+1 to t+4) without the correct path in EX. Requirement 1's mispredict bound is this penalty.
A correctly predicted branch costs nothing here.

Redirect distribution. Each producer registers its redirect valid once per destination, so
that no single flop drives more than one unit (the copies carry the synthesis attribute
``keep``, which stops them from being merged; an assertion in each producer checks that the
copies equal the valid):

================  =====================================================================
producer          copies (``ib_fetch_pkg::Rdst*``)
================  =====================================================================
``ib_commit``     fetch, I-cache flush, ITCM arbitration, decode/issue flush, EX and ME
                  flush, LSU flush (``commit_redirect_dst_o``)
``ib_ex_stage``   fetch, I-cache flush, ITCM arbitration, decode/issue flush
                  (``ex_redirect_dst_o``)
``ib_idu``        fetch, I-cache flush, ITCM arbitration (``de_redirect_dst_o``)
``ib_realign``    the repair: fetch, I-cache flush, ITCM arbitration (``repair_dst_o``)
================  =====================================================================

The copies are the raw registered valids: the EX and decode copies are not masked by an older
redirect of the same cycle. Every destination gives the older one priority itself: fetch in
its next-PC selection and the predictor restore (commit > EX > DE > repair), decode and issue
by flushing on either the commit or the EX copy. "Any redirect" (fetch's restart, the I-cache
flush and the ITCM arbitration's flush, each the OR of its own copies) is the same whether the
valids are masked or not, since a masked valid comes with the older redirect that masks it;
so no redirect qualifies another in series. The masked ``ex_redirect_valid_o`` and
``de_redirect_valid_o`` remain for the assertions of ``ib_core`` only.

ME stage
--------

``ib_lsu`` does the ME work of the memory uop: ``me_valid_i`` is the ME valid bit of the
memory slot, ``me_adv_i = me_adv``. ``me_oldest_i`` is high when no valid instruction is in WB:
the memory uop is then the oldest uncommitted instruction, because a slot 0 paired with a
memory operation in slot 1 is never a memory, CSR, system or excepting uop and cannot trap at
WB. The multiplier's stage 2 runs from its own ME register (written on ``ex_adv``).

The ME register (valid bits and ``ib_pipe_t`` payload of both slots) is on the EX side of the
EX to ME unit boundary: ``ib_ex_stage`` holds it, with the load/store trigger marks of the
memory uop, and the multiplier's WB result register (loaded when ME advances with a multiply in
ME); ``ib_me_stage`` masks the valid bits with the flush and holds the WB register. So the
outputs of ``ib_ex_stage`` towards ME are registers, not the ALU, branch and address results
(same latency and behaviour as with the register in ``ib_me_stage``).

CSR read in ME. A CSR instruction issues alone, so it is ME slot 0 and ME never stalls for it
(``me_stall`` needs a memory uop in ME). ``ib_csr`` reads the CSR addressed by ME slot 0 and
checks the access (``csr_illegal``: see :doc:`csr`), and registers both at the end of ME,
loaded when ME slot 0 holds a valid ``FU_CSR`` uop. In WB the read value is a flop ahead of the
result select, so the CSR read multiplexers of ``ib_csr``, ``ib_counters`` and ``ib_csr_pmp``
are not in front of the WB forwarding path, and the illegal flag is a flop ahead of the commit
decision. The value read in ME equals the value the CSR holds when the instruction is in WB:

* a trap, an interrupt or NMI, MRET and MNRET raise the commit redirect, which flushes the CSR
  instruction behind them (it is in WB, masked, in the redirect cycle); the privilege mode
  changes only through those events;
* a writing CSR instruction does not always refetch (:doc:`csr`, Write ordering and refetch), so
  ``ib_issue`` holds a CSR instruction in IS while EX holds a writing CSR instruction: the
  reader is in ME one cycle after the writer's WB cycle and reads the written value (also of
  ``mcounteren`` for the access check);
* counters change by counting: ``ib_counters`` adds the counter's increment of the ME cycle to
  the value read (``mcycle`` +1, ``minstret`` + the instructions WB retires in that cycle,
  ``mhpmcounterN`` + its registered event), so ``minstret`` and ``mcycle`` read exactly what
  they read in WB;
* ``mip`` (the ``irq_i`` levels) and ``time`` (``mtime_i``) are sampled in ME, one cycle
  before WB; they change independently of the instruction stream.

WB stage and commit
-------------------

Result of a WB slot (register-file write value and WB forwarding value):

==========  ================================================================
fu          value
==========  ================================================================
FU_LSU      ``ib_lsu.wb_result_o`` (load, LR, SC, AMO)
FU_MUL      multiply result register (``ib_mul.me_result_o`` registered at ME -> WB)
FU_CSR      old value of the CSR (``ib_csr`` read in ME, registered into WB)
otherwise   ``result`` of the WB register (ALU, link, divide)
==========  ================================================================

Exceptions of a WB slot, in priority order (one cause per instruction):

#. ``uop.exc`` from fetch or decode (instruction access fault, illegal instruction), with
   ``exc_cause`` and ``exc_tval``;
#. illegal instruction detected at WB, ``mtval`` = the instruction encoding: a CSR access that
   ``ib_csr`` refuses (checked in ME, registered, see :doc:`csr`); MRET or MNRET in U-mode;
   WFI in U-mode with ``mstatus.TW`` = 1; a CBO instruction in U-mode (``menvcfg`` is zero, so
   CBIE and CBCFE disable them);
#. ECALL (cause 8 in U-mode, 11 in M-mode, ``mtval`` = 0) and EBREAK (cause 3,
   ``mtval`` = pc);
#. the memory exception of the LSU (``wb_exc_o``, ``wb_exc_cause_o``, ``wb_exc_tval_o``) for
   the memory slot.

Commit in a cycle, with ``intr`` the interrupt decision below:

* ``intr``: an interrupt or NMI is taken before WB slot 0; nothing in WB commits.
* else slot 0 with an exception traps and slot 1 is killed; slot 0 without one commits.
* slot 1 commits when slot 0 commits and slot 1 has no exception; it traps when slot 0 commits
  and it has one.

Committing means: the register-file write (``rf_we_o[s]`` when ``rd_en``; slot 1 wins a
same-register write, inside ``ib_regfile``), ``wb_commit_i`` of the LSU for the memory slot
(a store becomes drainable), the CSR write, MRET/MNRET state change, and the minstret count.
CSR instructions, ECALL, EBREAK, MRET, MNRET, WFI, FENCE and FENCE.I are issued alone (slot 0
of a pair with an empty slot 1); the CSR access and the returns are only handled in WB slot 0
(an assertion checks that slot 1 never holds one).

Commit redirect (registered, one cycle, takes priority over everything else):

======================================  ===============================================
event in WB                             redirect pc
======================================  ===============================================
exception (either slot)                 ``mtvec`` base (direct or vectored)
interrupt                               ``mtvec`` base, or base + 4 x cause (vectored)
NMI                                     ``Cfg.NmiVector``
MRET / MNRET committed                  ``mepc`` / ``mnepc``
CSR write that refetches committed      pc + 4 (refetch)
FENCE.I committed                       pc + 4 (refetch)
======================================  ===============================================

A CSR instruction writes unless it is CSRRS/CSRRC (or an immediate form) with ``rs1`` (the
immediate field) zero; a write refetches only when it changes fetch, PMP, privilege or cache
behaviour (``csr_flush_o`` of ``ib_csr``; the list is in :doc:`csr`), the others take effect in
order without a redirect. In the
redirect cycle fetch, DE, IS, EX and ME drop their contents, WB drops what came from ME, the
LSU drops its uncommitted state (``flush_i``) and, after a trap, MRET or MNRET, the LR/SC
reservation (``resv_clear_i``, registered with the redirect).

Exceptions while ``mnstatus.NMIE`` = 0 (in an NMI handler) are taken as any other exception:
the RNMI exception trap handler address of the Smrnmi extension is the ``mtvec`` base.

WFI retires as a no-operation (the Privileged specification allows WFI to complete at once);
the pipeline keeps running.

Interrupts and NMI
------------------

``ib_csr`` registers, every cycle, the interrupt request from ``irq_i`` and the next values of
``mie``, ``mstatus.MIE``, the privilege mode and ``mnstatus.NMIE`` (so that the request never
lags a CSR write, trap or return by a cycle):

* NMI: ``irq_i.nmi`` and NMIE;
* maskable: NMIE and (U-mode or ``mstatus.MIE``) and an enabled pending source, in priority
  order MEI (``irq_i.meip`` and ``mie.MEIE``), MSI, MTI.

Cause of the taken request: NMI: ``mncause`` = 0x8000_0000 (no NMI cause codes); external:
``mcause`` = 0x8000_0000 + 16 + ``irq_i.ext_id`` (the interrupt controller's source number, also
used for the vector); software 0x8000_0003; timer 0x8000_0007.

The request is taken at WB in the cycle after it is registered when:

* WB slot 0 holds a valid instruction and no memory uop in WB has performed its device access
  or AMO (``ib_lsu.wb_noint_o``); it is taken before slot 0 (mepc = slot 0's pc);
* or WB is empty and ME holds no valid memory uop (a device access or AMO may already be under
  way there); mepc is then the architectural next pc: the pc of the next instruction to commit,
  kept by ``ib_commit`` (boot address after reset, then the ``next_pc`` of the last committed
  instruction or the target of the last commit redirect).

Taking it writes ``mepc``, ``mcause``, ``mtval`` = 0, ``mstatus`` (MPIE = MIE, MIE = 0, MPP =
privilege) and enters M-mode; an NMI writes ``mnepc``, ``mncause``, ``mnstatus`` (MNPP =
privilege, NMIE = 0) instead. Both redirect as in the table above. A divide in EX is dropped
with the rest and executed again after the return. A memory uop in ME (including a FENCE or
FENCE.I waiting for the store buffer to drain) delays the interrupt until it reaches WB.

Latency from ``irq_i`` at ``ib_core``: registered request in cycle c, taken at WB in c+1,
commit redirect (handler pc in F1) in c+2, handler's first instruction in WB in c+8 at the
earliest (F2, DE, IS, EX, ME, WB), on ``retire_o`` in c+9.

Retirement port
---------------

``retire_o[1:0]`` (``ib_retire_t``) is registered: it shows in cycle t+1 what WB did in cycle t,
one entry per slot (``RET_NONE`` when nothing). Only ``kind`` is control (reset to
``RET_NONE``, loaded every cycle); the other fields are datapath flops loaded with each record
(kind not ``RET_NONE``) and hold their last record while ``kind`` is ``RET_NONE``, when they
have no meaning:

===========  =====================================================================================
kind         fields
===========  =====================================================================================
RET_INSN     pc, insn, priv, ``rd_we``/``rd``/``rd_wdata`` (the register-file write),
             memory fields from ``ib_lsu.wb_mem_*`` for the memory slot (zero otherwise),
             ``next_pc`` = pc of the next instruction in program order (branch target, pc + 2/4,
             ``mepc``/``mnepc`` for MRET/MNRET, pc + 4 for a refetching CSR write)
RET_EXC      pc, insn, priv, ``cause`` (mcause written), ``tval``, ``next_pc`` = trap vector;
             no register or memory fields
RET_INTR     slot 0 only: ``pc`` = mepc (mnepc), ``insn`` = 0, ``cause``, ``nmi``, ``next_pc`` =
             vector; slot 1 is ``RET_NONE``
===========  =====================================================================================

``priv`` is the privilege mode in which the instruction executed (before a trap or return).
Slot 1 is never used without slot 0; ``retire_o[1].pc`` equals ``retire_o[0].next_pc`` when both
are used, and the first pc of a cycle equals the last ``next_pc`` retired before.

With ``HasFpu`` (ftl) a ``RET_INSN`` record also carries the FP fields ``frd_we``, ``frd``,
``frd_wdata`` (FLW), ``fp_late``, ``fp_tag`` (an FP-unit operation with an FP destination: its
register write and flags come later on ``fp_done_o``) and ``fflags`` (an FP-unit operation with
an integer destination, which retires like a multiply); they are zero otherwise and in channel.
:doc:`fpu` (*Core integration*) gives the rules and the completion records.

FP-unit operations (``FU_FPU``) pass EX, ME and WB like the other uops: the unit takes the
request when the uop leaves EX (EX holds while the unit refuses it), the uop commits at WB with
its pair, and an integer result is written at WB like a multiply result. The scoreboard treats
such an operation as a late producer in EX and ME. A slot 0 FP-unit operation cannot trap at WB,
so a memory uop in slot 1 behind it is the oldest uncommitted one in ME as before.

Interrupt-controller acknowledges
---------------------------------

``ib_commit`` registers, for the interrupt controller, one-cycle pulses in the cycle after the
event in WB (the cycle of its commit redirect):

=====================  ==========================================================================
output of ``ib_core``  meaning
=====================  ==========================================================================
``irq_ack_o``          a maskable interrupt was taken
``irq_ack_cause_o``    with ``irq_ack_o``: its ``mip`` bit, ``IRQ_M_EXT`` (11), ``IRQ_M_SOFT`` (3)
                       or ``IRQ_M_TIMER`` (7)
``irq_ack_id_o``       with ``irq_ack_o``: ``irq_i.ext_id`` of the taken external interrupt
                       (``mcause`` = 0x8000_0000 + 16 + id), 0 for the others
``nmi_ack_o``          an NMI was taken
``mret_o``             an MRET committed (MNRET does not raise it)
=====================  ==========================================================================

The cause and id are those of the registered request that was taken (``ib_csr`` registers them
with ``intr_valid_o``), so they name the source whose vector the core jumps to even when
``irq_i`` has changed since.

Performance events
------------------

``ib_core`` gathers ``ib_perf_t`` (bit n counted by ``mhpmevent`` = n + 1, see :doc:`csr`):
``cycle`` = 1; ``icache_miss`` from the I-cache (``ic_miss_i``; ``ib_fetch`` contributes none); ``dcache_miss`` from the D-cache, one per MSHR
allocation (``perf_miss_o``, :doc:`dcache`); ``dual_issue``, ``issue_empty``, ``issue_stall``, ``load_use_stall`` from
``ib_idu``; ``branch_resolved`` from the EX update register; ``mispredict`` from a register of
the EX stage set with the EX redirect when the resolving slot's direction or target was wrong
(a double-candidate redirect whose slot 0 was predicted right is not counted); ``div_busy`` =
EX waits for the divider; ``sb_full_stall``, ``dev_wait`` from ``ib_lsu``; ``intr_taken``,
``exc_taken`` from commit; ``ic_fill_wait`` (bit 14) from the I-cache (``ic_fill_wait_i``,
:doc:`icache`). ``ib_csr`` registers the vector before counting (one cycle
later).

Timing
------

Paths planned for 425 MHz (2.353 ns, a 32-bit add about 1.1 ns):

* WB result (LSU alignment, result select) -> forwarding multiplexer -> ALU -> ME register;
  the same forwarded operand -> branch compare or target adder -> mispredict -> EX redirect
  register and ME slot-1 valid (a valid bit only: the ME payload enable is ``ex_adv``). The CSR
  read value is a flop in WB; the CSR read multiplexers end in that flop at the end of ME, the
  counters' late term being ``instret`` (commit decision -> 64-bit increment -> register).
* forwarded rs1 -> LSU address generation -> TCM request (inside ``ib_lsu``), without the
  branch outcome in front of it.
* WB exceptions (the CSR illegal flag is a flop) and the registered interrupt request ->
  commit decision -> register-file write enables, LSU commit, CSR next state, commit redirect
  register; the vector is one 30-bit add of the registered cause to the ``mtvec`` base.

Assertions
----------

At the end of the modules (simulation only): slot 1 valid implies slot 0 valid in every stage
and at the IS output; at most one control transfer, one memory operation and one multiply or
divide per EX pair; slot 1 never holds a serializing uop, a CSR or a system uop; the EX redirect
and the bp update are one-cycle pulses and never follow a flush or another EX redirect in the
next cycle; every valid WB slot commits, traps or is killed in its cycle; WB slot 0's pc equals
the architectural next pc; the retirement port's slots are in order and contiguous; ``me_stall``
only with a memory uop in ME; the divider's ``done_o`` only while a divide is in EX; every
forwarding select is one-hot in every cycle; the branch unit's carry-free target check equals
the comparison of the adder's target with the predicted one, and only a control transfer is
taken; a counted mispredict comes with its redirect; at most one interrupt-controller
acknowledge per cycle, each with its commit redirect.

Development checks
------------------

The committed tests of the backbone are the top-level tests of :doc:`testplan`, written from the
specification; ``make test-top-ftl`` and ``make test-top-channel`` were run. What was run on
``ib_core`` with the fetch, decode, execution and load-store units, not committed:

* Verilator ``--lint-only -Wall`` and slang on ``ib_top`` in both configurations: no warning
  in ``rtl/core`` and ``rtl/csr``; Verible's format check; Yosys ``read_slang``, ``proc`` and
  ``check`` (``make elab``) in both configurations: no latch, no combinational loop, no
  undriven or multiply driven net.
* A private bench around ``ib_core`` (one-cycle memory models with random grant stalls, a
  device that ends the test, raises interrupt lines and acknowledges them), with assertions on
  and random initial state, both configurations:

  * random instruction programs (RV32IM with Zba, Zbb and Zicond operations, compressed and not,
    loads and stores to DTCM, forward branches, counted loops, calls and indirect jumps) whose
    every retired pc, register write and next pc was compared with an ISA model written for the
    purpose: 120 programs of about 1,000 instructions, no mismatch;
  * a C kernel (CRC32, multiply, divide, bit manipulation) compiled with gcc -O2 whose result
    was checked against the same code compiled for the host, with and without random
    interrupts and NMIs (divides abandoned by interrupts and executed again);
  * self-checking assembly programs for ECALL, EBREAK, illegal instructions, illegal CSR
    accesses, the CSR read/modify/write and WARL rules, counters and events, U-mode, MRET,
    NMIE, vectored external interrupts, NMI and MNRET, AMOs, LR/SC with a trap in between,
    store-to-load forwarding, FENCE.I with code written by a store, misaligned and unmapped
    accesses;
  * in every run, each cycle: ``irq_ack_o`` and ``nmi_ack_o`` against the ``RET_INTR`` records
    of ``retire_o`` (and their ``nmi`` flag), ``irq_ack_cause_o`` and ``irq_ack_id_o`` against
    the record's ``cause``, ``mret_o`` against the retirement of an MRET; no mismatch.

  Measured there (core ports, one-cycle memories): a mispredict costs four cycles; an interrupt
  reaches ``retire_o`` (``RET_INTR``) two cycles after ``irq_i`` rises and the handler's first
  instruction nine cycles after it.

* ``make synth`` (ftl: Yosys with the slang frontend, ASAP7 RVT cells, OpenROAD timing of the
  netlist with ideal clocks and no wire parasitics): setup met at the slow corner; the worst
  register-to-register path of the core clock (384 ps slack) runs from the WB register through
  the commit decision and the ``minstret`` read increment into the CSR read register. It is a
  synthesis estimate, not a sign-off.

Not run: placement and routing (``make pnr``), and anything with an interrupt
controller, PMP checks or debug, which the design does not contain.
