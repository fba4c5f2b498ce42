D-cache and AXI4 data master
============================

``ib_dside`` is the data side of Ibadan-CPU: the D-side L1 ``ib_dcache_l1`` (the data cache
``ib_dcache`` with its lookup stages, engine and arrays, its MSHRs, write-back buffer and uncached
and device data paths) whose memory side is the coherent L1 interface of :doc:`coherence`, and
the bridge of that interface to the AXI4 data master (``ib_dcoh_axi_bridge`` around
``ib_axi_dmaster``). It sits behind three ports of the load-store unit
(the cacheable read port ``dc_*``, the store-buffer drain ``drain_*`` for addresses in AXI
memory and the sequenced port ``dcs_*`` for AMO, SC, cache-block operations and the FENCE.I
clean), behind the AXI device port of ``ib_dev_bridge`` (``axidev_*``) and behind the cache
control of the CSRs (``cache_ctl``/``cache_sts``). Cycle numbers count core clock cycles; "cycle
t" is the cycle in which a request is granted.

Files (``rtl/dcache.f``):

==========================  =======================================================================
file                        content
==========================  =======================================================================
``ib_dcache_pkg.sv``        geometry functions, request kinds, sequenced operations, AXI IDs,
                            AxCACHE encodings
``ib_dcache_arrays.sv``     tag RAMs (tag + parity), data RAMs (SECDED words), valid, dirty and
                            pseudo-LRU flops
``ib_dcache_mshr.sv``       one miss status holding register with its fill buffer and store
                            overlay (instanced ``Cfg.DcacheMshrs`` times)
``ib_dcache_wbb.sv``        one line of the write-back buffer (instanced
                            ``dc_wb_lines(Cfg)`` times)
``ib_dcache_uc.sv``         uncached and device path (one single transfer at a time), the posted
                            store's owed B
``ib_dcache_lookup.sv``     stage L1: tag compare and parity, decode, way select, victim, the
                            effects of the lookup's action (combinational)
``ib_dcache_lk_act.sv``     stage L1: the action of the lookup (read, store, sequenced
                            operation, snoop, walk step)
``ib_dcache_l0.sv``         stage L0: request arbitration, the replays of the pending read and
                            of the waiting store, the array reads, the L1 registers
``ib_dcache_cacheable.sv``  stage L1: the lookup's cacheability (cache enable, memory attribute
                            regions, an AMO or SC whose refill or upgrade failed, the stores
                            drained while the cache was disabled)
``ib_dcache_ctrl.sv``       the lookup pipeline: ``ib_dcache_l0``, ``ib_dcache_lookup``, the
                            pending read, the held requests, L1's cacheability
``ib_dcache_held.sv``       the sequenced port's answer and hold, the waiting stores (and the
                            drop of one whose line's upgrade failed), the AMO word and the
                            scrub word
``ib_dcache_eng.sv``        maintenance engine: fill writes, victim copies, scrub and AMO
                            writes, whole-cache walk state
``ib_dcache_inject.sv``     error injection into the data and tag RAM writes
``ib_dcache.sv``            the cache: lookup stages, engine, injection and arrays, walk
                            completion, FENCE flag, D-cache error-event ports
``ib_dcache_memport.sv``    the coherent memory side: requests of the MSHRs, write-back lines
                            and uncached path on the request channel, request data, response
                            routing by ID, completion acknowledges, memory-side error events
``ib_dcache_l1.sv``         the D-side L1 with the coherent ports (port list in
                            :doc:`coherence`): ``ib_dcache``, the MSHRs, the write-back buffer,
                            the non-cacheable side, ``ib_dcache_memport``, ``ib_dcache_snoop``
``ib_dcache_wbuf.sv``       the write-back buffer: write-back lines, evict line, snoop line,
                            their load steering and the copy select
``ib_dcache_ncpath.sv``     the non-cacheable side: the sequenced port's routing of exclusive SC
                            and AMO, the LR flags of the reads in flight, the uncached path
``ib_axi_dmaster.sv``       AXI4 data master: AR/R, AW/W/B, ID routing, per-ID timeout
``ib_dcoh_axi_bridge.sv``   the coherent interface to ``ib_axi_dmaster`` for a single core:
                            requests parked per ID, every refill granted Exclusive, CleanUnique
                            and Evict completed at once, R, B, expiries and completions merged
                            on the response channel, no snoop
``ib_dcache_snoop.sv``      the snoop port: one snoop at a time, its lookup, the answer (one
                            beat, or the line's beats from a buffer line)
``ib_dcache_lk_tag.sv``     stage L1: tag compare with parity, SECDED decode, way select
``ib_dcache_lk_victim.sv``  stage L1's view beyond the arrays: the MSHR and buffer line
                            holding the line, reserved ways, victim, whether to allocate
``ib_dcache_lk_state.sv``   stage L1: state update port A, the evict pulse, the lookup's error
                            event
``ib_dcache_ldq.sv``        the pending read (and one behind it) and the read answer
``ib_dside.sv``             the data side as ``ib_cpu`` instances it (``u_dside``):
                            ``ib_dcache_l1`` and ``ib_dcoh_axi_bridge``
==========================  =======================================================================

Geometry and RAM organization
-----------------------------

==========================  ====================  ====================
field                       ftl                   channel
==========================  ====================  ====================
size, ways                  32 KiB, 4             4 KiB, 2
line                        32 bytes (8 words)    32 bytes (8 words)
sets (index bits)           256 (8)               64 (6)
tag bits (+ parity)         19 (+1)               21 (+1)
data row                    64 bits (2 words)     64 bits (2 words)
AXI beats per line          4 x 64 bits           8 x 32 bits
MSHRs                       2                     1
write-back buffer lines     2                     1
==========================  ====================  ====================

The write-back buffer has two lines where there are two MSHRs and one with one MSHR
(``ib_dcache_pkg::dc_wb_lines``): with one MSHR an eight-beat refill outlasts a write-back, so a
second line shortens no miss (reasoned from the figures under Performance events).

Address fields: offset ``addr[4:0]``, row ``addr[4:3]`` (64-bit row of the line), half
``addr[2]`` (32-bit word of the row), index ``addr[4+IndexW:5]``, tag ``addr[31:5+IndexW]``.

Arrays, all through the RAM wrappers (``ib_ram_sp``, one port, read data the cycle after the
request):

* Tag RAM, one per way: ``Sets`` x ``(TagW + 1)``, bit ``TagW`` is the even parity over the tag.
  Instance ``u_arrays.g_way[w].u_tag``.
* Data RAM, one per way and 32-bit half of the row: ``Sets * 4`` x 39 (SECDED (39,32) code word
  ``{check[6:0], data[31:0]}`` as made by ``ib_secded_enc``). Word ``(set * 4 + row)`` of instance
  ``u_arrays.g_way[w].g_half[h].u_data`` holds the 32-bit word at line offset ``row * 8 + h * 4``.
  One RAM per 39-bit word: the macros have no write mask, so a word write touches only its RAM.
* Valid, dirty (per line) and pseudo-LRU state (``Ways - 1`` tree bits per set) are flops: they
  are cleared at reset (no tag initialization walk), read in L1 with the registered index, and
  feed the "any dirty line" flag that lets FENCE.I skip the clean and the per-set summaries
  (a way dirty, a way valid) that the walk's search reads.

The wrappers choose the macros (``ib_tech_pkg``; counts from ``make elab``): in ftl a tag RAM is
256 x 20 (one ``fakeram7_256x32``) and a data RAM 1024 x 39 (four ``fakeram_256x64`` rows); in
channel a tag RAM is 64 x 22 (flops) and a data RAM 256 x 39 (one ``fakeram_256x64``).
Hierarchical paths for error injection by a testbench (prefix
``ib_top.u_complex.u_cpu.u_dside.u_l1.u_dcache.``), following the wrapper's naming
(``g_flop.mem[addr]`` when flops, ``g_macro.g_row[r].g_col[c].g_m.u_macro.mem[addr %
MacroDepth]`` when a macro):

* data word: ``u_arrays.g_way[w].g_half[h].u_data`` at word ``set * 4 + row``; flip bits
  ``[31:0]`` (data) or ``[38:32]`` (check);
* tag entry: ``u_arrays.g_way[w].u_tag`` at word ``set``; any bit flip gives a parity error.

Ports with the load-store unit
------------------------------

Cacheable read port ``dc_valid_i/dc_req_i/dc_gnt_o``, ``dc_rsp_valid_o/dc_rsp_o``
(``ib_tcm_req_t`` / ``ib_mem_rsp_t``): loads and LR to AXI memory. Valid/gnt in one cycle;
every granted read is answered exactly once, in order, one or more cycles after the grant (the
LSU drops answers of reads it abandoned; it may have two reads outstanding, for instance when a
load forwarded from the store buffer left ME before its cache answer). The response's ``rdata``
holds the addressed 32-bit
word in both halves; ``corr``/``uncorr`` flag both halves alike; ``err`` is a bus error or
timeout of the critical refill beat or of the uncached read. ``dc_gnt_o`` comes from registered
state only: it is low while a read waits behind a pending one (in L1 or in the second register),
while the maintenance engine owns the arrays, while stage L1 writes a data RAM (store, AMO, SC)
and while a store waits for replay. A read may be granted while another is pending (miss, wait
or uncached): if the pending read is answered in the grant cycle (the load behind a miss enters
ME with the miss's answer and requests in EX in that cycle), the new read is looked up normally
in the next cycle; otherwise it is not answered from its lookup but waits in a second register
and is looked up again after the first one's answer, so answers stay in order.

The read port has two early terms beside ``dc_valid_i`` (the LSU's ``dc_spec_o`` and
``dc_row_addr_o``, cache ports ``rd_spec_i`` and ``rd_row_addr_i``). ``dc_valid_i`` of an EX read
is high only in the cycle EX advances, which comes late from the stall network. ``rd_spec_i``
is the same request without the EX advance (implied by ``dc_valid_i``) and ``rd_row_addr_i`` its
set index and 64-bit row (address bits up to the set index, from the LSU's narrow add of the low
address bits, ahead of the full address in ``dc_req_i``). The arrays read the request's set on
``rd_spec_i`` and the grant; the lookup takes it only with ``dc_valid_i`` (*Pipeline*, L0).

PMP: the LSU checks a read in ME (registered match vector), after its request in EX. While the
read in ME is PMP-denied, ``rd_deny_i`` is high and any read in L1 is answered with ``err`` at
once: no refill and no uncached read (a read of an older uop that left ME, whose answer the LSU
drops, may be denied as well). The PMP result arrives late in the cycle (the permission of the
registered match vector), so the lookup itself does not depend on it: a hit updates the
pseudo-LRU, and its ECC result takes its actions (event, scrub, invalidation of a clean line
with a double error) whether or not the read is denied; only the answer (``err`` instead of the
data) and the miss actions use ``rd_deny_i``. A parity error found on the set in that lookup is
still handled. AMOs, SCs and cache-block operations that PMP denies never
reach the sequenced port, and denied stores never enter the store buffer.

Live reads: the LSU reads ahead (a load requests in EX, before a mispredict of its pair's slot 0
or a trap of an older instruction is known), so a read may belong to a uop that never commits.
``rd_live_i`` (``dc_live_o`` of the LSU, registered terms) is high while the read the cache
answers next (the read in L1 when none is pending, else the pending read) belongs to the uop in
ME, that uop is valid and not flushed in this cycle, and no dropped answer is ahead of it.
``rd_oldest_i`` is ``rd_live_i`` and that uop is the oldest in the pipeline (WB empty, no
interrupt requested), as for a device access. A read in L1 that is the next answer while
``rd_live_i`` is low is answered with ``err`` at once (the LSU drops that answer): no refill,
no uncached read, no replacement-state change, no ECC or parity action and no error event. So
every error action of a read (the error event, the invalidation of a clean line after a
double-bit error, the scrub write of a corrected word, a parity invalidation) is taken only for
a read whose uop is live in ME; a wrong-path or flushed read leaves the arrays as they were. A
refill that a live read started completes even if its uop is flushed later (the critical word's
answer is then dropped by the LSU), and a bus error on that refill is still reported by the data
master. A waiting read whose uop is no longer live is looked up again and answered at once.

``core_idle_o`` is
low while the cache holds a read, a sequenced operation (or its hold) or a drained store of the
core, or a walk runs: ``ib_top`` then keeps the core clock running in WFI, so that answers and eviction
pulses reach the LSU.

Drain port ``drain_valid_i/drain_req_i/drain_gnt_o``: committed stores (64-bit word address,
byte enables, data) to AXI memory. Granted when no read request (its speculative valid) and no
internal operation use L0 this cycle, no store waits for replay and, for a partial store, L1
does not write a data RAM.
A granted store is the cache's responsibility: it is written in L1 (hit), merged into the
overlay of the MSHR that fills its line, allocates an MSHR (write-allocate), or waits in the
store replay register.

Sequenced port ``dcs_valid_i/dcs_req_i/dcs_gnt_o``, ``dcs_done_o/dcs_rsp_o``
(``ib_dcache_pkg::dcs_req_t``: operation, address, AMO operation, operand; ``dcs_rsp_t``: old
word, error, SC failure, ``again``): the LSU issues these only for the oldest instruction with
its store buffer empty (an AMO or SC also only once every store it drained is performed,
``wr_idle_o`` high), one at a time; it holds payload and valid until the grant, except that
it withdraws the request while an interrupt is requested (and in a flush cycle). A granted
operation is looked up and answered from its lookup, performed or not:

=================  ===========================================================================
operation          action in the cache, answered by ``dcs_done_o`` (one cycle)
=================  ===========================================================================
``DCS_AMO``        hit: in L1 the old word is decoded, the new word computed (``ib_amo_alu``)
                   and written by the engine in the next cycle, the line dirty; done. Miss: the
                   refill is allocated (write-allocate, no critical-word answer), answered
                   ``again``; the AMO is performed by its lookup after the refill. The way of
                   its line (the refill's, or a Shared line's for its upgrade) is no victim of
                   another allocation until the sequenced port's next lookup. An AMO whose
                   own refill failed is answered ``err`` by its next lookup (no new refill)
``DCS_SC``         the LSU sends it only while its reservation holds; a hit writes the word
                   (line dirty), a miss fails (``sc_fail``): the reservation's line left the
                   cache
``DCS_CBO_CLEAN``  a dirty hit is copied to the write-back buffer and becomes clean, answered
                   ``again``, and the hold lasts until the buffer is idle (the B response of
                   its line and of any other line the buffer held); a clean hit or a miss is
                   done (``again`` while the buffer still holds the line)
``DCS_CBO_FLUSH``  as clean, and the line is invalidated
``DCS_CBO_INVAL``  the line is invalidated, dirty data dropped; done
``DCS_CLEAN_ALL``  FENCE.I, answered in the cycle after its grant: done when no line is dirty,
                   the write-back buffer is idle and the uncached path holds no transfer (a
                   posted store has its B); else ``again``, and a clean walk starts when a line
                   is dirty (the B responses of its write-backs end it)
=================  ===========================================================================

A ``cbo.clean`` or ``cbo.flush`` waits while the uncached path holds a transfer, so that a posted
uncached store to its block is in memory when it is done; it and the FENCE.I clean answered
``again`` for that reason are held until the uncached path is idle, then asked again. An
operation that finds its line in an MSHR or the write-back buffer, the resources it needs
busy (no free MSHR or buffer line, the evict line busy) or a tag parity error (the way is
invalidated) is also answered ``again``. The answer is registered: the cycle after L1 (an AMO
hit: after its write), so at most four cycles pass from the grant to the answer. After an answer
``again`` the port is held closed (``ib_dcache_held``) until what the operation waits for has
ended (the refill, the write-back buffer's B responses, the walk, or no MSHR or buffer line
holding the line); the work goes on whether the LSU still waits for it or not. The LSU then
requests the operation again, and the new lookup finds the line filled, clean or invalid: it is
performed (or done) then. An AMO, SC or cache-block operation is performed by a lookup and
answered within those four cycles (the LSU holds interrupts only from its grant to its answer);
before that, the instruction may be flushed by an interrupt and execute again after the handler,
finding the refill, write-back or walk its first request started done or still running (a walk
of the FENCE.I clean runs to its end in the background; the FENCE.I of the handler's return is
granted once it has ended, and is done when no line is dirty again).

Forward progress under interrupts. What the handler does before the operation is asked again
is earlier in program order, so the operation executed again must cover it: a FENCE.I must find
no line dirty, the handler's stores included, and a ``cbo.clean`` or ``cbo.flush`` must write
back a line the handler made dirty again. Such an operation completes at the first execution
after which no interrupt is requested until the work that execution starts has ended (and the
instruction has got from ME to its commit, about six cycles), and that work depends on what
the handlers did, not on the cache size:

* FENCE.I: the walk visits only the sets with a dirty line (cache control, below), so the walk
  started by a FENCE.I executed again costs the lines dirty then (those the handlers made dirty
  since the last walk), and the FENCE.I is done once that walk has ended and its buffer lines have
  their B. A set with a dirty line costs about three cycles for the search and two per way; each
  dirty line holds a write-back buffer line from its copy (four cycles) to the cycle after its B.
* ``cbo.clean``/``cbo.flush`` of a line the handler writes again: one write-back.
* AMO on a missing line: its refill, once; the line then stays in the cache across the handler's
  misses (its way is no victim until the AMO's next lookup, above), so a handler that only accesses
  memory cannot make the AMO refill again, and the AMO executed again hits. A handler that flushes
  or invalidates the line itself (a CBO, a whole-cache operation), a walk or an ECC or parity error
  still removes it; the AMO then refills once more.
* AMO on non-cacheable memory: its exclusive read, once (`Exclusive accesses`_): the read's
  answer is kept across the handler's uncached and device accesses of other words, and the AMO
  executed again issues its exclusive write.

The LSU gives the address in EX for reads (the RAM samples it at the end of EX, as for a TCM).
The LSU sends LR, SC and AMOs on AXI memory to the cache whatever ``dc_en`` (an LR is a read
with ``lock`` = 1); on non-cacheable AXI memory they are exclusive accesses (`Exclusive
accesses`_); in U-mode it does not perform a cache-block operation that
``menvcfg`` forbids (commit raises illegal instruction: CBCFE for clean and flush, CBIE 01 or 11
for inval) and performs ``cbo.inval`` as a flush when CBIE is 01. A cache-block operation clears
a reservation on its block, and a whole D-cache operation (``mcachectl``) one in AXI memory.
Reservation: ``evict_valid_o/evict_addr_o`` pulses for every line that leaves the cache
(replacement, CBO flush/inval, walk invalidate or flush, ECC or parity invalidate); the LSU
clears a reservation on its granule (32 bytes, the line). A parity invalidation's address is
built from the flipped tag, so it comes with ``evict_set_o``: the LSU then clears a reservation
in AXI memory whose line lies in the same set.

Cache control: ``cache_ctl_i.dc_en`` (a disabled cache neither allocates nor hits: reads and
drained stores to AXI memory take the uncached path; software cleans the cache before disabling
it; a drained store whose line is still in the cache is also written into the line, so that a
later write-back does not overwrite it, and one whose line an MSHR fills waits for the fill and
then writes the line as well; a store committed while the cache was disabled is written to
memory even when it drains after the enable: the ``mcachectl`` write commits alone, after every
older store, so those stores are requested or held in the last disabled cycle; if one is, drained
stores take the uncached path until a cycle with no drain request and no store in L1 or waiting
for its replay, so that an invalidate-all behind the enable drops none of them (such a store never allocates or merges
into a refill: asserted in ``ib_dcache_ctrl``; ``make test-top-<cfg>-prog-dc_en_drain``),
``dc_op_valid``/``dc_op`` start a whole-cache walk (``COP_DC_CLEAN``, ``COP_DC_INVAL``,
``COP_DC_FLUSH``); ``cache_sts_o.dc_busy`` is high from the request until the walk has ended
and every write-back it made has its B response. A walk request while a walk runs is merged
(the running walk is restarted with the stronger operation: flush beats clean and invalidate).
A walk visits, in set order, only the sets with work: a set with a dirty way for a clean, with a
valid way for an invalidate or flush; in each it steps every way (a step is two cycles, more
while it waits for a write-back buffer line or the evict line). Its next set comes from a
registered search of per-set summaries of the state flops in two stages (per group of sets the
first one with work past the walk's set, then the first group with one), used two cycles
after the walk's set changed, so that the summaries are those of a cycle after the walk's
start: every set with work when the walk starts, or before the walk reaches it, is visited; a
set that gets work behind the walk's set is not (the FENCE.I checks the dirty flops at its
grant). A walk with nothing to do ends three cycles after its start. A clean walk steps no set
whose lines are all clean, so it does not meet a tag parity error of a clean line (a lookup of
the line does).
A walk of the cache control starts once the cache holds no store (no drain request, no store
waiting for its replay, no MSHR overlay), so it covers every store drained before it.

Completion of a whole-cache operation: a dirty line found by a walk step is copied into a line
of the write-back buffer, whose write reaches memory only with its B response, up to tens of
cycles after the walk's last step (a dirty step waits for a free buffer line, so at the walk's
end the buffer holds at most the last dirty lines it found, or victims it held before the walk).
``dc_busy`` therefore stays high after the last step while a buffer line that was busy during
the walk is still busy (one flag per buffer line, set while the walk runs, held while its line
is busy), and falls in the second cycle after the last of those B responses (a line frees the
cycle after its B, the flags are registered); a buffer line that takes a line after the walk's
end is idle for a cycle first, which clears its flag, so it does not extend the operation. Software
that polls ``DC_BUSY`` and then starts a DMA read of a
buffer reads the cleaned data. The FENCE.I clean is done under the same rule. ``make
test-dcache`` checks after every clean and flush walk that the bus memory equals the reference
when ``dc_busy`` falls (its slave writes memory at B) and that no write-back follows in the next
64 cycles; ``make test-top-<cfg>-dc_clean_dma`` checks it from a program (the AXI memory holds
the data and no write burst is unanswered when the program signals after its poll).

Pipeline
--------

The arrays have one port each, so the cache runs one lookup per cycle through two stages:

L0 (cycle t, the LSU's EX for a load)
  Arbitration, fixed priority: maintenance engine (fill write, victim copy, scrub write) >
  snoop > replay of the pending read > replay of the pending store > read port > walk step >
  sequenced port > drain port. The winner's index and row drive the
  tag RAMs (all ways) and the data RAMs (all ways, both halves) at the end of t.

  The read port enters last (``ib_dcache_l0``): the other requesters are arbitrated among
  themselves from registered state and their own ports, as if the read did not take L0; the
  read's grant (registered terms) and its speculative valid ``rd_spec_i`` then choose between
  the read's set (``rd_row_addr_i``) and that winner's in one multiplexer in front of the RAM
  addresses and read enables, and clear the grants of the walk step, the sequenced port and
  the drain. The L1 registers take the read only with its full valid ``dc_valid_i``; the
  lookup's address register takes ``dc_req_i``'s address. So no array address, read enable or
  grant of another requester waits for the EX advance. A speculative read that is not taken
  (EX held) leaves L1 empty: no lookup sees its data (the RAMs' outputs and the state read
  registers are used only in the cycle after their read, by the lookup of that read), and the
  read is made again, with its lookup, in the cycle EX advances; a load held in ME reads again
  from ME, as before. Forward progress: the engine (fills, victim copies, AMO and scrub writes),
  the snoops and the replays are above the read and never wait for it, so a load held in EX
  behind a miss cannot hold the fill that ends the miss. The LSU raises ``rd_spec_i`` without
  ``dc_valid_i`` only while EX is held by a stall from outside the LSU (its ME stalls are
  excluded: ``ib_lsu``), which ends on its own (the divider, the FPU); only then the walk
  step, the sequenced port and the drain wait for a read that is not taken, for that stall's
  length.

L1 (cycle t+1, the LSU's ME for a load)
  Tag parity and compare per way, valid, dirty and pseudo-LRU state of the set, SECDED decode
  of the addressed word of every way (in parallel with the compare), way select. The state flops
  are read in L0 with the tag RAMs (same index) into registers, and the updates written at the
  end of L0 are applied to that copy in L1 by an index compare of registered values (beside the
  RAM access), so L1 sees the flops' current state without a set multiplexer behind its address
  register. Registered index, row, half and kind only: the way select and the LSU's alignment
  into the ME result start from RAM outputs and registers. Results:

  * read hit: ``dc_rsp_valid_o`` in t+1 (a DTCM load's latency; load-use one cycle);
  * read miss: the read becomes the pending read; an MSHR is allocated if possible; a read of a
    line that an MSHR fills is bound to that MSHR (served from its fill buffer);
  * store, AMO or SC hit: the data RAM of the hit way and half is written at the end of t+1
    (full word: encoded store data; partial: decoded old word merged, re-encoded), dirty set;
  * pseudo-LRU updated on every hit.

Timing budget of L1 (425 MHz, 2.353 ns): RAM clock-to-output, 20-bit compare and parity in parallel
with SECDED decode (about 1 ns), 4:1 way select, then the LSU's lane select and sign extension into
the WB register. The read answer's valid in L1 is the hit (compare, parity and the registered valid
bits) and registered terms (kind, deny, live, region); an answer from the fill buffer or the
uncached path comes from registers only. The MSHR allocation decision is registered: L1 computes
"miss, no conflict, MSHR i free" and the MSHR starts its AR in t+2. The grants of L0 use registered
state (plus the read's speculative valid, entering last, as the core requests do in the TCM
arbiter).

Memory-side response path (timing): no AXI input and no response of the coherent interface
reaches the LSU (its ME stall and EX advance) or the D-cache's RAM enables in the cycle it
arrives. The data master registers R, B and its expiries; the bridge's response channel is a
selection among those registers and its own held completions (the completion of a CleanUnique
or Evict is registered at its request); the memory port routes a response by its ID to the
MSHRs' fill registers, the buffer lines' state registers and the uncached path, whose answers to
the cache's read port, the sequenced port and the device port are registers of their own (the
answer registers of ``ib_dcache_uc``). The memory-side error events (to the fault collector) are
formed in the response's cycle. Latencies that follow, in cycles after the AXI handshake of the
response (h) or after the request's grant on the request channel (g); the requirement's limits
on the answers are the timeouts, not these figures:

==========================================  =====================  =========================
event                                       cycle                  earlier (B and answers
                                                                   not registered)
==========================================  =====================  =========================
critical word of a refill answered          h + 2                  h + 2
uncached read (LR) answered                 h + 2                  h + 1
device read answered (``axidev_rsp``)       h + 2                  h + 1
device write answered                       h + 2 (B)              h (B)
SC or AMO write answered (``dcs_done``)     h + 2 (B)              h (B)
uncached store's B: path idle, owed B off   h + 2                  h + 1
write-back line free after its B            h + 2                  h + 1
Evict completion: evict line free           g + 2                  g + 1
expiry answered (uncached path)             e + 2 (e: cell fires)  e + 1
==========================================  =====================  =========================

A completion that meets an R beat on the response channel is held one cycle or more (above).

Miss handling
-------------

Line states: every line is Invalid, Shared, Exclusive or Modified, kept in three flops per line
beside the tag RAMs (valid, unique, dirty; not under the tag parity): Shared is valid alone,
Exclusive valid and unique, Modified all three (a dirty line is always unique, asserted in
``ib_dcache_arrays``). A load hit needs any valid state; a store, SC or AMO hit a unique line
(an Exclusive line becomes Modified with the write, without a transaction).

Allocation in L1 (a read, store, AMO miss with the cache enabled): the lowest free MSHR takes
the line address, the request (ReadShared for a load miss, ReadUnique for a store, AMO or LR
miss), the victim way and, for a store, the store as overlay. The allocation waits (the request
goes to its pending or replay register) when: the line is held by an MSHR (a read, AMO or SC
waits; a store merges into that MSHR's overlay, except into an upgrade without the line's data,
where it waits), the line is in the write-back buffer, no MSHR is free, the victim is dirty while the write-back
buffer is busy, another MSHR is still copying a victim, or the uncached path holds a transfer (a
posted uncached store taken before the cache was enabled may be to the line: the refill must
not read memory before its B response).

Upgrade: a store, SC or AMO that hits a Shared line allocates an MSHR for a CleanUnique of the
line (the hit way, which the MSHR reserves) when one is free and no MSHR or buffer line holds the
line; the store waits in its replay register, the SC or AMO is answered ``again`` with the hold
of a refill. An LR that hits a Shared line is answered from it and starts the upgrade the same
way when it can. A completion (granted Exclusive) makes the line unique in one engine cycle;
data (a to-Invalid snoop took the line while the upgrade waited: the L2 serves it as a
ReadUnique) fill the reserved way as a refill does, and an SC whose upgrade ended so (or with
an error) fails on its next lookup (its reservation's line left). An error answer leaves the
line Shared; an AMO whose upgrade failed faults on its next lookup, and a store waiting for the
upgrade (in its replay register: ``ib_dcache_held`` compares its line with the upgrades in
flight) is dropped by its next lookup: the answer's memory-side event is fatal, and the store
never asks again. The acknowledge follows every answer, an error too. Reads of the line hit the Shared copy meanwhile; a read that misses (the line
was taken) waits for the upgrade's end instead of binding to its fill buffer (a completion
brings no data). A walk step waits while an upgrade reserves its way.

A ReadShared granted Shared whose overlay holds stores (stores merged before the grant was
known) is installed Shared without them, clean, and acknowledged; its MSHR then asks
CleanUnique for the line and keeps the line's beats and the overlay: reads of the line are
answered from that buffer (overlay merged), not from the Shared copy, and later stores merge
into it. The completion makes the engine write the line again from the buffer with the
overlay, unique and dirty (four cycles); a to-Invalid snoop meanwhile drops the Shared copy
and marks the buffer's beats stale, so reads wait for the data answer, which refills them (the
overlay is kept) before the same write. With the AXI bridge no grant is Shared, so every store
to a line being refilled merges into its MSHR.

Victim: the first invalid way of the set that no other MSHR has reserved and that is not the
pinned way of a held AMO (sequenced port), else the first of the pseudo-LRU way and its
neighbours (way xor 1, 2, 3) that is neither. At allocation the
victim is invalidated (an evict pulse if it was valid) and becomes the most recently used way of
its set, so the replacement order follows the order of the misses, not of the fills; a dirty victim's tag is written into the
write-back buffer and the maintenance engine copies its four rows there in the next cycles
(ECC-decoded). The victim way stays reserved until the fill is written.

Refill: AR with the MSHR's ID, WRAP burst of one line (ftl ``len 3, size 3``; channel ``len 7,
size 2``) starting at the critical beat (the requested word's beat). Beats go to the MSHR's
fill buffer, each with an arrived and an error flag (a timeout completes the burst: every beat
still owed is then flagged arrived with an error). A read bound to the MSHR (the read whose
miss allocated it, or a later read of the same line) is answered from the fill buffer, the
overlay's bytes merged, in the cycle after its word's beat has reached the MSHR: for the
critical word two cycles after the R handshake (the master registers R, the MSHR registers the
flags), at once (the cycle after its lookup) when the beat is already there. ``err`` is the
error flag of that beat only: a read whose beat arrived intact gets its data even if another
beat of the burst failed. The rest of the line fills in the background while later reads hit in
L1 (hit-under-miss) or are served from the fill buffer, and a second miss takes the other MSHR
(miss-under-miss, ftl). When the last beat has arrived the engine writes the line in four
cycles (one row of both halves per cycle, overlay bytes merged, SECDED encoded), the tag with
parity in the last one; valid set, unique set unless the first good beat was granted Shared,
dirty set when the overlay is not empty or the grant was Modified.
The hold of an AMO, SC or CBO refused for the line (below) then ends, and its request is granted
again.

Stores to a line being filled merge: a drained store whose line an MSHR holds is written into
that MSHR's overlay (byte enables over the line) and released at once; the fill write merges the
overlay over the beats, so the store is written once, with the line, and never lost (a failed
fill drops the line with its overlay: fatal, as for a store's own refill). A read served from
the fill buffer sees every store merged before its answer; a store drained between a read's
grant and its answer is the LSU's stale-read case (the read is requested again).

Write-back buffer (``dc_wb_lines`` lines: two in ftl, one in channel; one ``ib_dcache_wbb``
each, with its own write ID): a dirty line goes into the lowest idle buffer line, from a victim
copy, a CBO clean/flush copy or a walk copy. The engine copies one line at a time, so no buffer
line is loaded while another is being copied (four cycles); "the buffer is full" (a dirty victim,
CBO or walk step waits) means every line is busy or one is copying. Each buffer line sends AW
(INCR, one line, line-aligned, its write-back ID) and its W beats in order with no gap beyond
the W handshakes, and frees on its own B (the two B responses in either order). While a buffer
line holds a line, a lookup of that line that misses in the tags waits (a victim or a flushed
line: no access refetches stale memory data, no dirty data is lost or written twice). A line
cleaned by ``cbo.clean`` or a clean walk stays valid and clean in the cache and hits; a later
store makes it dirty again, and it is not loaded into the other buffer line while the first
write-back of it waits for B (the two writes would have different IDs and no order): a dirty
victim or walk line whose set and way a busy buffer line was copied from waits (a later line of
that way waits as well, conservatively, until that B), and so does a CBO clean or flush of it
(matched by address).

Hazards and their rules:

* a store drained between a read's grant and answer is handled by the LSU (stale read,
  requested again); a read is not granted while L1 writes a data RAM, so it sees the store;
* a read to a line with an overlay is served with the overlay merged (the overlay is newer than
  memory);
* a store waiting for replay blocks reads and further drains (order of stores kept);
* victim copy before the fill write: the engine serializes them, and the fill write of an MSHR
  waits until its victim copy is done;
* two MSHRs never hold the same line, nor the same way of a set.

Uncached and device paths
-------------------------

``ib_dcache_uc`` performs one single transfer at a time (ID ``UcReadId`` or ``UcWriteId``):

* reads of non-cacheable AXI memory (``dc_en`` 0, or an attribute region: `Memory attribute
  regions`_; the pending read is bound to the uncached path; exclusive for an LR),
  size 4 bytes at the word address, AxCACHE ``0011`` (normal non-cacheable bufferable); issued
  only for the oldest uop (``rd_oldest_i`` in L1), so that no branch can kill the load after its
  bus read and each such load reads memory once (unless an interrupt is taken before it
  commits: it is then executed again and reads again, normal memory having no read side
  effects). A read that is not yet oldest waits and is looked up again once it is (or once it is
  no longer live);
* drained stores to non-cacheable AXI memory: write with the store's byte enables; posted
  (the drain is released at the AW/W handshake), a bus error on B is imprecise (fatal event).
  ``wr_idle_o`` (registered) is low from the cycle after a drain grant until every drained
  store is performed: until the third cycle after the B handshake of an uncached store (the
  uncached path owes the B from its request to the cycle after the B reaches it, which the
  data master registers), and, for a store to the cache, while it is in L1, waits for its
  replay or is held in an MSHR's overlay (a store miss, or a store merged into a load miss's
  refill, until the refill and, for a line granted Shared, its upgrade have written the line
  unique; an MSHR whose line is granted Modified counts too), to the second cycle after the
  MSHR is freed. The LSU completes FENCE and FENCE.I, and starts an AMO or SC (on the
  sequenced port or the DTCM), only while it is high, and an abstract command of the debug unit
  ends only while it is high (:doc:`debug`), so a posted store
  is in memory (its B received) before any later peripheral-port, core-local or device access
  (``make test-top-<cfg>-dc_fence_wr``, ``make test-top-<cfg>-dc_fence_local``), and in the
  cluster a store is visible to the other core before any access after a FENCE RW,RW (``make
  test-cluster-channel-cl_sb_miss``). A FENCE whose last store drained to the D-cache
  (enabled) and hit a unique line completes two cycles after the store buffer empties instead
  of at once;
* AXI device accesses from ``ib_dev_bridge`` (``axidev_valid_i/axidev_req_i/axidev_ready_o``,
  ``axidev_rsp_valid_o/axidev_rsp_o`` for one cycle): AxCACHE ``0000`` (device non-bufferable),
  size from the byte enables, answered after R or B (non-posted; from the path's answer
  register, two cycles after the handshake, `Pipeline`_). The bridge only sends them for
  the oldest instruction with an empty store buffer; the uncached path takes a device access only
  when no uncached write is outstanding, so device accesses are strongly ordered behind earlier
  uncached stores.

Memory attribute regions
------------------------

``ib_dside`` takes the attribute regions of the core-local page ``LPAGE_MEM``
(``pma_i``, ``ib_pma_t`` from ``ib_mem_attr``: per region the enable, the base and the compare
mask, all registers; :doc:`registers`, "Memory attributes and exclusive accesses"). The D-cache
decides cacheability in L1, where it uses ``dc_en`` today: a read, a drained store, an AMO or an
SC whose registered L1 address lies in AXI memory and in an enabled region is non-cacheable and
handled as with the cache disabled:

* a read neither hits nor allocates: it is an uncached read (issued for the oldest live uop,
  above), exclusive for an LR (below);
* a drained store is an uncached posted write (a line of the address still in the cache takes
  the store too, as with the cache disabled);
* an AMO or SC is an exclusive access (below).

Cache-block operations (``cbo.*``), whole-cache walks, victim copies and fill writes are not
affected by the regions: they act on the lines as always, so the clean-and-invalidate step of
the region change (:doc:`registers`) works before or after the region is written. Timing: the
match is a masked compare of the 32-bit L1 address register with each region's registered base
and mask (an XOR, an AND and a 20-input reduction per region, then an OR over the regions) in
parallel with the RAM access and the tag compare; it joins the hit at its last AND, as the
registered ``dc_en`` does. The LSU's EX address path is unchanged.

Exclusive accesses
------------------

Non-cacheable AXI memory is AXI memory while ``dc_en`` is 0, or an address in an enabled
attribute region. LR.W, SC.W and AMOs there are AXI exclusive accesses (AMBA AXI4
specification, "Exclusive accesses") made by the uncached path ``ib_dcache_uc``, all on ID 3
(the exclusive write carries the ID of its exclusive read, as the AXI rules require), single
transfers of 4 bytes (``AxSIZE`` 2, ``AxLEN`` 0, INCR), ``AxCACHE`` ``0011``, ``AxLOCK`` 1:

================  =============================================================================
operation         bus transfers and answer
================  =============================================================================
LR.W              read port with ``lock`` = 1: an uncached read (issued for the oldest live uop
                  while the uncached path is idle) with ``ARLOCK`` = 1. ``RRESP`` ``EXOKAY``:
                  the word is returned; the reservation is set at commit by the LSU as for any
                  LR. ``OKAY`` (the slave has no exclusive monitor): load access fault and an
                  event (below). ``SLVERR``/``DECERR`` or timeout: load access fault
``DCS_SC``        the LSU sends it only while its reservation holds (local rules unchanged):
                  one write with ``AWLOCK`` = 1, the word's four strobes, non-posted (the answer
                  waits for B). ``BRESP`` ``EXOKAY``: success (rd = 0); ``OKAY``: failure (rd =
                  1, the slave wrote nothing), ``EXCL_FAILS`` counts it; ``SLVERR``/``DECERR``
                  or timeout: store/AMO access fault. A line of the address left in the cache is
                  not written
``DCS_AMO``       attempts of exclusive read, AMO ALU (``ib_amo_alu``: old word, operand) and
                  exclusive write of the new word. The grant starts the exclusive read and is
                  answered ``again`` in the next cycle; the uncached path then keeps the read's
                  answer and the new word, idle, until the same request (operation, address,
                  operand, privilege) is granted again, which issues the write. Uncached reads,
                  device accesses and uncached stores to other words run meanwhile; an
                  exclusive access (an LR's read, an SC, another AMO) or an uncached store to
                  the AMO's word drops the kept AMO. ``BRESP`` ``EXOKAY``: done,
                  rd = the old word of that attempt. ``OKAY``: ``EXCL_FAILS`` counts it; a new
                  attempt (a new exclusive read, answered ``again``) while fewer than
                  ``EXCL_RETRY.LIMIT`` + 1 attempts were made, else store/AMO access fault and
                  an event. ``RRESP`` ``OKAY``: an event, then store/AMO access fault (no write)
                  at the request again. ``SLVERR``/``DECERR`` or timeout on R: store/AMO access
                  fault at the request again; on B: store/AMO access fault. A line of the
                  address is not written
================  =============================================================================

Rules kept from the device accesses: the LR's read is issued only for the oldest live uop (the
uncached-read rule), and from its issue the read is made once; AMOs and SCs come through the
sequenced port, so they are the oldest instruction with the store buffer empty. An SC's grant
issues its write, and an AMO's write is issued by its grant after the ``again`` of its read:
from that grant to the answer the operation is not flushable and interrupts wait (the B, within
the timeout of ID 3). Before it, while the exclusive read is outstanding and between a failed
write's B and the next attempt's read, the AMO waits on the port for its grant as any request
answered ``again``: an interrupt is taken, the read is answered into the uncached path (its
answer kept for the AMO executed again after MRET across the handler's uncached reads, device
accesses and uncached stores to other words; dropped by an exclusive access or a store to the
AMO's word, which comes before the AMO in program order, so the AMO must read it; an exclusive
read without its write has no effect at the slave), and the attempts already failed count
against the limit while the AMO is kept. ``ib_dside`` routes an SC or AMO
whose address is non-cacheable (``dc_en`` 0 or a region, decided from the held request) to the
uncached path instead of the cache, and grants it only while the cache holds no store
(``wr_idle_o``: every drained store written, every uncached store's B received); the cache sees
the request as a pending device access and issues no uncached transfer meanwhile. The uncached path
holds one transfer at a time; between an AMO's exclusive read and its exclusive write it runs no
other exclusive access and no write of the AMO's word (either drops the kept AMO, whose write is
then never issued), only normal transfers of other words, which the AXI rules allow between the
pair (AMBA AXI4, Exclusive accesses: the monitor is per ID and address; a write of the word by
another master fails the exclusive write, and the AMO tries again). The LR flag reaches the
uncached path through a queue of the granted reads' ``lock`` bits in ``ib_dside``
(reads are answered in order, and the
uncached path reads only for the read answered next). Each transfer
has the per-ID timeout of ID 3 (R and B cells of the data master).

The AXI pairing rule (the exclusive write with the address, size, length and ID of the exclusive
read, no other exclusive access between) holds for an AMO by construction. For an SC the
uncached path keeps the word of the last LR's exclusive read answered ``EXOKAY``; any other
exclusive access clears it. An SC whose word is not that one (another word of the LR's 32-byte
granule, which the local reservation allows, or an LR answered otherwise) fails at once (rd =
1) without a bus transfer, answered in the cycle after its grant.

Events of the exclusive accesses on the uncached path's port (source ``ESRC_AXI_D``, kind
``EKIND_BUS``, class ``ECLS_UNCORRECTED``, requester ``EREQ_CORE_A``, address of the access):
syndrome ``0x01`` when an AMO has exhausted its attempts, ``0x02`` when an exclusive read was
answered ``OKAY``. ``SLVERR``, ``DECERR`` and timeouts report as for any uncached access
(syndrome 0).

AXI4 data master
----------------

Buffer lines: beside the write-back lines (one or two) the buffer has an evict line and a snoop
line, both ``ib_dcache_wbb``. The evict line sends the Evict of a line that leaves the cache
without a WriteBack (a clean victim, a flushed clean line, an invalidated line); an
allocation with a clean victim, a CBO flush of a clean line, a CBO inval and an invalidating
walk step wait while it is busy (with the AXI bridge, which completes an Evict in the cycle
after its request, for three cycles); a clean line with a double-bit error found while it is
busy (or while a buffer line or an MSHR holds the line) is not invalidated: it stays, and the
next access finds the error again. Only a tag parity invalidation (the address is lost) drops a
line without its Evict. The snoop line takes a dirty line a snoop gives up: the engine copies
it as for a write-back, and the snoop port sends its beats on the snoop-response channel; it is never
written back. Every buffer line counts in the lookup's checks of a line held elsewhere (a miss
to a line in any buffer line waits for it).

Snoops (``ib_dcache_snoop``): a snoop takes stage L0 before every request of the core, but
never while the engine owns L0 or L1 writes a data RAM (a store, AMO or SC in L1), so the
line's state is settled when the snoop reaches L1; it reads the tags only. In L1: a parity
error on the set invalidates that way (the parity event) and the snoop is looked up again; a
dirty line is loaded into the snoop line (looked up again while the snoop line or a copy is
busy) and answered with data; a line in a write-back line is answered from that line; a line
whose Evict is on its way, or no copy, answers was-present clear; a clean line answers
was-present. A to-Invalid invalidates the line in the cache, a to-Shared keeps it Shared
(unique and dirty cleared: the dirty data go to the L2 with the answer) and sends no Evict. A
Shared line whose upgrade waits is dropped by a to-Invalid (the upgrade's MSHR then gets the
line's data) and unchanged by a to-Shared. Each buffer line has an owned flag
(a register, set when the line is loaded): the last data beat of a to-Invalid answered from a
write-back line clears it, and a later snoop of that line is answered with one beat,
was-present clear and no data, as for a line whose Evict is on its way (the other core may
have written it since); the line still sends its WriteBack, which the L2 completes without its
data. A to-Shared keeps the flag: the L2 then records a Shared copy, no other core may write
the line until the WriteBack tells the L2 it left, and a later snoop is answered from the
buffer again. The snoop port reads the flag of the buffer line its lookup named, from
registers, only once the answer starts (no path into the lookup). A to-Invalid that takes the
line from the array raises the evict pulse, so a reservation on the line is cleared; a
to-Shared raises none (the line stays). A snoop waits
for no miss of the core.

The D-side L1 reaches the data master through the coherent L1 interface (:doc:`coherence`):
``ib_dcache_memport`` puts one request per cycle on the request channel (fixed priority: the
uncached read, MSHR 0, MSHR 1, then the write-back lines and the uncached write, a write only
while no earlier write owes data beats; the pick is held until ready), and ``ib_dcoh_axi_bridge``
hands each request to the data master as the requester of its ID, parking it in that
requester's slot while the master's AR or AW register is busy or the ID is quarantined. A
load miss asks ReadShared, a store, AMO or LR miss ReadUnique; the bridge grants both Exclusive
(Modified never), so no line of ``ib_top`` is ever Shared, no CleanUnique is asked, and a store
to an Exclusive line becomes Modified silently, as before. R beats,
B responses and expiries share the one response channel: an R beat goes out in the cycle the
master's R register holds it, a B or an expiry in the cycle the master's B or expiry register
holds it when no R beat competes, else one cycle or more later (held per ID, lowest ID first);
the completion of an Evict (or CleanUnique) is held from its request and sent from the next
cycle on. So a read and a write requested in one cycle reach AR and AW one cycle apart, and a B
meeting an R beat reaches its write-back line or the uncached path a cycle late; the latency of
a lone refill, write-back or uncached access is that of the master alone. A completion
acknowledge follows every refill's end.

=========  ============================================================================
ID         use
=========  ============================================================================
0, 1       MSHR 0, 1 refills (reads; channel only 0)
3          uncached and device reads; exclusive reads and exclusive writes (AW and B on
           ID 3)
4          write-backs of write-back buffer line 0
5          uncached and device writes
6          write-backs of write-back buffer line 1 (ftl; channel has one line)
=========  ============================================================================

Each ID has at most one transaction outstanding, so at most three reads are outstanding (four
allowed) and at most three writes (two write-backs and an uncached write in ftl). AR: fixed
priority uncached > MSHR 0 > MSHR 1, output registered and held until ARREADY. R: always ready,
registered, routed by RID (responses of different IDs in any order). AW: fixed priority
write-back line 0 > line 1 > uncached; the W beats of one write at a time in AW order (the
next AW is taken once the last W beat of the previous one has been loaded), while the B
responses of earlier writes are still owed, so both write-back lines can wait for B at once;
AW and W outputs registered; B registered (as R: a B reaches its requester one cycle after its
handshake) and routed by BID, in any order. AxPROT ``{1'b0, 1'b0, !user}``; AxCACHE
``1111``
(write-back read/write-allocate) for refills and write-backs. AxLOCK 1 for the exclusive
accesses on ID 3 (`Exclusive accesses`_), else 0; AxQOS zero.

Timeout: one ``ib_axi_id_timeout`` cell for R (start at AR, progress every R beat, done at RLAST)
and one for B (start at AW, progress on W beats, done at B), each with a counter per ID (0 to 6),
limit ``timeout_limit_i`` (the fault
collector's ``axi_timeout_limit``). The injection pulse ``timeout_force_i``
(``inject.axi_d_timeout``) is held until the next read or write transaction starts and forces that
one to expire (the read when both start in one cycle). An expiry completes the transaction to its
requester as an error (``rd_exp``/``wr_exp`` into the MSHR, uncached path or write-back buffer) and
raises an ``EKIND_TIMEOUT`` event; the ID is not issued again while quarantined, and the late beats
are dropped. An expiry reaches its requester, and the data master's ``EKIND_TIMEOUT`` event the
fault collector, one cycle after the cell fires (registered like the R beats; a beat or B handshaken
in that cycle has another ID or is dropped by the quarantine). A write expiry completes the write at
once even while W beats are still owed (the slave stopped taking W): the write-back buffer or the
uncached path is freed and reports the error, and since AXI allows no withdrawal of an issued write,
the master sends the remaining beats of that burst itself with WSTRB zero (no byte written) and
WLAST on the last; the next AW waits until those beats have been handed over. The late B of the
quarantined ID is dropped.

Error handling
--------------

D-cache events (``err_valid_o[2:0]/err_o[2:0]``, source ``ESRC_DCACHE``), one port per
detector so that events of one cycle are all reported: port 0 the lookup (a lookup finds a tag
parity error of its set or checks the addressed word of the hit way, one event at most), ports
1 and 2 the two halves of the row the write-back buffer copies in the cycle (its word address,
``{line, row, half, 00}``, requester ``EREQ_SCRUB``). A tag parity event cannot name the line
(the tag is the error): its address holds the set in the index bits (other bits zero) and its
syndrome the way (bits 2:0) and the tag flag (bit ``DcSyndTagBit`` = 3); its eviction pulse
carries ``evict_set_o``, so the LSU clears a reservation on any line of AXI memory in that set.

================================================  =========================================
detected                                           action, event kind and class
================================================  =========================================
single-bit error, read/AMO/partial-store hit       corrected in line; the corrected word is
                                                   written back by a scrub write (skipped
                                                   if the scrub register is busy);
                                                   ``EKIND_ECC_SINGLE``, corrected
double-bit error, read or AMO, clean line          precise load (AMO: store/AMO) access
                                                   fault; line invalidated; ECC double,
                                                   uncorrected
double-bit error, read or AMO, dirty line          precise access fault; line kept, word
                                                   left unchanged; ECC double, fatal
double-bit error in a partial store's old word     store dropped for that word (never
                                                   re-encoded over bad data); ECC double,
                                                   fatal
single-bit error in a copied dirty line            written back corrected; ECC single,
                                                   corrected (per half of the row)
double-bit error in a copied dirty line            written back as read; ECC double, fatal
tag parity error, clean line                       line invalidated, the access misses and
                                                   refetches; parity, corrected
tag parity error, dirty line                       line invalidated (its address is lost:
                                                   the event carries set and way; a
                                                   reservation in that set is cleared);
                                                   parity, fatal
================================================  =========================================

Data master events (``axi_err_valid_o[3:0]/axi_err_o[3:0]``, source ``ESRC_AXI_D``), one
port per requester: MSHR 0, MSHR 1 (unused with one MSHR), the uncached path, the write-back
buffer. The two write-back lines share the last port: the response channel completes one write
per cycle, so at most one line reports an error in a cycle (``ib_dcache_memport``, asserted).
An error's kind is ``EKIND_TIMEOUT`` when the bridge flags its response as a timeout
(``rsp_timeout``), else ``EKIND_BUS``:

================================================  =========================================
SLVERR/DECERR or timeout on                        action, class
================================================  =========================================
critical beat of a read refill, uncached read,     precise access fault (``err`` on the
device access                                      answer); uncorrected
another beat of a refill for a read or AMO         line not allocated (the read was already
                                                   answered; an AMO faults); uncorrected
any beat of a refill holding a committed store     imprecise: store lost, line not
                                                   allocated; fatal
an upgrade (CleanUnique) a drained store waits     imprecise: the store is dropped by its
for, or one holding stores (ReadShared granted     next lookup (or lost with the MSHR's
Shared)                                            overlay), the line stays Shared; fatal
an upgrade of an SC, AMO or LR                     the line stays Shared; the SC fails,
                                                   the AMO faults; uncorrected
write-back B, uncached store B                     imprecise; fatal
================================================  =========================================

Error injection
---------------

``inj_i`` (``ib_inject_t`` from the fault collector's injection registers) and the one-cycle
answers ``inj_done_o`` (``dc_done``) and ``inj_tag_done_o`` (``dc_tag_done``), in
``ib_dcache_inject``:

* ``dc_arm``: the next cycle that writes a D-cache data RAM inverts ``flip_mask`` (39 bits, check
  bits 38:32) over one 39-bit word it writes, the lower half of the row when both halves are
  written. The writes are: a store or SC hit (its word, in L1), an AMO's new word, a scrub write
  of a corrected word and a fill (word 0 of row 0, the first row the engine writes, i.e. the
  line's word at offset 0). ``dc_done`` pulses the cycle after.
* ``dc_tag_arm``: the next tag write (the last cycle of a fill, the only tag writer) stores the
  tag with an inverted parity bit; ``dc_tag_done`` the cycle after. A later lookup of the set finds
  the parity error (invalidate, event; fatal when the line is dirty).

Each arm is used once and flips nothing more until it falls and rises again (the fault collector
clears it on the done pulse). Injected errors are found by the normal checks of later accesses
(SECDED decode on a read, AMO, partial store, copy; tag parity on any lookup of the set).

Performance events
------------------

``perf_miss_o``: one cycle per MSHR allocation (a read, store or AMO miss); the core counts it
as ``dcache_miss`` (mhpmevent bit 2).

Measured (``make test-top-ftl-dc_perf`` and ``make test-top-channel-dc_perf``, written from this
chapter by the tests): a dependent chain of D-cache load hits takes 2.00 cycles per load (one
bubble, as the DTCM); a load miss at a fixed memory latency of 20 cycles 28.0 cycles per load
(ftl) and 37.8 (channel); hits under a miss 1.12 cycles per hit (1.06 alone), in both
configurations. The FTL kernel
with its data in AXI memory and a warm D-cache reaches IPC 1.482 (``make
test-top-ftl-dc_ftl_ipc``; 0.519 in channel, ``make test-top-channel-dc_ftl_ipc``). ``make
synth`` has not been run with the D-cache.

Write-back buffer against miss streams, one miss per line over a cache's worth of lines at a
fixed memory latency of 20 cycles (``make test-top-<cfg>-dc_wb_stream``, cycles per miss; a B
latency of 20 cycles: ``make test-top-<cfg>-dc_wb_stream_b20``). "One line" is the buffer of one
line with one write-back ID (a waiting request looked up again only when the buffer was idle),
measured before the second line was built; "two lines" is the buffer as built (two lines in ftl,
one in channel):

==========================================  ==============  ==============  ==============
stream                                      ftl, B 1        ftl, B 20       channel, B 1/20
==========================================  ==============  ==============  ==============
one line: store misses, clean victims       16.98           16.98           37.77 / 37.77
one line: store misses, dirty victims       16.51           33.99           37.96 / 37.96
one line: load misses, dirty victims        28.08           34.03           38.20 / 38.20
one line: load misses, clean victims        28.08           28.08           37.98 / 37.98
two lines: store misses, clean victims      16.98           16.98           37.77 / 37.77
two lines: store misses, dirty victims      16.50           17.50           37.96 / 38.95
two lines: load misses, dirty victims       28.09           27.10           38.20 / 39.20
two lines: load misses, clean victims       28.08           28.08           37.98 / 37.98
==========================================  ==============  ==============  ==============

With one line and a slow B the ftl store stream was bound by the buffer: a dirty victim's line
is held from its copy to its B (four copy cycles, AW, four W beats, the B latency), about 34
cycles, while two MSHRs take a miss every 17; a load miss waited for the buffer in the same way.
With two lines, each freed by its own B, the dirty store stream runs near the clean one's rate
(17.50 against 16.98 cycles) and the dirty load stream takes 27.10 cycles per load (34.03
with one line, 28.08 with clean victims). The "two lines" rows are of the source whose data
master registers B (`Pipeline`_, memory-side response path): a line is freed one cycle after
its B handshake reaches the master's register, which costs the ftl dirty store stream at B 20
half a cycle per store (17.00 with B not registered) and leaves the other ftl figures as they
were. Channel, with one MSHR and eight-beat refills, keeps one line: with B not registered a B
latency of 20 cost its streams nothing (37.96 and 38.20 at B 1 and at B 20); with B registered
the dirty streams at B 20 take one cycle more per miss (38.95 and 39.20), so the write-back
now ends one cycle after the next refill could start and a second line would save at most
that cycle (reasoned from these figures; channel with two lines was not built). The FTL kernel with its data in AXI memory
(``make test-top-ftl-dc_ftl_ipc``) writes back no line in ftl (0 AXI writes) and stays at IPC
1.482; in channel (``make test-top-channel-dc_ftl_ipc``, 258 write-backs, one buffer line) it
stays at 0.519.

Known limits of this implementation
-----------------------------------

* A waiting request is looked up again only when no MSHR and no write-back buffer line holds
  its line, an MSHR is free, a write-back buffer line can be loaded and the uncached path is
  idle (conservative: a request that needs no victim line still waits for a free buffer line).
  A CBO clean or flush, and the FENCE.I clean, complete when the whole write-back buffer is
  idle, not only the line they wrote.
* After a write timeout the write-back buffer or the uncached path is free, but a new write on
  the expired ID waits until the late B arrives (quarantine); a slave that never answers stops
  the write-backs (the fault collector's NMI reports the timeout).
* The write-back buffer holds two lines in ftl and one in channel; a further dirty eviction
  waits for a free line (the cost in cycles is measured above).
* An uncached read of AXI memory (cache disabled) waits until its load is the oldest; an
  interrupt taken before the load commits makes it read again when it is executed again.
* ``user`` (AxPROT[0]) is taken from the requests; the LSU drives it zero until the effective
  privilege is wired.
