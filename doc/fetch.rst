Fetch and branch prediction
===========================

``ib_fetch`` holds the F1 and F2 stages, the realignment buffer, the instruction queue and the
fetch port; ``ib_bpu`` (inside it) holds the gshare table, the BTB and the return stack. Ports
are given in :doc:`interfaces` (``ib_fetch``); request and response structs are the package's
``ib_imem_req_t`` and ``ib_mem_rsp_t`` (type parameters ``imem_req_t`` and ``mem_rsp_t``).

Structure
---------

::

   redirects (commit, EX, DE), repair --+
                                        v
            +--------- F1 -----------------------------------+
            | PC select -> cur_pc ------------> imem_valid_o / imem_req_o (block = pc & ~7)
            |              |                                  |
            |              +--> ib_bpu lookup: ib_btb, ib_gshare, ib_ras (flop arrays)
            |                   segment end, prediction, next pc, ghist / RAS checkpoint
            |                   (after a restart: also the next block, double lookup)
            |                   -> f1_pc (on grant)       -> request FIFO (3 entries)
            +----------------------------------------------------+
                                        |  imem_rsp_valid_i / imem_rsp_i (in order)
            +--------- F2 ---------------v-------------------+
            | drop (discard counter) or write the segment's halfwords with their
            | metadata into ib_realign (8 halfwords, head at position 0); a double
            | response writes the segments of both blocks
            +----------------------------------------------------+
                                        |
            +--------- DE (fetch side) --v-------------------+
            | ib_realign: extract up to 2 instructions, consistency check -> repair
            | ib_iq: 6-entry queue, head shown with bypass -> fe_valid_o / fe_instr_o
            +----------------------------------------------------+

=================  =========================================================================
module             function
=================  =========================================================================
``ib_fetch``       F1 PC select, fetch port, outstanding and discard counters, request FIFO,
                   F2 response handling; instantiates the modules below
``ib_fetch_pkg``   internal structs of the front end (segment descriptor, buffer entry, taken
                   target, repair)
``ib_bpu``         segment prediction from BTB, gshare and return stack (two lookups after a
                   restart); speculative global history and return-stack pointer, their
                   restore; training stage
``ib_bpu_seg``     prediction of one segment from the table outputs of its block (instanced
                   for the looked-up block and the block after it)
``ib_btb``         set-associative BTB, flop array, two lookup ports, training port, invalidate
                   port
``ib_gshare``      2-bit counters, flop array, two lookups of four counters, training port
``ib_ras``         return stack (entries and pointer)
``ib_realign``     eight-halfword realignment buffer with its target FIFO, extraction,
                   consistency check (repair)
``ib_iq``          six-entry instruction queue with bypass
=================  =========================================================================

Stages
------

Timing of one fetch block from a TCM (one cycle from grant to response):

======  ===================================================================================
cycle   work
======  ===================================================================================
F1 (t)  PC select; BTB, gshare and return-stack lookup of the block; request of the block
        address on the fetch port; on grant the next PC (prediction or sequential) is
        registered and the request's segment descriptor enters the request FIFO
F2      the response: per halfword error flags; the halfwords of the segment are written into
        the realignment buffer at the end of the cycle
DE      extraction of up to two instructions from the realignment buffer; with an empty queue
        they are shown to decode in this cycle (bypass), otherwise they enter the queue behind
        older ones
======  ===================================================================================

A redirect asserted in cycle t (F1) gives the target instruction to decode in cycle t+2, to IS in
t+3 and to EX in t+4. With the double-width fetch of a restart (`Double-width fetch after a
restart`_) the block after the target's block reaches decode in t+2 as well, and the lookup of
t+1 is the block after those two.

Fetch blocks and segments
~~~~~~~~~~~~~~~~~~~~~~~~~

A fetch block is the aligned 64-bit word at ``pc & ~7`` (four halfwords, offsets 0 to 3). A
*segment* is the part of one block that is used: from the start halfword ``pc[2:1]`` to the last
halfword chosen by the prediction (offset 3 when nothing is predicted taken). The first block after
a redirect starts at the redirect PC's halfword; a predicted target starts at its halfword; other
blocks start at offset 0. Only the segment's halfwords enter the realignment buffer.

PC select (F1)
--------------

``cur_pc``, the PC whose block is looked up and requested in the cycle, is in priority order
(the selects are the raw registered redirect valids, fetch's copies, see :doc:`pipeline`; the
priority applies here and in the predictor restore only):

1. commit redirect (``commit_redirect_i.pc``),
2. execute redirect (``ex_redirect_i.pc``),
3. decode redirect (``de_redirect_i.pc``),
4. fetch repair (registered inside fetch, see `Consistency check and repair`_),
5. ``boot_addr_i`` in the first cycle with ``fetch_enable_i`` high after reset,
6. ``f1_pc``: the prediction or the sequential block registered by the last granted request,
   or the same PC again when the last request was not granted.

Every candidate is a register (or the static boot address), so the request address is the
output of one six-way priority multiplexer. Beside it, each candidate's ITCM region (an
address compare against the ITCM base) is decoded in parallel and selected the same way
(``imem_itcm_o``): the top level routes the request to the ITCM or the I-cache by that bit
instead of decoding the multiplexed address. The I-cache's flush (``imem_flush_o``) and the
ITCM arbitration's flush (``imem_flush_itcm_o``) are each the OR of their own copies of the
commit, EX, decode and repair valids.

The lookup of ``cur_pc`` gives the next PC used when the request is granted: the predicted
target, the halfword after a not-taken predicted branch when the block must be split (see
`Prediction lookup`_), or the next block ``(pc & ~7) + 8``. Bit 0 of every PC is ignored.

Requests are made only while ``fetch_enable_i`` is high; before the first enabled cycle after
reset nothing is requested. Dropping ``fetch_enable_i`` later pauses requests; the PC is kept.

Fetch port
----------

``imem_valid_o`` with ``imem_req_o.addr = cur_pc & ~7`` in F1; the request is taken when
``imem_gnt_i`` is high in the same cycle. A request not granted (bank busy) is made again in the
next cycle for the same block, or for a redirect target. Responses come in request order, one
cycle after the grant from a TCM and possibly later from the I-cache; they are never
back-pressured, so a request is made only when the response will fit:

* outstanding: at most two granted requests without response (``MaxOutstanding = 2``; a
  double request counts once). A request
  is allowed when fewer than two are outstanding at the start of the cycle, or in a restart
  cycle (the restart abandons every outstanding request, so its target is requested at once
  also when an I-cache replay or fill left two outstanding). ``imem_valid_o``
  does not depend on ``imem_rsp_valid_i``: the I-cache's response comes from its tag compare
  late in the cycle, and the memory side's RAM address depends on the request. With a memory
  that answers one cycle after the grant at most one request is outstanding at the start of a
  cycle, so the limit never holds a request back; with the I-cache streaming a fill two are
  outstanding until the older is answered.
* targets: see the target FIFO under `Realignment buffer`_.
* room: the realignment buffer holds at most eight halfwords. Let ``R`` be its fill at the
  start of the cycle, ``E`` the halfwords extracted in the cycle (gross: before the consistency
  check), ``reserved`` the halfwords of all live outstanding segments (the one answering in this
  cycle included) and ``4 - pc[2:1]`` the largest segment the new request can have (``pc`` the
  registered ``f1_pc``). A request is made only when

  ``R - E + reserved + 4 - pc[2:1] <= 8 + C``

  evaluated as ``R + reserved + 4 - pc[2:1] <= 8 + E + C``, where the credit ``C`` is 2 when the
  queue will have two free entries in the next cycle whatever decode takes (registered fill plus
  this cycle's extraction at most ``IqEntries - 2``), and 0 otherwise. In a redirect or repair
  cycle the buffer and the live requests are dropped, and at boot the buffer is empty, so the
  check passes.

The check is made one cycle ahead and registered (``room_q``): in cycle t-1 fetch evaluates it
on the state of cycle t, from the next-state values of the buffer (fill ``cnt_d``, and the
lengths and completeness of the first two instructions of its next contents, ``nx_*`` of
``ib_realign``), of the queue (its room in cycle t, ``nx_room_o`` of ``ib_iq``), of the reserved
halfwords, the target count and ``f1_pc``. The queue's room in cycle t depends on decode's take
in cycle t-1, which comes late (behind the back end's stall): the queue gives it for each take
count (0, 1, 2; ``FeTakeCases``), the check is formed for each and for each grant outcome, and
the take and the grant select one at the end. The response of cycle t-1 comes late as well (the
I-cache's hit decision): the buffer gives its next-cycle view for each response case (none, one
segment, both segments of a double response; ``FeRspCases``), fetch forms the reserved halfwords
and taken segments kept for each, and the response valid (``imem_rsp_valid_i``, with
``imem_hi_valid_i`` for a double one) selects the case first, before the grant and the take.
The request valid of cycle t is then
``fetch_enable_i`` and ``pc_valid`` and the outstanding limit and (restart or boot or
``room_q``): a few gates from registers, not behind the extraction of the cycle, the decode take
or the restart. ``E`` is the extraction before the consistency check and without a flush; the
credit's queue condition counts the instructions of cycle t that would be extracted before the
consistency check (the queue gives the condition for each number extracted, ``nx_room2_o``,
and fetch selects it), which are more than the extracted ones only in a
cycle that detects a repair (its request is dropped by the repair anyway). So the registered
check passes only where the check on the cycle's own state passes (``ib_realign`` asserts that
its next-cycle view equals the next cycle's state; ``ib_fetch`` asserts the bound above for
every request); outside such a repair cycle the two decisions are the same.

Why the response fits: responses come in order, so every older live segment is written before the
new one. With ``C = 0`` the bound holds without any later extraction. With ``C = 2`` the queue
accepts the next two instructions of the stream whatever decode does, and both are complete
before the new response is written (their halfwords are in the buffer or in older segments), so
at least two halfwords leave the buffer first, unless the buffer and the older segments hold two
halfwords or fewer, in which case the new segment fits anyway. Only a repair can stop that
extraction, and a repair drops the buffer and every outstanding response in the next cycle; a
response that does not fit is then not written (asserted: an overflow is followed by a repair).
So ``R + reserved <= 8 + C`` holds at the start of every cycle except a repair cycle. Without the
credit a halfword left over from a 32-bit instruction that spans two blocks would hold back
every other request. With straight-line code and a TCM the check admits one block per cycle.

Double-width fetch after a restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The front end looks up one fetch block per cycle, and on code that decode takes two
instructions per cycle from, the lookups are the limit: a segment that starts inside a block
(a restart target at halfword 1 to 3) or ends early (a taken prediction) gives fewer
halfwords, and nothing is ahead to make up for it. After a restart the instruction queue is
empty, so a short first segment costs decode slots that are never recovered: with the target
at halfword 3 of its block, for example, the restart delivers one halfword where the
correctly predicted path had delivered the whole block with the branch. To keep the
mispredict cost at the four cycles of the architecture, the first request after a restart
(commit, EX and DE redirect, repair) fetches and predicts two blocks:

* Request: ``imem_dbl_o`` is high with the request in the restart cycle and, when it is not
  granted, until it is (``dbl_pend_q``); it depends on the redirect inputs and a register only.
  The memory side grants the following block with the request (``imem_dbl_gnt_i`` with
  ``imem_gnt_i``) when it can read it in the same cycle: the ITCM when the other bank (the
  following block is always in the other bank) has no request, no busy cycle and no lock, and
  the block is inside the ITCM; the I-cache for a cacheable request that enters its lookup
  stage, reading the next line's set with the line's when the target is the last block of a
  line (:doc:`icache`, double grant). Without the double grant fetch continues as with a
  single request.
* Double lookup: in the same cycle ``ib_bpu`` looks up the next block too (second read port of
  the BTB and of the gshare table, ``ib_bpu_seg`` instanced twice). When the target's block has
  no counted BTB hit from the target on, its segment runs to offset 3 and changes neither the
  history nor the return stack, so the next block's prediction starts from the same state and
  is exact. If both blocks are granted, both segment descriptors enter the request FIFO (the
  second one marked as answered by the upper half of the first one's response), the next PC
  and the speculative history and return-stack update are those of the second segment. With a
  hit in the target's block, or without the double grant, the lookup is the single one.
* Response: ``imem_rsp_hi_i`` carries the following block with the response. It is the first
  response after the restart, so the realignment buffer is empty and both segments (at most
  4 + 4 halfwords) are written in that cycle; the FIFO pops both entries.
* The I-cache may answer the first block alone (``imem_rsp_hi_valid_i`` low: the following
  block missed in the read of the grant cycle, :doc:`icache`): the FIFO pops the first entry
  only, the second segment's PMP result (``f2_pmp_deny``) is stored with its entry, the double
  request stays outstanding, and the next response answers the second segment like a single
  one. ``imem_dbl_use_o`` (with the request: the double lookup's second segment is usable)
  tells the memory side whether the following block is owed at all. The ITCM always answers
  both blocks (``imem_rsp_hi_valid_i`` high).

The request FIFO has three entries: two granted requests and the second segment of a double
one. ``outstanding`` counts granted requests, so the request after a double one is made in
the next cycle as far as the outstanding limit goes. The room check admits it there only for a
target at halfword 2 or 3 of its block: the double response brings ``(4 - off) + 4`` halfwords
(target at halfword ``off``) into the empty buffer and the next segment up to four, and
``(4 - off) + 4 + 4 <= 8 + C`` (``C = 2``) fails for ``off`` 0 and 1. The bound is needed: with
two compressed instructions only two halfwords leave the buffer before that segment is written,
and the segment would not fit; with 32-bit ones four leave and it would. The check, registered a
cycle ahead, cannot tell the two apart: the lengths come with the double response, in the cycle
in which that check is used. For such a target the request follows one cycle later, and the
fetch stream after the restart loses that cycle (:doc:`known_issues`). Measured effect: see
`Costs in cycles`_.

Flush of older requests
~~~~~~~~~~~~~~~~~~~~~~~

``outstanding`` counts granted requests without response (0 to 2). On a redirect (commit, EX,
DE) or a repair, fetch asserts ``imem_flush_o`` for that cycle: the memory side abandons every
request granted before the cycle and not answered in it (no response comes for them), a
response in the flush cycle is dropped, the request FIFO is emptied and ``outstanding`` becomes
the request of the flush cycle alone (the redirect target). Every later response belongs to the
head of the request FIFO. A TCM answers exactly one cycle after the grant, so it has nothing
left to abandon; the I-cache drops the requests it holds and does not wait for a wrong-path
miss (:doc:`icache`). A fetch error on a dropped response, or on a wrong-path instruction
dropped later, never traps.

Error flags
~~~~~~~~~~~

Per halfword of the segment: ``err = rsp.err | rsp.uncorr[offset / 2]`` (uncorrectable ECC on the
32-bit half that holds it, or a bus or access error for the block). Halfwords outside the segment
are not used, so their errors are ignored. An extracted instruction carries
``fetch_err = err(first halfword) | (32-bit & err(second halfword))`` and ``fetch_err_hi`` when
only the second halfword of a 32-bit instruction has the error (mtval = pc + 2). The PMP result
of the block's two 4-byte granules, computed in F1 on the requested address (``ib_pmp_match``,
``ib_pmp_perm``, permission X, privilege ``priv_i``) and stored beside the request FIFO entry,
is ORed into the same flags: ``err |= pmp_deny[offset / 4]`` (:doc:`pmp`). The second block of
a double response is checked in F2 instead, from the block address registered in its FIFO
entry (two more ``ib_pmp_match`` and ``ib_pmp_perm``), so that F1 forms no second address; the
privilege cannot change in between (it changes only with a commit redirect, which drops the
response). Its ``err`` and ``uncorr`` flags come with ``imem_rsp_hi_i``. The fetch request's
``user`` bit is set in U-mode. ``imem_deny_o`` (with the request) is high when neither granule
of the requested block is executable: the I-cache makes no bus read for such a request.

Realignment buffer
------------------

Eight halfword entries, the oldest always at position 0. Each entry holds the halfword, its pc,
its error flag and the prediction metadata of its segment:

==============  =========================================================================
field           meaning
==============  =========================================================================
``data``        the halfword
``pc``          its address (bits 31:1)
``err``         fetch error
``pred_end``    the BTB hit of the segment ends on this halfword (its last halfword)
``pred_taken``  that hit is predicted taken
``ghist``       global history before the prediction of an instruction ending here
``ras_ptr``     return-stack pointer before the segment's prediction
``ras_top``     return-stack top entry then
==============  =========================================================================

Each cycle the extracted halfwords (0 to 4) are removed at the head, the rest shifts down, and the
segment of a live response is appended behind it (for a double response the segment of the
second block behind that of the first, ``wr2_*``; a second segment that would not fit is not
written, which the fetch asserts never happens: a double response reaches an empty buffer).
Extraction reads fixed positions 0 to 3 only, so the decode path has no pointer multiplexer.

The target and the BTB way of a taken prediction are needed only by the instruction that ends on
the flagged halfword, and taken predictions leave the buffer in order, so they are not copied into
every entry: a four-entry target FIFO (``FeTgtEntries``) beside the buffer is pushed when a
segment that ends in a taken prediction is written and popped when the instruction that ends on
its flagged halfword is extracted (two pops in a cycle when both slots are predicted taken). A
request is made only when the FIFO's fill plus the live outstanding segments that end taken is
below four (the new segment may end taken too). The FIFO is emptied with the buffer.

Extraction
~~~~~~~~~~

An instruction starts at position 0 (slot 0) or right after slot 0 (slot 1). It is compressed
when its first halfword has bits ``[1:0] != 2'b11`` (one halfword) and 32-bit otherwise (two
halfwords). Slot 0 is extracted when it is complete in the buffer and the queue has room for one;
slot 1 when slot 0 is, it is complete and the queue has room for two. Room is ``IqEntries`` minus
the registered queue fill, so extraction does not depend on ``de_take_i``.

The fields of an extracted instruction: ``pc`` from its first halfword; ``insn`` the halfword(s)
(compressed in [15:0], upper half zero); ``bp.btb_hit = pred_end``, ``bp.pred_taken``,
``bp.ghist`` and ``bp.ras_ptr`` from its *last* halfword (the halfword whose segment made its
prediction); ``bp.pred_target`` from the target FIFO (meaningful when ``pred_taken``).

Nothing is extracted, and the buffer is emptied, while a redirect or a repair is asserted.

Consistency check and repair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Predictions come from tags and offsets, not from the instruction bits, so a BTB entry can be
stale or alias. Two cases would give decode a wrong instruction or a prediction that cannot be
true; both are caught at extraction:

* a 32-bit instruction whose *first* halfword carries a taken prediction: its second halfword in
  the buffer is the predicted target, not pc + 2;
* an instruction predicted taken that is not a control transfer (predecode of the opcode: BRANCH,
  JAL, JALR; C.J, C.JAL, C.BEQZ, C.BNEZ, C.JR, C.JALR).

Such an instruction is not extracted (the older ones of the cycle are). In the next cycle the
repair is asserted: fetch restarts at the instruction's pc with the global history and the
return-stack pointer of its checkpoint, the realignment buffer, F2 and all outstanding responses
are dropped (the queue is kept: everything in it is older), the BTB entry that made the prediction
is invalidated at the end of that cycle, and the lookup of the restarted block is done without
prediction (also when it is retried), so a stale entry cannot repeat the repair. A redirect in the
same cycle wins over the repair (the instruction was on a wrong path); the entry is invalidated
anyway.

Other wrong predictions (wrong target, wrong direction, wrong type) leave the instruction bits
intact and are resolved in EX. A not-taken prediction on a halfword that turns out not to be
the last halfword of a conditional branch only shifts a zero into the history.

Instruction queue and bypass
----------------------------

Six entries (``Cfg.IqEntries``) of ``ib_finstr_t`` in a circular buffer with head and tail
pointers. Decode sees the first two of the queue followed by the instructions extracted in this
cycle:

=========  ======================  ==========================
queue      ``fe_instr_o[0]``       ``fe_instr_o[1]``
=========  ======================  ==========================
empty      extracted 0 (bypass)    extracted 1
1 entry    queue 0                 extracted 0
2 or more  queue 0                 queue 1
=========  ======================  ==========================

``fe_valid_o`` is a thermometer of how many of these are valid. ``de_take_i`` (a thermometer,
subset of ``fe_valid_o``) removes the first one or two. Extracted instructions are always written
at the tail and ``de_take_i`` only advances the head (an instruction taken in the cycle it is
extracted is written and passed over), so the late take signal from issue steers no data
multiplexer. ``fill' = fill + extracted - taken`` never exceeds ``IqEntries`` because extraction
is limited by the room of the registered fill. While any redirect input is asserted
``fe_valid_o`` is zero and the queue is emptied (both pointers return to entry 0).

Branch prediction
-----------------

BTB
~~~

``Cfg.BtbEntries`` entries in ``Cfg.BtbWays`` ways (ftl 64 in 32 sets of 2; channel 8 in 4 sets
of 2). Each entry: valid, tag, halfword offset, type (``ib_cf_type_e``: branch, jump, call,
return) and target (bits 31:1). An entry belongs to the block that holds the control transfer's
*last* halfword, and its offset is that halfword's offset. A 32-bit branch at offset 3 of block A
is therefore found in the lookup of block A + 8 at offset 0: the lookup of block A does not
predict it, fetch continues sequentially into the next block, which holds the rest of the
instruction, and that block's lookup redirects after halfword 0. The address after the control
transfer is the last halfword + 2 for both lengths, which is the return address pushed for a
call. Set index: block address bits ``[3 + log2(sets) - 1 : 3]``; tag: the bits above.

Replacement: a hit on the training lookup (tag and offset) is written in place; otherwise the
lowest invalid way, otherwise a round-robin way pointer of the set (advanced on each such
install). Valid bits, the way pointers and the predictor's control state are reset; tags, offsets,
types and targets are not: they are written together with the valid bit by an install and are
read only under it (see `State from reset`_).

gshare
~~~~~~

``Cfg.GshareEntries`` 2-bit saturating counters (ftl 1024, channel 64), index width
``n = log2(GshareEntries)``, global history of ``n`` bits. The index of a conditional branch is
``last_halfword_address[n:1] xor ghist``, where ``ghist`` is the history before its prediction.
The table is organized in rows of four counters: the lookup reads the row
``block[n:3] xor ghist[n-1:2]`` and the counter of offset ``o`` is column ``o xor ghist[1:0]`` of
that row, which is the same index. Taken when the counter's upper bit is set. Counters reset to
weakly not taken (01). The instruction carries ``ghist`` (upper bits of the 10-bit field zero in
channel).

Return stack
~~~~~~~~~~~~

``Cfg.RasEntries`` entries (ftl 4, channel 2) and a pointer of ``log2(RasEntries)`` bits (the
next free entry; the top is pointer - 1). A push writes at the pointer and increments it; a pop
decrements it. Overflow wraps over the oldest entry, underflow wraps too (the prediction is then
wrong and repaired in EX). The pointer and the entries are reset, the entries to the ITCM base:
a return predicted from an entry that no call has written (a return with the stack empty after
reset) fetches from the ITCM base, a TCM read and never a bus access, and is repaired in EX like
any wrong return target.

State from reset
~~~~~~~~~~~~~~~~

No prediction and no fetch request comes from state that has not been written since reset (the
lockstep chapter's reset rule: no output of ``ib_top_ls`` depends on a flop that is not reset).
Reset: the gshare counters (weakly not taken), the global history, the BTB valid bits and way
pointers, the return-stack pointer, entries and pending operation, the training-stage valid, the
started flag (``f1_pc`` is used only after the boot address or a redirect has written it), the
outstanding, reserved and taken counts, the request FIFO's pointers and count, the realignment
buffer's fill, the target FIFO's count, the queue's fill, the repair flag and the double-request
flag. Not reset, and read only after a write under one of those: the BTB entries (under their
valid bit), the training stage's fields (under its valid), ``f1_pc`` (under the started flag),
the request FIFO entries, the buffer's halfwords, the target FIFO and the queue entries (under
their counts: an instruction boundary or a consistency check looks only at halfwords inside the
fill), the repair's fields (under the repair flag), the pending push address (under the pending
push) and the decode checkpoint (written by every take, used by a decode redirect, which follows
a take). The I-cache's tags are written by its initialization walk before it grants a request,
and its fill buffers and prefetch candidate are used under their reset valid and state bits
(:doc:`icache`).

Prediction lookup
~~~~~~~~~~~~~~~~~

In F1, for the block of ``cur_pc`` with start halfword ``s``:

1. BTB: read the set, compare valid and tag of each way; hits at offsets ``>= s`` count. Lookups
   after a repair count no hit.
2. The first hit (lowest offset; the lowest way on equal offsets) is the predicted control
   transfer. Its direction: taken for jump, call and return; the gshare counter for a branch.
   Its target: the return-stack top for a return, the BTB target otherwise.
3. Taken: the segment ends at the hit's offset, the next PC is the target; a call pushes the
   address after its last halfword; a return pops.
4. Not taken (branch): when another hit lies after it in the block, the segment ends at the
   hit's offset and the next PC is the following halfword in the same block, so each segment
   holds at most one prediction and every gshare index uses the history at its segment's start;
   otherwise the segment runs to offset 3 and the next PC is the next block.
5. No hit: the segment runs to offset 3, the next PC is the next block.
6. Double lookup (first request after a restart): the same steps for the next block from its
   offset 0, with the same history and return-stack state; used when step 5 applies to the
   target's block and both blocks are granted (`Double-width fetch after a restart`_).

The speculative global history shifts in the predicted direction of each predicted conditional
branch, and the speculative return-stack pointer moves, when the request is granted. The return
stack registers the push or pop of the grant as its pending operation and applies it in the
next cycle (pointer, and the entry of a push), forwarding it to that cycle's lookup (the pending
push's address is the top; after a pending pop the entry two below the pointer is), so the
grant and the BTB result of the lookup reach only the pending register, not the entry write
enables. A restore drops the pending operation: it belongs to a block younger than the
restoring instruction. The segment
descriptor (block, start, last halfword, hit, offset, direction, target, way, history and
pointer at the segment start) goes with the request through the request FIFO to F2.

Per-instruction checkpoint
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every extracted instruction carries in ``bp``: ``pred_taken``, ``pred_target``, ``btb_hit`` (the
hit ended on its last halfword), ``ghist`` (history before its own prediction: the segment's start
history, shifted by the not-taken prediction for halfwords after a not-taken hit) and
``ras_ptr`` (pointer before the segment's push or pop). These are the values the lookup used, so
training recomputes the same gshare index from ``pc`` and ``bp.ghist``.

Restore of history and return stack
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the cycle of the event, before the lookup of that cycle (the lookup of the redirect target uses
the restored state):

=======================  ==================================================================
event                    restored state
=======================  ==================================================================
EX mispredict            ``ghist = bp.ghist`` shifted with the actual direction for a
(``bp_update_valid_i``   conditional branch, ``bp.ghist`` otherwise; RAS pointer
and ``mispredict``)      ``bp.ras_ptr`` and top entry ``bp.ras_top``, then a call pushes
                         pc + 2/4 and a return pops
DE redirect              ``ghist``, RAS pointer and top of the last instruction decode took (the
                         JAL: decode does not take the instruction after it); a call pushes
                         ``ret_addr``. Decode passes the JAL on marked predicted taken, so
                         EX trains the BTB with it without a second redirect
repair                   ``ghist``, RAS pointer and top of the flagged halfword
commit redirect          ``ghist``, RAS pointer and top of the instruction at which execution
                         restarts (``commit_ckpt_i``, registered with the redirect by
                         ``ib_commit``): the trapping instruction, or for an interrupt the
                         oldest instruction in WB (the state before it); for a return or a
                         refetch after a CSR write or FENCE.I, the state after that
                         instruction (it is no control transfer, so its own checkpoint). With
                         WB empty (an interrupt between instructions) no checkpoint comes and
                         the speculative state stays
=======================  ==================================================================

Priority when several come together: commit, then EX, then DE, then repair. An EX or DE restore
in the cycle of a commit redirect belongs to an instruction younger than the commit point
(flushed), so it is ignored. A value pushed in the same cycle
is forwarded to the return-stack top of that cycle's lookup. Every prediction checkpoints the
return-stack top entry with the pointer (``ras_top`` in the segment, in each halfword of the
realignment buffer and in ``ib_bp_info_t``, as the history is), and a restore writes it back
to the entry below the restored pointer (forwarded to that cycle's lookup), so a wrong-path
return followed by a wrong-path call, which overwrites the top entry, leaves no trace; a
speculative push in the restore cycle is written after it (in the next cycle, as the pending
operation) and wins; the pending operation of the cycle before a restore is dropped, so a
wrong-path push or pop of the block granted in that cycle leaves no trace either. Entries further below the
top that a longer wrong path overwrote are not restored.

Training
~~~~~~~~

``bp_update_i`` (registered in EX, at most one per cycle) is registered once more in the
training stage and written one cycle after it arrives:

* conditional branch: the counter at ``last_halfword_address[n:1] xor bp.ghist`` counts up when
  taken, down when not taken (saturating);
* taken control transfer: the BTB entry of its last halfword is written (in place on a hit, else
  installed) with the actual target and type; also when it was predicted correctly, so a wrong
  type is corrected;
* not-taken branch that hits a BTB entry of another type: that entry is invalidated.

A training write and a lookup of the same entry in one cycle: the lookup sees the old value.

Costs in cycles
---------------

================================  ========================================================
event                             cost
================================  ========================================================
predicted-taken control transfer  no fetch bubble: the target block is requested in the
                                  cycle after the block holding the branch. A target in the
                                  middle of a block gives a shorter segment.
mispredict (EX redirect at t)     target requested at t (F1), in decode at t+2, in EX at t+4;
                                  with the double-width fetch decode gets the halfwords of
                                  the target's block and of the next one in t+2, the lookup
                                  of t+1 is the block after them, requested in t+1 for a
                                  target at halfword 2 or 3 and in t+2 for one at halfword 0
                                  or 1 (room check), and one block follows per cycle; without
                                  it (a hit in
                                  the target's block after the target, the other ITCM bank
                                  requested, code in the I-cache) decode gets
                                  only the instructions complete in the target's segment in
                                  t+2, the next block follows in t+3.
                                  Architecture's measure (branch to successor retirement,
                                  less one): worst 4 and mean 4.000 from the ITCM, 3.992 per
                                  mispredict by run difference, ``make
                                  test-top-ftl-branch_perf`` (channel: worst 4, mean 4.000
                                  over 507 mispredicts, ``make
                                  test-top-channel-branch_perf``); from the I-cache 3.992,
                                  ``make test-top-ftl-axi-branch_perf``.
decode redirect (at t)            target requested at t, in decode at t+2
repair (detected at t)            restart requested at t+1, in decode at t+3
fetch port not granted            one cycle per retry
================================  ========================================================

Critical path: F1 ``cur_pc`` select -> BTB set read (flops) -> tag compare -> first-hit
selection -> target or return-stack top -> next-PC multiplexer -> ``f1_pc``, in parallel with
the history restore -> gshare row read -> column select -> direction. The double lookup runs
the same path for the next block in parallel (its block address is ``cur_pc``'s block + 1, an
increment beside the set read) and adds one 2:1 multiplexer at the end, selected by the first
block's hit flag and the double grant. ``imem_dbl_o`` and the request valid use no lookup
output; the double grant of the ITCM comes from its arbitration inputs and core A's grant. Both
arrays are flops
(ftl: BTB 64 x 60 bits, gshare 2,048 bits; both below the 4,096-bit macro threshold of the RAM
wrappers), read without a clock edge so that a taken prediction costs no bubble. The fetch
request valid depends on registered state only (the room check is registered), not on the
lookup, the extraction or the decode take.

Assertions
----------

At the end of the modules (``ifndef SYNTHESIS``): ``fe_valid_o`` is a thermometer; ``de_take_i``
is a thermometer and a subset of ``fe_valid_o``; nothing valid while a redirect is asserted; queue
fill at most ``IqEntries`` and its tail equal to head plus fill; realignment buffer fill at most 8,
an overflowing response only in a cycle that detects a repair, and ``R + reserved <= 10``
outside repair cycles; target FIFO within its four
entries, never popped empty, and its fill plus the outstanding taken segments at most four;
``outstanding <= 2``, no response without an outstanding request, the request FIFO holding
the outstanding requests and at most one second segment; a double push only into an empty
FIFO and both segments of a double response written; no request without room or beyond two
outstanding; extraction a thermometer within the queue room; the BTB lookup select one-hot on a
hit, no duplicate BTB entry on training; one return-stack operation per cycle; a mispredict
resolution comes with a redirect; request and decode valid never unknown.

What was run
------------

Lint (Verilator ``-Wall``, slang) and the Yosys latch and loop check of ``ib_fetch`` for both
configurations. During design a unit testbench outside the repository ran random RV32IC programs
against an independent walk of the program, with random fetch-port grant and latency, error
injection, EX, decode and commit redirects, wrong-path decode redirects, reset under traffic and
the assertions on, and checked that each delivered instruction follows its predecessor's
prediction; it also measured the redirect-to-decode latency (two cycles, three for a 32-bit
target in the last halfword of a block) and, with a TCM-like port and decode taking two per
cycle, about two instructions per cycle on straight-line code with mixed instruction lengths and
through a loop closed by a predicted-taken branch. The committed tests of fetch and prediction
are the top-level tests; the timing of the F1 path has not been signed off.

The double-width fetch was run only at the top level (it was not in that unit testbench):
``make test-top-ftl`` and ``make test-top-channel``, among them ``branch_perf``, the program
``fetch_dbl`` (restarts to each halfword of a block, with a store and a load to the two ITCM
banks just before each, and targets in the last block of an I-cache line; from the ITCM and, as
``axi-prog:fetch_dbl``, from AXI memory) and the random programs, all with the reference model
checking every retired instruction and the assertions on, and the TCM unit bench
(``make test-tcm``, which ties the double-read port off). Synthesis timing of the second BTB
and gshare read, of the final multiplexer and of the ITCM's second-bank read was not run.
