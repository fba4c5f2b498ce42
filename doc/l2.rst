Shared L2
=========

``ib_l2`` (``rtl/l2/``) is the shared, inclusive, coherent second-level cache of the two-core
cluster. It serves both cores' coherent L1 ports (:doc:`coherence`), keeps a directory entry
per line so that snoops go only to holders, and reaches memory through one AXI4 master. It is
inclusive of both D-caches and not of the I-caches. Geometry, IDs and encodings are in
``rtl/l2/ib_l2_pkg.sv``.

Status: built in RTL in both configurations and checked by ``make lint`` and ``make elab`` as a
top of its own, and by its unit bench (``make test-l2``, :doc:`verification`) in both;
``ib_cluster`` instantiates it (:doc:`cluster`). The latency and rate figures below are targets and counts of pipeline
stages, not measurements. Limits and simplifications: :doc:`known_issues`
(Shared L2).

Configuration
-------------

================  ==============  ==============  ===========================================
field             ftl             channel         use
================  ==============  ==============  ===========================================
``L2Bytes``       256 KiB         32 KiB          capacity, split over two banks
``L2Ways``        8               4               ways per set
``L2Mshrs``       8               4               line reads outstanding on the AXI master
``AxiDataWidth``  64              32              coherent channels and AXI master data
================  ==============  ==============  ===========================================

Lines are 32 bytes. Bank *b* holds the lines whose address bit 5 is *b*; a bank has
``L2Bytes / (L2Ways * 64)`` sets (512 in ftl, 128 in channel), indexed by the address bits above
bit 5; the tag is the rest (17 bits in ftl, 19 in channel). Elaboration checks: two cores, a
power-of-two number of sets, ``L2Mshrs`` of 1 to 8, ``AxiIdWidth`` of 4, ``AxiDataWidth`` of 32
or 64, ``CacheLineBytes`` of 32.

Interface
---------

Parameters: ``Cfg``; ``ErrSrcArray`` and ``ErrSrcAxi``, the source codes written into the error
events of the arrays and of the AXI master (the cluster's fault collector names its own
sources); the payload structs of the coherent channels as type parameters (``coh_req_t``,
``coh_wdat_t``, ``coh_rsp_t``, ``coh_snp_t``, ``coh_srsp_t``, ``coh_ack_t``, declared with the
macros of ``ib_coh_typedef.svh``), and the AXI channel structs (``aw_chan_t``, ``w_chan_t``,
``b_chan_t``, ``ar_chan_t``, ``r_chan_t``, declared with ``ib_axi_typedef.svh``). The defaults
are the unnamed structs of the same macros, so that ``ib_l2`` elaborates as a top of its own.

Widths (``ib_l2_pkg``): requester IDs ``L2ReqIdW`` = 5 bits: the L1's AXI ID in bits 3:0 and,
in bit 4, the cache of the core (0 D-cache, 1 I-cache), set by the cluster where it joins a
core's two caches onto one port (their AXI IDs overlap); snoop IDs ``L2SnpIdW`` = 4 bits (the
bank and the transaction-table entry); AXI master IDs ``L2AxiIdW`` = 8 bits; data
``AxiDataWidth``.

============================  =====  ========================================================
port group                    dir    content
============================  =====  ========================================================
``clk_i``, ``rst_ni``         in     core clock, asynchronous reset (active low)
``req_*[c]``                  in     request of core *c*: valid, ``coh_req_t``, ready
``wdat_*[c]``                 in     request data of core *c* (WriteBack, WriteNoSnoop beats)
``rsp_*[c]``                  out    response to core *c*; ``rsp_ready_i`` is high always
``snp_*[c]``                  out    snoop to core *c*
``srsp_*[c]``                 in     snoop response of core *c*
``ack_*[c]``                  in     completion acknowledge of core *c*; ``ack_ready_o`` is
                                     high always
``aw``, ``w``, ``b``,         AXI4   the L2's AXI4 master (8-bit IDs)
``ar``, ``r``
``ctl_en_i``                  in     L2 enabled (register block, reset value 1)
``ctl_op_valid_i``,           in,    maintenance operation: ``l2_op_e`` (invalidate, clean,
``ctl_op_ready_o``,           out    flush), whole (``ctl_op_all_i``) or by the line of
``ctl_op_i``,                        ``ctl_op_addr_i``; taken when valid and ready
``ctl_op_all_i``,
``ctl_op_addr_i``
``ctl_busy_o``                out    an operation is running (ready is its inverse)
``timeout_limit_i``           in     cycles without progress before an AXI ID expires; 0 off
``inj_i``, ``inj_ack_o``      in,    error injection (``l2_inject_t``): data or tag/directory
                              out    flip of ``flip_mask`` on the next write, one-cycle done
                                     pulses; ``axi_timeout`` forces the next AXI transaction
                                     to expire
``err_valid_o``, ``err_o``    out    error events (``ib_err_event_t``), one port per detector
``perf_o``                    out    event-counter pulses (``l2_perf_t``)
============================  =====  ========================================================

AXI IDs of the master (one transaction outstanding per ID):

==============  ==========================================================================
ID              transaction
==============  ==========================================================================
0 .. 7          line read of MSHR *m* (``L2Mshrs`` of them): WRAP burst of one line,
                critical word first, ``AxCACHE`` write-back
8 .. 11         line write of write-back buffer entry *w*: INCR burst of one line
12 + *c*        NoSnoop accesses of core *c* on both channels: ReadNoSnoop and
                ReadNoSnoopExcl on AR (``ARLOCK`` for the exclusive one), WriteNoSnoop and
                WriteNoSnoopExcl on AW (``AWLOCK``), attributes from the request; one read
                and one write at a time. An exclusive write carries the ID of its exclusive
                read, as the slave's monitor is per ID (AMBA AXI4, exclusive accesses)
==============  ==========================================================================

IDs 14 and 15 are not used. AXI4 does not order a read and a write of one ID against each
other, so sharing the ID adds no ordering between a core's NoSnoop reads and writes (the core
orders them itself, as before). An exclusive write leaves the AXI master only once the core's
read on the ID has completed (AMBA AXI4: the write part of an exclusive access starts after its
read part), which the L1's LR/SC and AMO sequences do anyway.

Error-event ports (``L2ErrDets`` = 8): tag and directory read of bank 0 and 1, data read of
bank 0 and 1, AXI read bus error (one event per R beat answered SLVERR or DECERR, not one per
transaction), AXI write bus error (B), read timeout, write timeout. Several can fire in one cycle; the timeouts of several IDs expiring in
one cycle are reported one per cycle.

Event-counter pulses (``l2_perf_t``, a bit per bank where both banks can count in one cycle):
lookups of core requests, hits, misses, snoops sent, back-invalidations, dirty victims written
back, corrected single-bit errors, AR and AW handshakes.

Structure
---------

======================  ====================================================================
module                  function
======================  ====================================================================
``ib_l2``               top: the two core ports, two banks, the shared MSHRs, write-back
                        buffer, snoop unit, AXI master and control walker; error and counter
                        outputs
``ib_l2_port``          per core: takes requests in order, steers coherent ones to their bank
                        (with the data of a WriteBack gathered into a line), NoSnoop ones (and
                        ReadOnce while the L2 is disabled) to the AXI master's queue of the core
``ib_l2_bank``          per bank: the pipeline (arbitration and tag read, row decode, tag
                        check, decision and data access)
``ib_l2_arb``           per bank, P0: set interlock, the response credits per core, the pass
                        of the cycle, new requests into the transaction table
``ib_l2_waysel``        per bank, P2: the way holding the line, the victim candidate
``ib_l2_dec``           per bank, P3: the decision of a pass (combinational)
``ib_l2_dchk``          per bank, P4: data check, responses into the queues, write-back data,
                        scrub register, data error events
``ib_l2_rspq``          per bank and core: two-line response queue sending beats
``ib_l2_ttab``          per bank: the transaction table, its per-line queue, snoop, response,
                        acknowledge and retry state
``ib_l2_tag_dir``       per bank: tag, line state and directory array (SECDED per way)
``ib_l2_data``          per bank: data array, one line of eight SECDED words per access
``ib_l2_mshr``          line reads toward the AXI master, reordered by ID, delivered to a bank
``ib_l2_wbb``           dirty victims and maintenance write-backs toward the AXI master
``ib_l2_snoop``         per core: snoop channel arbitration over both banks, snoop-response
                        collection
``ib_l2_axi``           AXI4 master: AR, AW, W, R, B; per-ID timeouts and quarantine; the
                        NoSnoop queues of both cores; error events
``ib_l2_axi_ns``        per core: its NoSnoop read and write outstanding on the AXI master
                        and their answers toward the core
``ib_l2_ctrl``          maintenance operations: by address and whole-L2 walk
======================  ====================================================================

Pipeline
--------

Each bank accepts one pass per cycle into a four-stage pipeline; a transaction takes one or more
passes (its first lookup, a retry, the installation of a fill, of snoop data, an eviction):

* **P0, arbitration.** Sources by priority: a fill from an MSHR, a transaction-table entry ready
  for another pass (round-robin among them: snoop answers collected, a retry, a lookup after a
  fill or a snoop step), a scrub, a row read of the control walker, then a new request straight
  into its lookup. New requests (either core's, or a by-address operation of the control
  walker; round-robin) take a free entry in the cycle they are accepted, whether or not their
  lookup starts then: as the next in their line's queue when the line is busy. A request waits
  at its port when no entry is free or when its line is being evicted (victim lock); a lookup
  of a core's transaction starts only with a free response slot of that core. The tag read is
  issued. A pass whose set equals that of a pass in P1 to P3, or of a row write still in its
  register, waits (the set interlock: a later pass always reads the row written by an earlier
  one, with no forwarding path).
* **P1, tag read.** The row of the set (every way's tag, state and directory) arrives and each
  way's word is SECDED-decoded; a tag or directory error event is reported from here.
* **P2, tag check.** Tag compare, the ways of the set held by transaction-table entries (their
  line's way, a victim way under eviction), the victim candidate (no class of candidates holds
  a way with a fill pending).
* **P3, decision.** The transaction's next step from its operation, the line's state and its
  directory (below); the row is registered when the state changes or a way had a single-bit
  error (scrub), and encoded and written in the next cycle. The data access of the pass is
  issued: a read for a response, an eviction or a write-back, a write for a fill, WriteBack
  data or snoop data. MSHR and write-back entries are taken here.
* **P4, data check.** The line arrives, eight SECDED decodes; the line enters the core's response
  queue (or the write-back buffer); a single-bit error schedules a scrub pass that writes the
  corrected line back.

After reset each bank writes every row of its tag array invalid, one set per cycle (512 cycles in
ftl, 128 in channel), before it takes a pass; ``ctl_busy_o`` is high meanwhile.

Response queues: two lines per core and bank, reserved at P0 by a core's lookup pass and
released at P3 when the pass ends without a response; a queue sends its line one beat per cycle
(critical word first, in wrap order) when the core's response channel is granted to it. A
transaction's beats are never interleaved with another's on one core's channel.

Latency of an L1 miss that hits in the L2, counted from the stages: the request handshake at
the port, its queue 1 cycle, P0 to P4 4 cycles, the response
queue and the registered response channel 2 cycles: the critical word is on ``rsp_o`` 7 cycles
after the request handshake. The target, with the L1's own cycles, is 14 cycles from the L1's
miss to its critical word. Measured in the cluster (``make test-cluster-ftl-cl_l2lat`` and
``-channel-cl_l2lat``, :doc:`cluster`): 7 cycles from the request handshake to the critical
beat, 9 from the L1's miss to the critical word answered to the core, in both configurations.
Streaming: each bank can start a pass per cycle and each core's response channel takes a beat
per cycle from either bank's queue, so the design gives each core a line per four cycles at
once in ftl (eight 32-bit beats per line in channel) when the lines hit; in the cluster each
core's L1 asks for a line only every 10.68 cycles (ftl) or 21.00 (channel), so the L2's own
rate is not reached there (``cl_stream``, :doc:`known_issues`).

Directory and line states
-------------------------

Each way holds valid, fill pending (allocated to an MSHR, never a victim), dirty (newer than
memory), unique and the presence bit of each core. The D-cache copies follow from it:

===================  =====================================================================
directory            L1 copies
===================  =====================================================================
no presence          none
presence, not        Shared copies in the present cores (clean)
unique
presence of one      that core may hold it Exclusive or Modified (E becomes M silently)
core, unique
===================  =====================================================================

Presence is conservative: a core whose presence bit is set may have dropped the line (a
WriteBack keeps the bit, as the interface does not tell whether the line stays in the L1, see
:doc:`known_issues`); a snoop answered "was present" clear clears the bit.

Transactions
------------

``c`` is the requesting core, ``o`` the other. A snoop step sends the snoops, collects the
answers, installs their data (dirty) and updates the directory in a pass, then the transaction
looks up again.

=================  ====================================================================
operation          L2 action at its lookup
=================  ====================================================================
ReadShared         hit, ``o`` unique: snoop ``o`` to Shared. Hit otherwise: the line, grant
                   Exclusive when ``o`` is not present (then unique), else Shared;
                   presence of ``c`` set; wait for the acknowledge. Miss: allocate (below)
ReadUnique         hit, ``o`` present: snoop ``o`` to Invalid. Hit otherwise: the line, grant
                   Exclusive, presence ``c`` only, unique; wait for the acknowledge. Miss:
                   allocate
CleanUnique        ``c`` present: snoop ``o`` to Invalid when present, then a completion
                   granting Exclusive; wait for the acknowledge. ``c`` not present (a snoop
                   took the line): as ReadUnique
WriteBack          ``c`` present and unique: the data written, dirty; a completion. Otherwise
                   a completion without taking the data (race of a snoop with the L1's
                   write-back buffer)
Evict              presence of ``c`` cleared (unique cleared with it); a completion
ReadOnce           hit, a core unique: snoop it to Shared (the fetch sees the newest data).
                   Hit otherwise: the line, no presence, no acknowledge. Miss: allocate
ReadNoSnoop,       not looked up: passed to the AXI master in the core's order (queue per
WriteNoSnoop,      core, one read and one write outstanding per core), ``ARLOCK``/``AWLOCK``
exclusive ones     for the exclusive ones, the response (EXOKAY, OKAY, errors) passed back
=================  ====================================================================

Allocation of a miss: the victim way is an invalid way, else a valid way without presence,
else a valid way (round-robin among candidates), never a way with a fill pending or held by a
transaction-table entry. A victim with presence is back-invalidated first (snoop to Invalid to
its holders; the entry locks the victim line, requests for it wait at their port); its dirty
data, from the L2 or from the snoop answer, go to the write-back buffer. The way is then marked
fill pending with the new tag, an MSHR reads the line (WRAP burst, critical word first); the fill
writes the line and the tag (valid, clean, no presence), and the transaction looks up again and
hits. An MSHR's read waits while the write-back buffer holds the same line (memory would be
stale). With no free MSHR or write-back entry the transaction retries.

Transaction table
-----------------

Eight entries per bank. An entry holds the request (core, ID, operation, address, wrap, length),
its line buffer (WriteBack data or snoop data), its set and way, the victim line and way, the
snoops to send and awaited per core, the snoop answers, and its state: waiting in its line's
queue, ready for a pass, in the pipeline, snooping, in a miss, waiting for the acknowledge. The
per-line queue is a chain: a new entry for a busy line waits for the youngest entry of that line
(its tail), so the line's requests are served in arrival order. An entry that had its response
sent waits for the acknowledge of its core (ReadShared, ReadUnique, CleanUnique, whatever the
status: the L1 acknowledges an error answer too, :doc:`coherence`, Transactions); only then does
the line's next transaction start, so no snoop reaches a core before it has acknowledged its own
fill (rule 2 of :doc:`coherence`). After an error answer (a failed fill, a line with an
uncorrectable data error) the L1 installs nothing and acknowledges; a ReadOnce (no acknowledge)
frees its entry with its response.

Races from the L2's side
------------------------

=============================================  ============================================
race                                            L2 behaviour
=============================================  ============================================
snoop to a core whose WriteBack is on its way  the answer carries the data; the WriteBack,
                                               queued behind, finds ``c`` not present and is
                                               completed without its data
snoop to a core whose Evict is on its way      answer "was present" clear: presence cleared;
                                               the Evict completes
CleanUnique after a snoop took the line        served as ReadUnique (data)
request for a victim line being evicted        waits at its port until the eviction pass
ack for a fill                                 frees the entry, the line's next entry starts
two snoop answers for one entry in a cycle     both recorded (at most one carries data)
=============================================  ============================================

Ordering and deadlock rules
---------------------------

* Per line: one transaction in progress, later ones in arrival order (the chain).
* Snoop answers are always accepted (``srsp_ready_o`` high): they are written into the entry,
  never through the pipeline; snoops leave from the entries without waiting for any request.
* Acknowledges are always accepted; responses are never back-pressured by the L1.
* A request waits at its port only for resources freed without that core's request channel
  (entries, response-queue slots, an eviction in progress), so no cycle forms through it.
* NoSnoop requests of one core reach the AXI master in that core's order; a ReadNoSnoop and a
  WriteNoSnoop may be outstanding together, on the core's ID (AR and AW).
* The fills and write-backs of the MSHRs and the buffer use their own IDs; R is accepted every
  cycle for the MSHRs; a NoSnoop read beat waits for its core's response channel.

ECC
---

Data: eight SECDED (39,32) words per line (``ib_secded_enc`` on every write, ``ib_secded_dec``
at P4). A single-bit error is corrected in the response and the corrected line written back by a
scrub pass (event class corrected); a double error answers the requester with SLVERR (class
uncorrected for a clean line, fatal for a dirty one) and a victim line with a double error is
not written to memory (fatal). Tags, state and directory: one SECDED (39,32) word per way; a
single-bit error is corrected and the row rewritten (corrected); a double error makes the way
invalid in the decision and the row is rewritten with it invalid (fatal: the line's copies and
dirty data are unknown). Events carry the line address and the syndrome (tag events: the way).

Control, injection and counters
-------------------------------

* ``ctl_en_i`` low: coherent requests wait at the ports (the D-caches are off then), ReadOnce
  goes to the AXI master as a NoSnoop read (not allocated); NoSnoop requests pass as always.
  Software flushes the L2 before clearing it.
* Maintenance by address takes a transaction-table entry like a request (serialized with the
  line): invalidate snoops the holders to Invalid and drops the line (dirty data lost); clean
  snoops a unique holder to Shared, writes dirty data to memory and keeps the line clean; flush
  does both and drops the line. Whole: a walk reads each set's row in a pass and issues the by
  address operation for each valid way. ``ctl_busy_o`` is high until the last operation ends
  and every write-back that the operation made (by address or in the walk, clean and flush
  alike) has its B response (or has expired), as has every write-back that was in the buffer
  when one of its line steps ended or when its last step was requested (a dirty victim that a
  core's miss sent toward memory before the step of its line): when it falls, the dirty data
  are in memory, so a NoSnoop read that follows (a ReadOnce once ``ctl_en_i`` is low) reads
  them. Write-backs that the cores' misses start after that are not waited for.
* Injection: ``data_arm`` flips ``flip_mask`` over the first word of the next line written to
  the data array, ``tag_arm`` over the first way's word of the next tag row written, each
  answered by its done pulse; ``axi_timeout`` makes the next AXI transaction expire in its first
  cycle without progress (``ib_axi_id_timeout``).
* AXI timeouts: per ID, limit ``timeout_limit_i``; an expired line read completes its
  transaction with SLVERR, an expired write-back loses its line (fatal), an expired NoSnoop
  access completes to its core with SLVERR; the ID is quarantined until its late response has
  been dropped.
