I-cache and AXI4 instruction master
===================================

This chapter specifies the instruction cache (``ib_icache``) behind the fetch port and the AXI4
instruction master (``ib_axi_imaster``) that fills it. Fetch itself is specified in
:doc:`fetch`, the fetch port in :doc:`interfaces`. Cycle numbers count core clock cycles; ``t``
is the cycle in which a fetch request is granted (``imem_valid`` and ``imem_gnt`` both high).

Files: ``rtl/icache/ib_icache_pkg.sv`` (types and derived sizes), ``rtl/icache/ib_icache.sv``
(unit top: request stages, double grant, response), ``rtl/icache/ib_icache_ram.sv`` (RAM side:
port arbitration, tag compare of both copies, allocation and pseudo-LRU, tag-parity injection,
parity recovery and error events), ``rtl/icache/ib_icache_arrays.sv``
(tag and data RAMs, parity), ``rtl/icache/ib_icache_lookup.sv`` (tag compare, way select,
parity check), ``rtl/icache/ib_icache_lfb.sv`` (line fill buffers: miss, prefetch and uncached
transactions), ``rtl/icache/ib_icache_prefetch.sv`` (next-line prefetch candidate),
``rtl/icache/ib_icache_maint.sv`` (tag initialization, invalidate-all, line invalidate),
``rtl/icache/ib_icache_plru.sv`` (pseudo-LRU bits), ``rtl/icache/ib_axi_imaster.sv`` (AR and R
channels, per-ID timeout), ``rtl/icache/ib_icache_l1.sv`` (the I-side L1: ``ib_icache`` with
the coherent request and response channels of :doc:`coherence` as its memory side) and
``rtl/icache/ib_icoh_axi_bridge.sv`` (the bridge of those channels to ``ib_axi_imaster``).
File list ``rtl/icache.f``. The per-ID timeout is the common cell ``ib_axi_id_timeout``
(:doc:`common_cells`). ``ib_cpu`` (in ``ib_complex``) instances them in the instruction-side
subsystem ``rtl/top/ib_iside.sv`` (``u_iside``: ``u_l1``, the ``ib_icache_l1`` with ``u_icache`` inside,
and ``u_bridge``, the ``ib_icoh_axi_bridge`` with ``u_master`` inside, and the ``m_axi_i``
pins).

Coherent memory side
--------------------

The fill buffers' reads leave ``ib_icache_l1`` as requests of the coherent L1 interface: a
demand or prefetch line fill is a ReadOnce (a snapshot no directory tracks: no snoop, no
acknowledge) with ``wrap`` set (WRAP from the critical block, or from the line start for a
prefetch), an uncached fetch (cache disabled, a device or non-cacheable memory attribute
region) a ReadNoSnoop of one transfer, one fetch block at a time. The response channel's data
beats are the fill beats (status SLVERR or DECERR: an erring beat); the per-ID expire and
quarantine vectors beside it carry the memory side's timeouts. The unit's parameters and ports
are listed in :doc:`coherence` (I-side ports). In ``ib_top`` the bridge ``ib_icoh_axi_bridge``
is ``ib_axi_imaster`` (below) unchanged with a register of RRESP beside its R register; it adds
no cycle, so the figures of this chapter are those of the AXI instruction master as before.
The I-cache unit bench (``make test-icache``) instances ``ib_icache`` and ``ib_axi_imaster``
directly; the coherent channels run in every ``ib_top`` simulation.

Configuration
-------------

===========================  ==============  ==============  ======================================
quantity                     ftl             channel         from
===========================  ==============  ==============  ======================================
capacity                     32 KiB          4 KiB           ``Cfg.IcacheBytes``
ways                         4               2               ``Cfg.IcacheWays`` (2 or 4)
line                         32 bytes        32 bytes        ``Cfg.CacheLineBytes`` (must be 32)
sets                         256             64              bytes / (ways x 32)
index bits / tag bits        8 / 19          6 / 21          address ``[12:5]`` / ``[31:13]`` (ftl)
AXI data width (beat)        64              32              ``Cfg.AxiDataWidth``
beats per line               4               8
line fill buffers (= IDs)    4               4               ``Cfg.AxiMaxReads``
===========================  ==============  ==============  ======================================

Address split (ftl): ``[4:3]`` fetch block in the line, ``[12:5]`` set index, ``[31:13]`` tag.
Channel: ``[10:5]`` index, ``[31:11]`` tag. The full tag is kept although only AXI memory is
cached.

Block diagram
-------------

::

   fetch F1: req, gnt ----> request stage L (lookup) <---- pending stage P (one request)
                 |                 |        ^                        ^
                 |     RAM address |        | tags, data (F2)        | granted while L waits
                 v                 v        |                        |
            port arbitration --> ib_icache_arrays (per way: tag RAM, data RAM)
              ^   ^   ^                     |
              |   |   |            ib_icache_lookup: compare, way select, parity
              |   |   |                     |
              |   |   +-- ib_icache_maint: init / invalidate-all walk, line invalidate,
              |   |                         pseudo-LRU bits (flops)
              |   +------ ib_icache_lfb: 4 line fill buffers (ID = buffer index), beat write,
              |                          match of L, allocation (tag read, then write)
              +---------- prefetch probe (tag read of the next line)
                                            |  fill requests / beats / expiries
                                     ib_axi_imaster: AR FIFO (2), R register,
                                     ib_axi_id_timeout  --> m_axi_i_* pins

   response to fetch (F2) = RAM hit (way select) | fill buffer block | error without bus cycle

Fetch port
----------

The I-cache is one target of the fetch port; ``ib_top`` routes each request by address (routing
below). Ports of ``ib_icache`` on the fetch side (``imem_req_t``, ``mem_rsp_t`` type
parameters, defaults ``ib_imem_req_t`` and ``ib_mem_rsp_t``):

==========================  ===  ==================================================================
port                        dir  function
==========================  ===  ==================================================================
``req_valid_i``             in   fetch request of the 64-bit block ``req_i.addr`` (bits [2:0] zero)
``req_i``                   in   ``imem_req_t``: ``addr``, ``user`` (U-mode fetch)
``req_dbl_i``               in   fetch's ``imem_dbl_o``: the following block is asked too
``req_dbl_use_i``           in   fetch's ``imem_dbl_use_o``, with the request: fetch uses the
                                 following block (it pushed its segment), so it is owed
``req_deny_i``              in   PMP result of the request (fetch's F1 check): no 4-byte granule
                                 of the block is executable; registered with the request
``gnt_o``                   out  request taken in this cycle; from registers only (not busy)
``dbl_gnt_o``               out  with ``gnt_o``: the following block is taken too (double grant,
                                 `Double grant`_); from the request's region and registers
``flush_i``                 in   fetch redirect or repair: every request granted before this cycle
                                 and not answered in this cycle is abandoned (no response)
``rsp_valid_o``             out  response of the oldest live request, at least one cycle after its
                                 grant, in grant order, never back-pressured
``rsp_o``                   out  ``mem_rsp_t``: ``rdata`` (the block), ``err`` (bus error, timeout,
                                 PMP denial or a fetch outside AXI memory and AXI device);
                                 ``corr`` and ``uncorr`` always zero (parity errors never reach
                                 fetch)
``rsp_hi_o``                out  with the response of a double grant: the following block
                                 (fetch's ``imem_rsp_hi_i``)
``rsp_hi_valid_o``          out  with ``rsp_valid_o``: ``rsp_hi_o`` carries the following block
                                 of a used double grant (fetch's ``imem_rsp_hi_valid_i``); low
                                 after a used double grant: the following block is the next
                                 response
``nonspec_i``               in   no older instruction in flight (``ib_core``'s
                                 ``fetch_nonspec_o``, `Uncached fetch`_)
``pmp_entry_i``             in   decoded PMP entries (``ib_core``'s ``pmp_entry_o``): the
                                 I-cache's own reads (next-line prefetch, the upper block of a
                                 double grant) are checked with them
``idle_o``                  out  no request outstanding (registered): ``ib_top`` orders ITCM
                                 requests behind the I-cache with it
==========================  ===  ==================================================================

Fetch makes at most two requests outstanding and decides to request from registered state only
(:doc:`fetch`), so at most two requests are in the I-cache: the lookup stage ``L`` and the
pending stage ``P``. ``gnt_o`` is low only while the tags are being initialized or invalidated
(walk), while a line invalidate runs, and in the cycle of a maintenance pulse
(``ic_inval_all``, ``ic_inval_line``); it does not depend on the lookup of the cycle.

Routing in ib_top
~~~~~~~~~~~~~~~~~

* ITCM addresses go to the ITCM, every other address to the I-cache.
* An ITCM request is granted only while the I-cache is idle (``idle_o``) or in a flush cycle,
  so ITCM responses (exactly one cycle after the grant) never overtake an I-cache response.
  Cost: code in AXI memory that branches into the ITCM loses one cycle at the switch.
* An I-cache request may follow an ITCM request at once (its response comes at least one cycle
  after its grant).

The flush
~~~~~~~~~

``flush_i`` is fetch's ``imem_flush_o`` (:doc:`fetch`): asserted in every cycle in which fetch
restarts (commit, EX or DE redirect, repair). In that cycle the I-cache drops ``L`` and ``P``
(a response given in the flush cycle is dropped by fetch), stops every pending action of them
(a miss not yet issued is not issued), and takes the request of the same cycle (the redirect
target) as a new one. A fill already issued is not stopped: it completes and allocates the line
(`Redirect during a fill`_). So a redirect never waits for a wrong-path miss.

Hit timing (F1, F2)
-------------------

========  =================================================================================
cycle     work
========  =================================================================================
t (F1)    request granted; the tag and data RAMs of every way are read at the set of
          ``req_i.addr`` (RAM address from fetch's ``cur_pc``, as for the ITCM)
t+1 (F2)  tag compare of every way, parity check of every tag entry and of the selected block
          of every way, way select, block select (``addr[4:3]``); with a clean hit
          ``rsp_valid_o`` and the block go to fetch in this cycle; the pseudo-LRU bits of the
          set are updated
========  =================================================================================

A request granted while ``L`` holds a request that does not answer in that cycle goes to
``P``; its RAM read of cycle t is not used. When ``L`` answers, ``P`` moves to ``L`` and is
looked up from the fill buffers at once (a block in a fill buffer needs no RAM read) or, when no
fill buffer holds its line, re-reads the RAMs in the next free cycle (replay: one cycle later).

Double grant
~~~~~~~~~~~~

The first request after a restart asks for the following block too (``req_dbl_i``,
:doc:`fetch`). The I-cache grants both (``dbl_gnt_o``) when the request is cacheable (AXI
memory, ``ic_en`` = 1), enters ``L`` (the unit is idle or flushed in this cycle) and the
following block lies in the same 4 KiB (so in the same region). The response then carries both
blocks, ``rsp_o`` and ``rsp_hi_o``, in one cycle:

* Fast path (F2, the response of a hit): the grant cycle's read takes, besides the set of the
  request, the next line's set for the second tag copy and the lower data half (`Arrays and RAM
  macros`_) when the request is the last block of its line. The upper block is the hit way's
  next block (same line) or block 0 of the way whose second-copy tag matches the next line.
  When the request and the upper block both hit with clean parity, both are answered in F2:
  a restart into the last block of a line gets two blocks, as from the ITCM.
* Otherwise (the upper block misses, fills, has a parity error, or the read of the grant cycle
  was not made) the lower block is answered alone when it is ready (``rsp_hi_valid_o`` low): a
  lower block that hits is answered in F2, at the hit latency. When fetch uses the upper block
  (``req_dbl_use_i`` registered at the grant), ``L`` then takes it as an ordinary request (its
  address registered at the grant, its PMP result checked by the I-cache from it), looks it up
  like any request (replay, fill buffer, miss) and answers it as the next response. A request
  granted meanwhile waits in ``P``; fetch counts the double request as outstanding until the
  upper block is answered, so at most two requests are still in the I-cache. A double that
  fetch does not use (a predicted-taken branch in the lower block after the target) is looked
  up as a single request: its upper block is never waited for.
* Fetch takes a response without the upper block as the answer of the first segment only; its
  second segment stays the oldest outstanding one (:doc:`fetch`). The ITCM always answers both.

Throughput: one 64-bit block per cycle on sequential code and across predicted-taken branches
(each granted request is looked up in the next cycle and fetch keeps one request outstanding
with this latency). A mispredict or any redirect costs the same as from the ITCM when the target
hits: the target is requested in the redirect cycle and answered in the next, also when the
block after it misses (the lower block is answered alone) and when an allocation holds the RAM
port (the restart's read goes first, below).

The arrays have one port each: a cycle in which the port is used by a higher-priority action
(below) leaves a request granted in that cycle without its read; it is replayed (one cycle).

Port arbitration
~~~~~~~~~~~~~~~~

One action per cycle on the RAMs (all ways), in priority order:

1. walk write (tag initialization or invalidate-all): every way's tag entry of one set;
2. invalidation write: tag entries of the ways found with a parity error, or matching a line
   invalidate;
3. read for a restart target (the cacheable request of a flush cycle, no invalidation
   pending);
4. allocation: the tag read of the set (cycle a) and the tag and data write of the chosen way,
   in cycle a+1 or, when a restart's read takes that cycle, in the next cycle without one
   (the victim, chosen from the tag read in a+1, is registered; the buffer keeps answering
   its line until the write);
5. replay read for ``L``;
6. read for the request granted in this cycle;
7. line-invalidate probe (tag read of the set);
8. prefetch probe (tag read of the next line's set).

The allocation write waits only for restart reads and the walk; an invalidation write is not
made while an allocation write is pending (the allocation write goes first).

Miss, critical beat and streaming
---------------------------------

A cacheable request (AXI memory, ``ic_en`` = 1) that misses in the RAMs and in the fill buffers
takes a free fill buffer whose ID is not quarantined. The fill is one WRAP burst of the whole
line with ``ARADDR`` at the requested block (critical word first):

========  =================================================================================
cycle     work
========  =================================================================================
t+1       ``L``: miss; a free fill buffer ``e`` is taken for the line and, when no other buffer
          waits to issue, its read enters the master's AR FIFO in the same cycle
t+2       ``ARVALID`` with ``ARID = e`` (address handshake at ``a`` >= t+2)
r         R beat of the critical block (ftl: one beat; channel: the second of its two beats)
          handshakes at the pins
r+1       the beat is in the master's R register and written into buffer ``e``; ``L`` answers
          from it in this cycle (bypass of the register): fetch restarts on the critical beat
========  =================================================================================

The critical block is answered in the cycle after its last beat's handshake. With the address
handshake at ``a`` = t+3 (a slave that raises ``ARREADY`` in the cycle after ``ARVALID``, as the
test bench's memory model does) and the critical beat ``m`` cycles after it, the block is
answered in cycle ``t + 4 + m`` (ftl); the first instruction is in decode one cycle later. The
measured figure and its make target are in the README. When another buffer is waiting to issue
(a prefetch not yet accepted), the miss's read follows it one cycle later.

Each later beat is written into the buffer in the cycle after its handshake, and a request for a
block of the line (``L`` or ``P`` moved to ``L``) is answered in the cycle the block's beats are
in the buffer or in the R register: the following blocks stream to fetch as they arrive, one
block per cycle when the memory sends one beat per cycle (ftl).

Line fill buffers
~~~~~~~~~~~~~~~~~

Four buffers (``Cfg.AxiMaxReads``), buffer ``e`` always using AXI ID ``e``. Each holds: state
(free, issue, wait, done), kind (demand, prefetch, uncached), line address (block address for
uncached), beat valid and beat error bits, the 256-bit line data, the critical block, and the
flags *stale* (do not use, do not allocate) and *noalloc*.

* A buffer is taken when ``L`` misses (demand), by a prefetch, or by an uncached fetch; a buffer
  whose ID is quarantined by a timeout is not taken.
* Issue: a buffer presents its read in the cycle it is taken when no other buffer waits to
  issue; buffers in state issue present theirs first, demand and uncached before prefetch, then
  the lowest index; the master's AR FIFO takes a read when not full.
* Beats fill the buffer in arrival order from the critical beat on (WRAP order); responses of
  different IDs may interleave in any order.
* Lookup: ``L`` matches a buffer that is not stale, not uncached and holds its line; it then
  waits on that buffer. A line is never in two live buffers, nor in a buffer and a way at once.
* Allocation: a done buffer with all beats OKAY, not stale, not uncached, and ``ic_en`` = 1 reads
  the tags of its set (priority 4), then writes in the next cycle (or after the restart reads
  that take it) the tag entry and the whole 264-bit data entry of one way: the way that already
  holds the line (no duplicate is made), else the lowest invalid way (or a way with a tag parity
  error), else the pseudo-LRU victim. The
  buffer is freed at the end of the write cycle; in that cycle it still answers ``L``, and from
  the next cycle the line hits in the RAMs.
* A done buffer that does not allocate (error beat, stale, cache disabled) is freed once no
  request waits on it.
* Allocation steals two cycles of the RAM port (requests granted then are replayed, except a
  restart, whose read goes first); a fill never blocks a hit to another line otherwise.

Prefetch
~~~~~~~~

When ``L`` takes a fill buffer for line X (demand miss) or is first served by a buffer for
line X (the line is still arriving), the next line X+1 becomes the prefetch candidate, when it
lies in AXI memory and ``ic_en`` = 1. The candidate's set is probed (tag read, priority 8, in a
cycle where the port is free, typically while fetch waits for the fill); in the next cycle, if
the line is in no way and no buffer, at least two buffers are free (one is always left for a
demand miss) and a free buffer's ID is not quarantined, a prefetch buffer is taken: a WRAP burst
of the line from its first beat (``ARADDR`` line-aligned). Otherwise the candidate is dropped. A
flush drops a candidate not yet probed. A prefetched line is allocated like a demand line; a
request that matches it while it fills waits on it (and makes X+2 the candidate). At most four
reads are outstanding on the master (one per buffer).

Redirect during a fill
~~~~~~~~~~~~~~~~~~~~~~

A flush drops ``L`` and ``P`` only. A fill in flight continues: its beats are written into its
buffer and the line is allocated when complete. A new request after the redirect that misses
another line takes another buffer and its burst starts while the first fill finishes; a request
that hits the filling line waits on that buffer (it gets the beats as they arrive).

PMP and speculation
-------------------

No bus read is made for a fetch that the PMP denies. Fetch checks each 4-byte granule of the
requested block in F1 (:doc:`fetch`); ``req_deny_i`` (no granule executable) is registered with
the request in ``L`` or ``P``. A denied request is answered in ``L`` with ``err`` and takes no
fill buffer (no miss, no uncached transfer); fetch marks its halfwords with the instruction
access fault, taken only if an instruction reaches commit. A block with one executable granule
is read (a line fill reads the whole 32-byte line): a region that must see no instruction read
is aligned to 32 bytes. The I-cache's own reads are checked by the I-cache with the decoded
entries (``pmp_entry_i``) and the request's privilege: the upper block of a double grant (both
granules, from its registered address, when ``L`` takes it) and the next-line prefetch (the first
granule of the candidate line, registered before the probe's check). A CSR write of the PMP
refetches, which drops the requests and the candidate.

Uncached fetch
--------------

A request to the AXI device region, or to AXI memory while ``ic_en`` = 0, is uncached: no lookup,
no allocation, no prefetch. ``L`` takes a free buffer of kind uncached and reads the 64-bit block
with single transfers (``ARLEN`` = 0, full-width beat): one transfer in ftl; two transfers in
channel (the low word, then, after its response, the high word, both with the buffer's ID). The
block is answered when its transfers are done; the buffer is freed then (or, after a flush, when
the transfers are done). An uncached transfer is issued only while its request is in ``L`` and
not flushed, so no uncached read is made for a request dropped before its issue.

Device reads are not speculative. A request to the AXI device region takes its buffer only when
``nonspec_i`` is high and no other device read is outstanding (one at a time). ``nonspec_i``
(``ib_core``) is high when nothing older than the fetch is in flight: fetch offers no
instruction to decode (instruction queue and realignment buffer), IS, EX, ME and WB are empty
and no commit, EX or decode redirect is asserted; a fetch restart (``flush_i``, which covers the
repair) drops the request itself. ``L`` holds the oldest unanswered fetch request, so an
instruction of an older block is in the queue, the buffer or a stage until it retires. So a
device block behind a branch, a jump or a trapping instruction is read only after that
instruction has retired: no read is made for a mispredicted or trapped path. Fetch from the
device region therefore runs one block at a time, each after the pipeline has drained; the
measured rate and its make target are in the README. An interrupt taken after a device read
was made refetches that block after the handler.

Memory attribute regions. A request to AXI memory that an enabled attribute region covers
(:doc:`registers`, "Memory attributes and exclusive accesses"; ``pma_i`` of ``ib_iside``) is
fetched as with ``ic_en`` = 0: no hit, no line fill, no allocation, one 64-bit block per
uncached buffer, ``AxCACHE`` ``0011``. Unlike a device fetch it is speculative: it does not wait
for ``nonspec_i`` and several such blocks may be outstanding (one per free buffer), as for AXI
memory with the cache disabled. The match is computed in ``L`` from the registered request
address (a masked compare per region with the registered base and mask, beside the tag compare),
not at the grant: the fetch request address and ``gnt_o`` do not depend on it. A request granted
as cacheable whose address ``L`` finds in a region is handled there as uncached; a double grant
into a region answers its first block alone (the following block comes as the next request, as
when the upper block misses). The next-line prefetch makes no candidate in a region (its match is
taken from the registered candidate, with the PMP check). A line of a region already in the
cache is not hit while the region is enabled; the region change's sequence ends with ``FENCE.I``,
which invalidates the cache.

A request outside AXI memory and the AXI device region (the I-cache never sees ITCM addresses)
is answered in ``L`` with ``err`` = 1, without a bus cycle: the instruction carries an access
fault.

Maintenance and enable
----------------------

Cache control comes from ``ib_csr_cache`` (``ib_cache_ctl_t``, :doc:`interfaces`); the status
``ic_busy`` of ``ib_cache_sts_t`` is ``busy_o``.

* Tag initialization: after reset the walk writes, one set per cycle from set 0, every way's tag
  entry of the set invalid (all zero: valid 0, tag 0, parity 0) and the set's pseudo-LRU bits
  zero: 256 cycles (ftl), 64 (channel). ``gnt_o`` is low and ``busy_o`` high until done.
* Invalidate-all (``ic_inval_all``: ``mcachectl`` operation or FENCE.I): in the pulse cycle
  ``gnt_o`` is low, every fill buffer becomes stale (it completes on the bus, answers no request
  and does not allocate; an allocation write of that cycle is cancelled), the prefetch candidate
  and a pending line invalidate are dropped; the walk then runs as after reset. A pulse during a
  walk restarts it from set 0.
* Line invalidate (``ic_inval_line`` with ``ic_inval_addr``, ``micinval``): in the pulse cycle
  ``gnt_o`` is low and a fill buffer holding that line becomes stale. Then the probe reads the
  set (priority 7), and in the next cycle the ways whose valid tag matches are written invalid
  (priority 2). ``gnt_o`` is low and ``busy_o`` high from the pulse until the write is done
  (three cycles without contention). During a walk it is dropped (the walk invalidates more).
* Enable (``ic_en``, reset 1): read at the grant of each request. While 0 every AXI memory fetch
  is uncached; lines in the ways stay as they are (software invalidates before re-enabling when
  memory may have changed). A fill buffer that completes while ``ic_en`` = 0 does not allocate.

Ordering: the CSR write or FENCE.I that pulses a maintenance operation commits and refetches
(commit redirect). The pulse and the redirect come in the same cycle; the redirect target is not
granted before the operation has finished, so no instruction after it is fetched from a line it
invalidates. FENCE.I is sequenced by the LSU (store-buffer drain and D-cache clean first, as
:doc:`interfaces` says).

Errors
------

=========================  ===============================  =============  =====================
event                      fetch sees                       line           error event
=========================  ===============================  =============  =====================
SLVERR or DECERR on a      ``err`` on every block that      not allocated  master: bus error
fill beat (demand or       holds the beat, when fetched
prefetch)                  from the buffer; blocks of OKAY
                           beats are delivered normally
SLVERR or DECERR on an     ``err`` on the block             (none)         master: bus error
uncached transfer
timeout of a transaction   ``err`` on every block whose     not allocated  master: timeout
                           beats had not all arrived
tag parity error in any    no response; the request is      erring ways    I-cache: parity
way of a lookup            looked up again and refetched    invalidated
data parity error in the   no response, as above            hit way        I-cache: parity
selected block of the hit                                   invalidated
way
fetch outside AXI memory   ``err``                          (none)         none (no bus cycle)
and the AXI device region
=========================  ===============================  =============  =====================

Event fields: bus error ``EKIND_BUS``, ``ECLS_UNCORRECTED``, ``ESRC_AXI_I``; timeout
``EKIND_TIMEOUT``, ``ECLS_FATAL``, ``ESRC_AXI_I``; parity ``EKIND_PARITY``, ``ECLS_CORRECTED``,
``ESRC_ICACHE``.

* An error reaches an instruction only through ``rsp_o.err`` on the block fetch uses; fetch
  turns it into an instruction access fault at commit, so a wrong-path fetch never traps. Error
  beats of blocks that fetch does not request (later beats, prefetches) only prevent the
  allocation; a later fetch of the line misses and refetches it.
* Parity recovery: in the lookup cycle the response is suppressed; in the next cycle the
  invalidation write (priority 2) clears the erring ways' tag entries and the event is reported;
  ``L`` is then replayed, misses and refills the line from memory. No instruction sees bad data.
  A tag parity error is checked on every way (the valid bit itself may be the flipped bit); data
  parity only on the selected block of the way that hits.
* The I-cache events (``err_valid_o[w]``, ``err_o[w]``, one port per way ``w``, so the ways
  that err in one lookup each report): ``src`` ``ESRC_ICACHE``, ``kind`` ``EKIND_PARITY``,
  ``cls`` ``ECLS_CORRECTED``, ``requester`` ``EREQ_CORE_A``, ``addr`` the fetch block address,
  ``syndrome[2:0]`` the way, ``syndrome[3]`` a tag parity error of that way, ``syndrome[4]`` a
  data parity error of that way (the hit way), ``syndrome[6:5]`` zero. Ports of ways the
  configuration does not have stay idle.
* Master events: ``addr`` the transaction's ``ARADDR``, ``syndrome[1:0]`` the first error
  ``RRESP`` (zero for a timeout), ``syndrome[6:4]`` zero, ``syndrome[3:2]`` zero, ``requester``
  ``EREQ_CORE_A``. One event per transaction (its first error beat, or its expiry): the bus
  error on port 0 (one R beat per cycle), the expiry of ID ``i`` on port ``1 + i``, so events of
  one cycle are all reported.

Error injection
~~~~~~~~~~~~~~~

Ports ``inject_tag_arm_i`` (``ib_inject_t.ic_tag_arm`` of the fault collector's ``INJ_CTRL``)
and ``inject_tag_done_o`` (``ib_inject_ack_t.ic_tag_done``), at the end of the port list of
``ib_icache``. While the arm is high and has not been used, the next allocation write (priority
4, the tag and data of a filled line written with the valid bit set) writes its tag entry with
the parity bit inverted; ``inject_tag_done_o`` is high for one cycle in the cycle after that
write, and the arm is then used until it falls (a still-high arm flips nothing more). Walk and
invalidation writes (entries written invalid) do not take the injection: the flip would be
cleared by the next allocation of the way without ever being seen. The next lookup of that set
finds the tag parity error on that way and follows the recovery above (invalidate, event
``EKIND_PARITY`` corrected with ``syndrome[3]`` set and ``syndrome[2:0]`` the way, refetch);
no instruction sees the line before the recovery. A line filled and never looked up again
(evicted by another allocation first) keeps the error unseen.

AXI4 instruction master
-----------------------

Channels AR and R only (read-only master). Ports of ``ib_axi_imaster`` (type parameters
``ar_chan_t`` and ``r_chan_t``, from the ``ib_axi_typedef.svh`` macros in ``ib_top``):

=================================  ===  ====================================================
port                               dir  function
=================================  ===  ====================================================
``fill_valid_i``, ``fill_req_i``   in   read request of a fill buffer
                                        (``ib_icache_pkg::ic_fill_req_t``: ID, address,
                                        length, burst, cache, user)
``fill_ready_o``                   out  AR FIFO not full (registered)
``beat_valid_o``, ``beat_o``       out  registered R beat (``ic_fill_beat_t``: ID, data,
                                        error, last), the cycle after its handshake; late
                                        beats of a quarantined ID and beats of an ID with
                                        nothing outstanding are not passed on
``expire_o[15:0]``                 out  registered: the transaction of this ID expired in
                                        the previous cycle (complete it with an error)
``quarantine_o[15:0]``             out  ID quarantined (do not issue it)
``ar_valid_o``, ``ar_o``,          i/o  AXI AR (``ar_o`` from the FIFO head, registered)
``ar_ready_i``
``r_valid_i``, ``r_i``,            i/o  AXI R; ``r_ready_o`` is always 1 (every buffer has
``r_ready_o``                           room for its whole burst)
``limit_i[31:0]``                  in   timeout limit (the fault collector's
                                        ``AXI_TIMEOUT``)
``force_i``                        in   timeout injection (``ib_inject_t.axi_i_timeout``)
``err_valid_o``, ``err_o``         out  error events, ``IbErrAxiIDets`` ports (bus error;
                                        timeout of ID 0 .. 3)
=================================  ===  ====================================================

AR fields:

==============  ==================================  ==================================
field           cacheable fill (demand, prefetch)   uncached fetch
==============  ==================================  ==================================
``ARID``        fill buffer index (0 to 3)          fill buffer index
``ARADDR``      critical block (demand), line       block address (channel: block, then
                start (prefetch)                    block + 4)
``ARLEN``       beats per line - 1 (3 ftl, 7        0
                channel)
``ARSIZE``      bus width (3 ftl, 2 channel)        bus width
``ARBURST``     WRAP                                INCR
``ARCACHE``     ``4'b1111`` (write-back, read and   AXI memory: ``4'b0011`` (normal
                write allocate)                     non-cacheable bufferable); device:
                                                    ``4'b0000`` (device non-bufferable)
``ARPROT``      ``{1, 0, !user}``: instruction,     same
                secure, privileged for an M-mode
                fetch
``ARLOCK``,     0                                   0
``ARQOS``
==============  ==================================  ==================================

* Up to four reads outstanding, one per ID; responses of different IDs are accepted in any
  order and interleaved (each buffer counts its own beats). A beat with ``RLAST`` ends the
  transaction.
* Timeout: ``ib_axi_id_timeout`` with the handshakes at the pins (AR handshake starts, every R
  beat is progress, the beat with ``RLAST`` is done). At expiry the master passes
  ``expire_o[id]`` to the I-cache in the next cycle (the buffer marks every missing beat as an
  error and is done: a waiting request is answered with ``err``), raises the error event, and
  the ID stays quarantined until the late transaction's ``RLAST``; its late beats are dropped.
  A beat that handshakes in the cycle its counter expires is a normal response.
* ``ARPROT[0]`` follows the AXI4 specification (1 = privileged): it is set for an M-mode fetch;
  ``ib_imem_req_t.user`` is driven by the core from the current privilege.

Arrays and RAM macros
---------------------

Per way two copies of the tag RAM and the data RAM in two halves, each an ``ib_ram_sp`` (one
port, no write mask):

===============  ==================  ========================================================
array            entry               layout
===============  ==================  ========================================================
tag, way w,      ``TagW + 2`` bits   ``[TagW-1:0]`` tag, ``[TagW]`` valid, ``[TagW+1]`` even
two copies       per set             parity over valid and tag (``^entry == 0`` when clean)
data, way w,     132 bits per set    lower half: words 0-3 of the line (word k at
two halves       per half            ``[32k+31:32k]``), their even parity bits at ``[128+k]``;
                                     upper half: words 4-7 and their parity bits, the same way
pseudo-LRU       ways - 1 bits per   flops in ``ib_icache_plru`` (tree: ftl bit 0 selects
                 set                 the pair, bits 1 and 2 the way in pair 0 and 1; channel
                                     one bit)
===============  ==================  ========================================================

Every write goes to both tag copies and both data halves of a way at the same set (an allocation
is one write cycle). Every read reads the first tag copy and the upper data half at the set of
the action; the second tag copy and the lower data half are read at the same set, except for
the read of a double-granted request in the last block of its line, which takes them at the
next set: the last block of a line (upper half) and the first block of the next line (lower
half) come out of one read. A fetch lookup checks the parity of both copies of its set (an error
in either is recovered as a tag parity error); allocation and the probes use the first copy.

Mapping by the RAM wrappers (:doc:`common_cells`):

========================  ======================  ==============================================
array                     ftl                     channel
========================  ======================  ==============================================
tag (per way and copy)    256 x 21:               64 x 23 = 1,472 bits: flops
                          1 x fakeram7_256x32
data (per way and half)   256 x 132:              64 x 132: 5 x fakeram7_64x28 (5 columns)
                          4 x fakeram7_256x34
                          (4 columns)
total                     8 x fakeram7_256x32,    20 x fakeram7_64x28
                          32 x fakeram7_256x34
========================  ======================  ==============================================

Hierarchical paths for bit flips by a testbench (``<ic>`` =
``ib_top.u_complex.u_cpu.u_iside.u_l1.u_icache.u_ram``, way ``w``, set ``s``, ``<h>`` =
``u_data_lo`` or ``u_data_hi``):

* ftl tag, first copy:
  ``<ic>.u_arrays.g_way[w].u_tag.g_macro.g_row[0].g_col[0].g_m.u_macro.mem[s]``, bits
  ``[20:0]`` (``[31:21]`` padding); the second copy is ``u_tag2``;
* ftl data: ``<ic>.u_arrays.g_way[w].<h>.g_macro.g_row[0].g_col[c].g_m.u_macro.mem[s]``,
  column ``c`` = 0..3 holds half-entry bits ``[34c+33:34c]`` (column 3: bits ``[131:102]``);
* channel tag: ``<ic>.u_arrays.g_way[w].u_tag.g_flop.mem[s]``, bits ``[22:0]``;
* channel data: ``<ic>.u_arrays.g_way[w].<h>.g_macro.g_row[0].g_col[c].g_m.u_macro.mem[s]``,
  column ``c`` = 0..4 holds half-entry bits ``[28c+27:28c]``.

Flipping one bit of a valid entry gives one parity error at its next lookup; the recovery of
`Errors`_ follows. The fill buffers and the pseudo-LRU bits are flops without parity.

Performance events
------------------

Two event bits of ``ib_perf_t`` (the core's performance counters, :doc:`csr`), driven by the
I-cache through ``ib_core``:

* ``icache_miss`` (bit 1): one cycle per demand miss (a cacheable request that takes a fill
  buffer); uncached fetches and prefetches do not count.
* ``ic_fill_wait`` (bit 14, selector 15): each cycle in which ``L`` holds a request that is
  waiting for a fill buffer's beat, an uncached transfer, or a free fill buffer.

Assertions
----------

At the end of the modules (``ifndef SYNTHESIS``): no request granted while busy; at most two
requests in the I-cache and no request while two are held without a response; responses only
for a held request; at most one way hits; a line in at most one live fill buffer; a fill beat
only for a buffer in state wait, never beyond its burst, ``RLAST`` exactly on the last beat;
allocation writes only from a done, clean buffer; one RAM action per cycle; the walk index
within the sets; an ID issued only when free and not quarantined; control signals known.

Timing
------

Paths planned for 425 MHz (not yet signed off by synthesis of the ftl configuration):

* F1: fetch's ``cur_pc`` -> set index -> RAM address, as for the ITCM; the second tag copy and
  the lower data half take the set + 1 through an incrementer and a select by the double request
  (``imem_dbl_o``, from fetch's registered restart) and the block index. ``dbl_gnt_o`` runs from
  the request address's region decode into fetch's F1 (as the ITCM's double grant does).
  ``gnt_o`` comes from
  registers (maintenance state, the pulses of ``ib_cache_ctl_t``), and fetch's request valid no
  longer depends on the response of the cycle, so no path runs from a tag compare into a RAM
  address or into fetch's next-PC logic.
* F2: RAM outputs -> tag parity and compare (per way, in parallel with the block select and its
  word parity) -> way select -> response multiplexer (RAM, fill buffer, error) -> fetch's
  realignment buffer write. The upper block's compare (second copy) runs in parallel; its hit
  joins the response valid in one AND. The fill-buffer side is registered (buffer state, the
  master's R register), so it is not on the RAM path.
* Miss: RAM outputs -> miss -> fill buffer taken -> AR FIFO write (the FIFO's ready is
  registered; its head drives ``m_axi_i_ar*`` from registers). The PMP result of the request is
  registered with it; the device read's ``nonspec_i`` comes from registered stage valids of the
  core through a few gates. The I-cache's own PMP checks start from registers (the upper
  block's address, the prefetch candidate) and end in registers.
* Allocation: RAM outputs of the tag read -> victim (match, first invalid way, pseudo-LRU) ->
  RAM write enables.
* AXI inputs: ``RVALID``/``RID`` -> timeout cell handshake decode -> expiry register and the R
  register's enable; ``RDATA`` goes straight into the R register.

What was run
------------

Lint (Verilator ``-Wall``, slang) and ``make elab`` in both configurations. Top-level tests
(``make TB_JOBS=2 test-top-<cfg>-<test>``), both configurations: every test that fetches from
the ITCM as before (all ``prog`` programs, ``rand``, ``branch_perf``, ``ftl_ipc``,
``reset_traffic``, ``pipe_perf``, ``axi_load``, the DMA tests) with unchanged ITCM figures, and
the tests written from this chapter with the code in AXI memory (``axi-prog`` c_mix and
ftl_kernel, ``axi-ftl_ipc``, ``axi-branch_perf``, ``ic_maint``, ``ic_evict``, ``ic_uncached``,
``ic_err``, ``ic_timeout``, ``ic_parity``, ``ic_stale``, ``ic_mlp``, ``ic_lat``, ``ic_reset``,
``ic_rand``); results and figures are in the README and the known-issues list. For the double
grant, the PMP gate and the non-speculative device fetch: lint and ``make elab`` in both
configurations, ``axi-ic_spec`` (written from `PMP and speculation`_ and `Uncached fetch`_; it
fails on the design before them: reads of the PMP-denied and device regions behind the branch
and the ECALL) and every test above again in both configurations, ``axi-branch_perf`` with
the mispredict cost of the I-cache at the ITCM's. The unit testbench of ``ib_icache`` with
``ib_axi_imaster`` (``make test-icache``, both configurations, written from this chapter; its
checks and what it leaves out are in the test plan and the known-issues list) found that a
channel uncached fetch flushed between its two transfers still made the second one; fixed. Not
run: formal proofs of its control, synthesis and timing of the new paths (the second tag copy's
address incrementer, the double grant into fetch, the PMP checks of the upper block and the
prefetch).

For the lower block answered alone, the restart read before the allocation, fetch's restart with
two requests outstanding and the split into ``ib_icache_ram`` and ``ib_iside``: lint and
``make elab`` in both configurations, ``make test-icache`` (both configurations, seeds 1 to 3,
with its directed half-miss and allocation-collision restarts after the traffic), and in both
configurations the ``axi-*`` tests and ``ic_rand``, ``rand``, ``reset_traffic``, ``branch_perf``
and the ``prog`` programs. ``axi-ic_half`` (written from `Double grant`_) fails on the design
before the change (the target block answered 26 cycles after its restart grant, a mispredict
cost of 28 and 29 cycles) and passes after it (one cycle; cost 3 or 4). Not run: synthesis and
timing of the new selects (the registered victim, the restart read's priority into the RAM
address).
