Load-store unit
===============

``ib_lsu`` executes the memory uops of the pipeline: loads, stores, LR/SC, AMOs, FENCE, FENCE.I
and the Zicbom cache-block operations. It spans three stages: EX (address generation, alignment,
region decode, the RAM request of loads), ME (read data, store-buffer forwarding, the store-buffer
entry, device accesses, AMO and SC sequences, fences) and WB (alignment and extension of the
result, exceptions, retirement fields, store commit). The port list is in :doc:`interfaces`
(``ib_lsu``); the stage rules of the core that drives it are in :doc:`pipeline`. Cycle numbers
below count core clock cycles.

Files (``rtl/lsu.f``):

=========================  ========================================================================
file                       content
=========================  ========================================================================
``ib_lsu_pkg.sv``          ME action encoding (``ib_lsu_kind_e``), lane and data-replication
                           functions, reservation granule size
``ib_lsu_agu.sv``          EX: address adder, region decode of the base and of the address,
                           alignment check, exception and ME action (combinational)
``ib_lsu_add.sv``          the address adders: a Kogge-Stone carry tree with kept levels, one
                           module per instance in synthesis (address, request ports, D-cache row)
``ib_lsu_eq.sv``           equality compare as a balanced tree of four-input ANDs with kept levels
                           (the base register's window hits, the DMA write's granule compare)
``ib_lsu_late_or.sv``      ``base | (sel & term)`` with the late ``sel`` in the last gate, kept as
                           a module of its own in synthesis (the request valids)
``ib_store_buffer.sv``     store buffer: entries, commit, flush, in-order drain, forwarding lookup
``ib_lsu_me_seq.sv``       ME sequences: the two sequencers and the reservation below, the choice
                           between them for the ME uop, the wait for older stores, the DMA hit
                           flag of the ME uop
``ib_lsu_seq.sv``          ME sequencer: device access, AMO and SC sequences
``ib_amo_alu.sv``          AMO operation (combinational)
``ib_lsu_resv.sv``         LR/SC reservation and its DMA comparators
``ib_lsu_ld.sv``           ME read path: forwarding decision, response select, load error, read
                           again, completion for both outcomes of the D-cache answer, kept
                           answer, D-cache outstanding/dropped/stale reads
``ib_lsu_align.sv``        WB: byte/halfword/word select and sign or zero extension (combinational)
``ib_lsu_wb.sv``           WB: WB register, result, exception, retirement fields, store commit and
                           flush, reservation set
``ib_lsu_ex.sv``           EX decode around ``ib_lsu_agu`` (atomics with the D-cache off, CBO
                           permission), PMP match vector, the ME register, PMP permission in ME
``ib_lsu_port.sv``         data ports: EX read request (TCM reads repeated while EX holds, paused
                           on a drain wait, dropped reads told to the TCM), ME requests,
                           port ownership and address multiplexers, grants (the TCM response
                           and kept-read flags, the DTCM grant registered), drain and device
                           request payloads
``ib_lsu.sv``              the unit: ME completion and stall, WB results, store-buffer glue;
                           instantiates the modules above
=========================  ========================================================================

Structure
---------

::

     EX                            ME                                  WB
   ex_rs1 + imm --+-- addr ------> me_addr ----------------------->  wb_addr -> tval, retire addr
   (ib_lsu_agu)   |                  |  forwarding lookup              |
   region(rs1) ---+-> read request   v                                 v
   region(addr)   |   ITCM/DTCM/dc  ib_store_buffer <-- push (store) ib_lsu_align -> wb_result
   alignment ---->|   (from addr)    | drain port --> ITCM/DTCM/dc      |
   exception,     v                  v                                 v
   ME action --> ME register ---> load data select (rsp | forward) -> WB register
                                  ib_lsu_seq: device, AMO, SC -----/   exc, retire fields
                                  ib_lsu_resv: reservation <--------- LR commit, SC, DMA

Ports used per operation:

========================  =================================================================
port                      used by
========================  =================================================================
``itcm_*``                loads from ITCM (read only)
``dtcm_*``                loads and LR from DTCM, the AMO locked read and write, the SC write
``dc_*``                  loads and LR from AXI memory (read only; uncached or exclusive
                          when non-cacheable, :doc:`dcache`)
``drain_*``               the store buffer's writes (ITCM, DTCM; AXI memory to the D-cache,
                          which writes a non-cacheable store as an uncached write)
``dcs_*``                 the D-cache's sequenced operations: AMO, SC, CBO and the FENCE.I
                          clean of AXI memory (exclusive accesses when non-cacheable)
``dev_*``                 loads and stores to the core-local, peripheral and AXI-device regions
========================  =================================================================

EX stage
--------

Address generation
~~~~~~~~~~~~~~~~~~

One adder: ``addr = ex_rs1_i + ex_uop_i.imm``. Its output goes directly (through one 2:1
multiplexer whose select comes from ME registers, see *Port multiplexing*) to the address of the
TCM and D-cache read ports, because the RAM samples the address at the end of EX. CBO
instructions use the same adder (their immediate is zero). Beside it a narrow add of the low
address bits alone (up to the D-cache's set index: bits 10 to 0 in channel, 12 to 0 in ftl)
gives the D-cache row address ``dc_row_addr_o`` (set index and 64-bit row, bits from 3 up), whose
carry chain ends at the set index; the same 2:1 multiplexer selects ME's address for it.

Region decode
~~~~~~~~~~~~~

Two decodes with ``ib_pkg::ib_region`` of the configuration:

* *base region* = ``ib_region(Cfg, ex_rs1_i)``, decoded from the base register in parallel with
  the adder. It alone selects the read port in EX (ITCM, DTCM or D-cache), so the request valid
  does not wait for the adder's carry chain. The request valids take it as the base register's
  hit in the ITCM, DTCM or AXI-memory window alone (``ib_lsu_eq`` on the bits above the window
  size): with the windows apart from each other and from the other regions (an elaboration
  check of ``ib_lsu_agu``), a window hit is the base region in ``ib_region``'s priority order.
* *address region* = ``ib_region(Cfg, addr)``, decoded from the adder output. It is used only
  for values registered into ME: the exception, the ME action, the region of the ME register and
  the "read is usable" flag.

When the two differ (the offset crossed a region boundary, rare), the read issued in EX is not
used: ME requests again on the port of the address region, or raises the access fault, or starts
the device access (ME confirms the region). An access to a region boundary therefore costs one
or two cycles more, never a wrong result. A TCM read issued so carries an address outside that
TCM's window; the TCM controller reads the row of the address's low bits, answers, and reports
no ECC error and writes nothing back for it (chapter "TCM controller and AXI4 slave port",
*Dropped data reads*). A load or LR whose exception is known from the two low address bits
(misaligned) or from the base region (an LR in the ITCM; LR has no offset) makes no EX read at
all. Stores and AMOs make no EX read (they access from the store-buffer drain and ME with the
address region); fetch decodes the region of each fetch address.

Alignment
~~~~~~~~~

Every access must be naturally aligned: a halfword needs ``addr[0] = 0``, a word
``addr[1:0] = 0``. LR, SC and AMOs are word accesses whatever ``mem_size`` says. CBO
instructions, FENCE and FENCE.I have no alignment check.

Exception and ME action
~~~~~~~~~~~~~~~~~~~~~~~

The exception (cause) and what ME does with the uop (its *action*, ``ib_lsu_kind_e``) are decided
in EX from the operation, the address region and the alignment, and registered. An exception
never makes a bus cycle. A misaligned address takes priority over an access fault.

====================  ================  ==================  =================================
operation             misaligned        address region      result
====================  ================  ==================  =================================
load (LB..LW, LBU,    load misaligned   none                load access fault
LHU)                                    ITCM, DTCM, AXI     action READ
                                        memory
                                        core-local,         action DEV
                                        peripheral, AXI
                                        device
store (SB, SH, SW)    store misaligned  none                store access fault
                                        ITCM, DTCM, AXI     action STORE (store buffer)
                                        memory
                                        device regions      action DEV
LR.W                  load misaligned   DTCM, AXI memory    action READ (reservation at
                                                            commit)
                                        any other           load access fault
SC.W                  store misaligned  DTCM, AXI memory    action SC
                                        any other           store access fault
AMO*.W                store misaligned  DTCM, AXI memory    action AMO
                                        any other           store access fault
FENCE, FENCE.I        -                 -                   action FENCE
CBO.CLEAN/FLUSH/      -                 none                store access fault
INVAL                                   AXI memory          action DCOP (D-cache sequenced
                                                            port)
                                        any other           no operation (action NONE)
====================  ================  ==================  =================================

``mtval`` of every LSU exception is the effective address ``addr`` (for CBO: ``rs1``, since the
immediate is zero). A uop that already carries an exception from fetch or decode
(``ex_uop_i.exc``) does nothing in the LSU (action NONE, no LSU exception).

PMP (:doc:`pmp`): in EX ``ib_pmp_match`` compares the AGU address with every entry in parallel
and the match vector is registered into ME with the uop (``me_pmp_match_q``, and
``me_pmp_chk_q`` when the uop has no exception from fetch, decode or EX). Also in EX
``ib_pmp_grant`` forms each entry's grant of the operation's permission (load and LR: R; store
and SC: W; AMO: R and W; CBO: R or W) with the effective privilege ``data_priv_i``
(``mstatus.MPP`` under MPRV), and the answer when no entry matches, from registered state and
the uop only; they are registered with the match vector (``me_pmp_grant_q``). In ME
``ib_pmp_sel`` picks the lowest matching entry's grant. Taking the grants in EX is exact: every
change of what they read (PMP registers, ``mseccfg``, ``mstatus.MPP``/``MPRV``, ``mnstatus``,
privilege, debug mode) refetches and so flushes EX and ME. A denied uop (``me_pmp_fault``) gets a load access fault (load,
LR) or a store/AMO access fault, after a misaligned-address exception and in place of an ECC or
bus error; it enters no store-buffer entry, its device, AMO or SC sequence does not start
(``live_i`` of the sequencer is held low) and ME completes a denied device access, AMO, SC or
cache-block operation in its second ME cycle (from the registered flag ``me_fault_q``, so that
the PMP permission of the ME address is not in front of the ME stall, the EX advance and the
D-cache read request of EX); a denied load completes
when its (already requested) TCM data arrives and its data is dropped. The ``user`` bit of the
ITCM, DTCM, D-cache and device requests is set when ``data_priv_i`` is U.

AXI memory goes to the D-cache: loads and LR read on ``dc_*`` (an LR with ``lock`` = 1),
stores enter the store buffer and drain to the D-cache, SC, AMOs and cache-block operations use
the sequenced port ``dcs_*`` (`Atomics on AXI memory`_). The D-cache decides in L1 whether the
address is cacheable (``dc_en``, the memory attribute regions): cacheable accesses are performed
in the line; non-cacheable ones take the uncached path (a read for the oldest uop, a posted
store, exclusive accesses for LR, SC and AMOs; :doc:`dcache`, "Uncached and device paths" and
"Exclusive accesses"). The ``err`` of a read's, an SC's or an AMO's answer is the access fault
of the table's operation, ``mtval`` = ``addr``; a drained store's B error is the data master's
imprecise fatal event. AXI device accesses are action DEV (`Device accesses (action DEV)`_).

A cache-block operation on AXI memory is performed by the D-cache on its line, also in an
attribute region (:doc:`dcache`, "Ports with the load-store unit" and "Memory attribute
regions"); in U-mode one that ``menvcfg`` forbids is not performed (action NONE, commit raises
illegal instruction) and ``cbo.inval`` with CBIE = 01 is performed as a flush. On the TCMs and
the device regions, which hold no cached data, it is a no-operation.

Read request in EX
~~~~~~~~~~~~~~~~~~

A load or LR in EX (``ex_valid_i``, no exception from fetch or decode, not in a flush cycle)
requests the port of its base region:

* ITCM: ``itcm_valid_o``; DTCM: ``dtcm_valid_o``: in every cycle the uop is in EX, whether or
  not EX advances (``ex_adv_i`` is not looked at), except while ME waits for the store-buffer
  drain and while the answer of an earlier read of the uop is kept (below);
* cacheable AXI memory: ``dc_valid_o``, only in the cycle EX advances into ME (``ex_adv_i``) and
  while fewer than two D-cache reads are outstanding; beside it ``dc_spec_o``, the same request
  without ``ex_adv_i`` and with the LSU's own ME stall (``me_stall_o``, which the EX advance
  needs) instead: the D-cache reads its arrays on it (chapter "D-cache", *Pipeline*), and it
  differs from ``dc_valid_o`` only while EX is held by the divider or the FPU;
* request: ``addr`` = the adder output (the 64-bit word is ``addr[31:3]``), ``we = 0``,
  ``be = 0``, ``wdata = 0``, ``lock = 0``; on the D-cache port ``lock = 1`` for an LR (the
  D-cache makes it an exclusive read when the address is non-cacheable; the TCM ports never see
  it).

A TCM read granted in a cycle in which EX does not advance is answered in the next cycle, and
the answer is kept (``ib_lsu_ld``: corrected data with its ECC flags; ``ib_lsu_port``: the kept
state): the uop makes no further request while the kept answer is current, and when EX advances
with it the kept answer is ME's data in the next cycle, with the same latency as a read granted
in the advance cycle. The kept answer is dropped, and the uop requests again, when the TCM
reports a write to the word since that read (``itcm_stale_i`` / ``dtcm_stale_i``, registered in
the TCM: chapter "TCM controller and AXI4 slave port", *Kept reads of the data port*), when the
port serves another access (an ME read or a DTCM sequence), when the answer found an ECC error
(below), and when the uop leaves EX. It is not used when, in the cycle EX advances, the port
serves another access (an AMO's write) or a drained store-buffer entry of the word leaves the
buffer (the cycle after its drain grant, *Store buffer*): that write may not be in the kept
data, and the entry is gone from the buffer when ME looks it up; the load then reads again from
ME. The kept word and port are registered with every EX request, so the late grant reaches only
the kept flags. The request masking uses registered terms only (the kept flag
and the TCMs' stale flags); the answer's error flags, which come late from the decoder, and
those grants reach only the kept registers and ME's flag. A TCM read has no side effect that must not be
repeated: it takes no lock (the locked read of an AMO is the sequencer's, from ME), it changes no
data, the reservation is set at WB, and its ECC check is cancelled when it is not used (below).
So a load held in EX reads an error-free word once per hold, whatever the hold's length:

* *Drain wait*: no EX TCM request while ME is known from registered state to wait for the
  store-buffer drain (``me_drain_wait``): a store with the buffer full, a load with a partial
  overlap, or a FENCE, FENCE.I, device access, AMO, SC or cache-block operation with the buffer
  not empty (their sequences start only with an empty buffer). ME stalls in all these cases, so
  EX cannot advance, and the drain does not have to win the bank through its starvation counter.
  A PMP denial in ME (which completes at once) is not looked at; that uop traps and the load in
  EX is flushed.
* *Held reads and ECC*: in the cycle after a read granted while EX holds the LSU tells the TCM
  (``itcm_rd_drop_o`` / ``dtcm_rd_drop_o``, from a register), and if that read found an error
  the TCM takes no action on its ECC check: no error event and no write-back of a corrected word
  (chapter "TCM controller and AXI4 slave port", *ECC recovery* and *Error events*); the LSU
  does not keep such an answer and reads again. An error in the word is then reported and
  corrected exactly once, by the read the uop uses (granted in the cycle EX advances, or from
  ME), as without the hold; a load that is flushed while held leaves the error to a later
  access or the scrubber. (Reporting the kept read's error at once would let an NMI on an
  uncorrectable error flush the load before its own precise trap, and the load would report the
  error again when it runs again.)
* The reads that remain (the first read of a hold, a read again after a write to the word, every
  other cycle while the word holds an ECC error) share the bank with the fetch (ITCM), the AXI
  slave, the drain and the scrubber under the TCM's priorities and starvation counters (chapter
  "TCM controller and AXI4 slave port"). ``dma_hold`` measures the DMA rate with loads held in
  EX behind divides and device loads.

The D-cache lookup stays tied to the EX advance: the D-cache looks a read up in the cycle after
its grant while its uop is in ME, and a miss allocates an MSHR and starts a refill, so a lookup
repeated every cycle of a hold would not be free there. Only its array read is made ahead, on
``dc_spec_o``: no lookup or ME uop sees its data, but while a load waits in EX behind the
divider or the FPU its speculative read holds the D-cache's walk step, sequenced port and drain
for that stall (chapter "D-cache", *Pipeline*, L0).

No request is made for the base regions none and device. The request is made without knowing
the alignment or the address region; a read that turns out unusable (misaligned, exception,
address region different from the base region) is answered and dropped. A load that is killed
after EX (the younger slot behind a mispredicted branch, ``me_valid_i`` low in ME) is also only
answered and dropped.

Store data
~~~~~~~~~~

The store data (and the SC and AMO operand) is ``ex_rs2_i`` replicated over the 32-bit word:
byte ``{4{rs2[7:0]}}``, halfword ``{2{rs2[15:0]}}``, word ``rs2``; the byte lanes of the
access in the word, ``be4 = size mask << addr[1:0]``, select the bytes that count. Both are
registered into ME.

ME stage
--------

ME holds one memory uop (``me_valid_i`` says whether it is still valid). It completes in the
first cycle in which its action's condition below holds; until then ``me_stall_o`` is high.

============  ==================================================================================
action        ME completes when
============  ==================================================================================
exception     at once (the exception is passed to WB)
NONE          at once
READ          the read data is usable in this cycle (below)
STORE         the store buffer is not full (the entry is written when ME advances)
DEV           the device response arrives
AMO, SC       the sequencer has finished (``ib_lsu_seq`` in its done state)
FENCE         the store buffer is empty and every store drained to the D-cache is performed
              (``dc_wr_idle_i``: its line written unique, or its B received; FENCE and
              FENCE.I). A TCM load right behind it
              may read its word while the FENCE waits for the B (EX reads pause only while the
              buffer drains); its kept data is replaced when the word is written before the
              load leaves EX, so it returns the word as memory holds it after the B
              (``make test-top-<cfg>-dc_fence_local``)
============  ==================================================================================

Loads (action READ)
~~~~~~~~~~~~~~~~~~~

Sources of the data, checked every cycle in ME from registered state:

* *TCM response*: a TCM answers exactly one cycle after the grant. A flag registered in the
  grant cycle ("the response of the next cycle is for the uop in ME and usable") marks the cycle
  in which ``itcm_rsp_i``/``dtcm_rsp_i`` carries the data; it is set for a read granted in EX
  whose base region equals its address region and that has no exception, and for a read granted
  in ME. The DTCM grant comes last in its cycle (``dtcm_gnt_i`` at 94 %): it only sets one flop
  in ``ib_lsu_port``, and the flag of a DTCM read is that flop and the grant cycle's request,
  registered beside it ("the DTCM request was such a read"); so are the kept-read flags below,
  registered for both outcomes of the DTCM grant and selected by the registered grant.
* *D-cache response*: in order, one or more cycles after the grant. The LSU counts outstanding
  D-cache reads (at most two) and those whose response is to be dropped (reads of uops that left
  ME or were flushed, and unusable reads); a response is for the uop in ME when no drop is
  pending and the uop has a read outstanding. It is usable unless the read is stale (below).
* *Forwarding*: the store-buffer lookup of the 64-bit word ``me_addr[31:3]`` (below). The load's
  bytes are the ``be4`` lanes in the 32-bit half ``me_addr[2]``.

Decision in a cycle:

#. *Full coverage*: every byte of the load is covered by some valid store-buffer entry
   (speculative or committed). The data is the byte-wise merge, each byte from the youngest entry
   that writes it. Memory data is not needed; a response arriving now or later is dropped.
#. *Partial overlap*: some byte of the load is covered, another is not. ME stalls, without a
   read request, until no entry overlaps the load (the overlapping entries have drained); a
   response arriving meanwhile is dropped, since it may precede the drain. Then the read is
   requested again.
#. *No overlap*: the memory data of a usable response in this cycle is used. Without one, and
   without a read outstanding for this uop, ME requests the read again from the registered
   address on the port of the address region (``me_addr``), and keeps requesting until granted.

Memory data: the 32-bit half ``addr[2]`` of ``rdata`` (already corrected by the TCM or the
D-cache). An uncorrectable error in that half (``uncorr[addr[2]]``) or ``err`` gives a load
access fault (``mtval`` = address); single-bit errors (``corr``) are corrected data and are
simply used (their scrub and logging are done by the TCM and the fault collector). An error in
the other half is ignored by the load. Forwarded data carries no error.

Why the lookup in the cycle of the data is enough for a TCM: entries leave the buffer only by
draining, in the cycle after their drain grant, and a drain write and a load read of the same
64-bit word are never granted in the same cycle (one access per TCM bank per cycle). So a read
granted in cycle ``t`` sees every entry whose drain was granted before ``t``, and the entries
still in the buffer when its data arrives in ``t+1`` include every one it may have missed (an
entry granted in ``t``, still visible, is of another word or was written before the read). No entry
is added while a load is in ME (only the uop in ME
pushes).

A D-cache read answers one or more cycles after its grant, so an entry can drain between the
grant and the data: it is then neither in the read data nor in the buffer. While the ME load has
a D-cache read outstanding, every drained entry that writes one of the load's bytes marks that
read *stale* when it leaves the buffer (the cycle after its grant, from a register); the response
of a stale read is dropped and the read is requested again
(it then sees the drained data). The D-cache must not grant a drain write and a load read of the
same 64-bit word in the same cycle, and a load granted after a drain write must see it.

Stores (action STORE)
~~~~~~~~~~~~~~~~~~~~~

In the cycle ME advances with a store (and no flush), the store enters the store buffer as a
speculative entry: word address ``addr[31:3]``, byte enables ``be4`` in the half ``addr[2]``, the
replicated data in both halves. If the buffer is full (registered count), ME stalls; a drain in
that cycle frees an entry for the next cycle. Stores to device regions do not use the buffer.

Device accesses (action DEV)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Loads and stores to the core-local registers, the peripheral port and the AXI device region:

#. ME waits until ``me_oldest_i`` (no older instruction is uncommitted) and the store buffer is
   empty, outside a flush cycle.
#. In that cycle ``dev_valid_o`` is raised with ``dev_req_o`` = {``addr``, ``we`` (store),
   ``be`` = ``be4``, ``wdata`` = lane-aligned data}. From then on the access is not flushable:
   valid and payload are held until ``dev_ready_i``.
#. ME waits for ``dev_rsp_valid_i`` (one or more cycles after the handshake) and completes in
   that cycle with ``rdata`` (loads) and ``err``. ``dev_rsp_valid_i`` must come from a register
   (``ib_dev_bridge`` registers it), as it feeds ``me_stall_o``.

``err`` gives a load access fault for a load and a store access fault for a store
(``mtval`` = address). ``wb_noint_o`` is high while the access is in WB. One access is
outstanding at a time.

AMO (action AMO, DTCM only)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequencer states, one cycle each unless waiting for a grant:

================  ===============================================================================
state             work
================  ===============================================================================
idle              wait for ``me_oldest_i``, an empty store buffer and every store drained to the
                  D-cache performed (``dc_wr_idle_i``), outside a flush cycle; then request the
                  locked read: ``dtcm_valid_o`` with ``we = 0``, ``lock = 1``; the state
                  register goes to the locked-read state, and a grant, registered, selects the
                  read response in the next cycle (below)
locked read       request the locked read again until granted, only while ``me_oldest_i``
                  (withdrawn while an interrupt is requested and on a flush)
read response     the DTCM answers: capture the old 32-bit word of half ``addr[2]`` and its
                  ``uncorr`` flag; uncorrectable -> unlock, else compute
compute           ``new = amo(old, rs2)`` into a register (``ib_amo_alu``: swap, add, xor, and,
                  or, min, max, minu, maxu)
write             ``dtcm_valid_o`` with ``we = 1``, ``lock = 0``, ``be`` = the four bytes of half
                  ``addr[2]`` (a full half, so no read-modify-write), ``wdata = {new, new}``;
                  granted -> done
unlock            uncorrectable old word: a read with ``lock = 0`` releases the bank (its
                  response is ignored); granted -> done with a store/AMO access fault, nothing
                  written
done              ME completes; result = old word
================  ===============================================================================

The DTCM grant comes last in its cycle (the bank arbitration behind the core's EX request), so
the sequencer takes it into one flop, as the store buffer takes its drain grant: the state
register holds the state without the grant (the locked read, write, unlock or SC write state
that made the request), and in the next cycle the registered grant selects the state the grant
leads to (read response, done, or idle for an orphaned unlock). In that cycle the sequencer is
already in that state, so the granted request is not presented again and every request,
state and result is in the same cycle as with the grant taken in its own cycle; the cycle
counts of the table above are unchanged. The performed flag of a granted locked read or SC
write is formed the same way.

The TCM keeps the bank locked from the locked read to core A's next access, so the read and the
write are atomic against the AXI slave, the drain and the scrubber. Once the locked read is
granted, the sequence completes even if the uop were flushed (an orphaned sequence unlocks
instead of writing and holds ``me_stall_o`` until done; the core never flushes an oldest uop in
ME, and an assertion checks it). An AMO takes five ME cycles without waits. ``wb_noint_o`` is high
in WB. The AMO waits for every older store to be performed (an empty store buffer, whose TCM
stores are then written, and ``dc_wr_idle_i``, as FENCE) rather than for "no entry to this
word", so that the release ordering of ``.rl`` holds without decoding ``aq``/``rl``, also
against a store to AXI memory still held in the D-cache.

LR and SC
~~~~~~~~~

LR.W is a load (action READ) from DTCM; its reservation is set when it commits (below). SC.W:

#. ME waits for ``me_oldest_i``, an empty store buffer and ``dc_wr_idle_i``, as the AMO (outside
   a flush cycle).
#. If the reservation is valid, its granule is the SC's granule and no DMA write into that
   granule is reported in this cycle: ``dtcm_valid_o`` with the write (``we = 1``, ``lock = 0``,
   the four bytes of half ``addr[2]``, ``wdata = {rs2, rs2}``), repeated until granted while
   ``me_oldest_i`` holds (withdrawn while an interrupt is requested and on a flush); the SC
   succeeds (result 0) in the grant cycle. If the check fails in any cycle before the grant, the
   SC fails (result 1) and nothing is written.
#. Either way the reservation is cleared; ME completes in the next cycle. A failed check clears
   it in its cycle; a granted write in the next one, from the registered grant (below), the
   cycle in which ME completes: no reservation check and no LR commit fall in that cycle (the SC
   holds ME), so the reservation is the same for every later access.

The SC writes the DTCM directly rather than through the store buffer: the check and the write
happen in the same cycle, so a DMA write into the granule that the TCM granted before the SC's
write (reported by the AXI slave in the cycle after its grant, ``dma_wr_valid_i``) always makes
the SC fail. ``wb_noint_o`` is high in WB for a successful SC.

The reservation check of a DTCM SC (``ib_lsu_resv.sc_ok_tcm_o``) leaves out the D-cache eviction
term, which the check of an SC on AXI memory (through the D-cache) includes: the D-cache holds
only AXI memory lines, so an eviction never hits a DTCM granule (an assertion in
``ib_lsu_resv`` checks that every eviction is in AXI memory), and the two checks agree for every
DTCM SC.

D-cache evictions. The D-cache's eviction pulse (``dc_evict_valid_i``, address, set-only flag)
is combinational from its lookup (the victim's tag); ``ib_lsu_resv`` registers it first and
compares the registered eviction with the reservation, with the granule of the LR in ME and in
WB, and with the SC's granule. An eviction in cycle t therefore clears the reservation at the
end of t+1, and an SC checked in t+1 counts the registered eviction itself; an SC that starts
in cycle t does not see the eviction of t, but its own lookup in the D-cache comes after it
(granted in t or later, looked up in the next cycle, with the valid state of t's update
applied) and finds the line gone, and the D-cache fails an SC that misses outside an MSHR
(nothing younger reads the D-cache while the SC is the oldest uop in ME and holds it, so no
refill brings the line back before). So no path runs from the D-cache lookup into the SC
request, the no-interrupt flag or the interrupt decision of commit (the flag comes from the
sequencers' registered state, see *No-interrupt flag*).

Reservation
~~~~~~~~~~~

One reservation: a valid bit and the 32-byte granule ``addr[31:5]``.

* Replaced by an LR that commits (``wb_commit_i``) without exception: the granule becomes the
  LR's, valid unless a DMA write into that granule was reported while the LR was in ME or WB (its
  read may then be older than the DMA write: the reservation is invalid and the SC will fail,
  which the ISA allows). Either way an older reservation is gone.
* Cleared by every SC (success or failure), by ``resv_clear_i`` (trap, MRET, MNRET) and by
  ``dma_wr_valid_i`` when ``dma_wr_i.addr[31:5]`` equals the granule. A clear in the same cycle
  as a set wins.
* Cleared by a D-cache eviction of its line (one cycle after the eviction, see above); an
  eviction while the LR is in ME or WB invalidates the reservation it sets. An eviction in the
  cycle before the LR entered ME is counted as one while it is in ME (the registered eviction
  compares with the ME granule), which can only fail an SC that could have succeeded.

Atomics on AXI memory
~~~~~~~~~~~~~~~~~~~~~

LR.W, SC.W and AMOs to AXI memory go to the D-cache whatever ``dc_en`` (there is no access fault
for a disabled cache): LR as a read on ``dc_*`` with ``lock = 1``, SC and AMO on the sequenced
port ``dcs_*`` (oldest instruction, store buffer empty and every drained store performed,
``dc_wr_idle_i``: so the release ordering of ``.rl`` holds also against a store still held in
an MSHR; performed by the lookup of a grant, or refused with ``again`` and requested again, see
*No-interrupt flag*). The D-cache
decides in its L1 from the registered address whether the address is cacheable (``dc_en`` and
the memory attribute regions): cacheable ones are performed in the line as before; non-cacheable
ones are AXI exclusive accesses of the uncached path (:doc:`dcache`, "Exclusive accesses"). The
LSU does not decode the attribute regions, so its EX address path is unchanged. The
reservation rules below apply to both: an LR sets the reservation at commit, an SC is sent only
while the reservation holds (else it fails at once, no bus access) and clears it; an SC answered
``OKAY`` by the slave fails (rd = 1). An access fault of the exclusive accesses (an exclusive
read answered ``OKAY``, ``SLVERR``, ``DECERR``, timeout, an AMO's exhausted retry limit) is the
``err`` of the answer: load access fault for LR, store/AMO access fault for SC and AMO,
``mtval`` = the address.

FENCE, FENCE.I
~~~~~~~~~~~~~~

Both wait in ME until the store buffer is empty (a store in WB has its speculative entry in the
buffer, so it is included) and the D-cache reports every store drained to it performed
(``dc_wr_idle_i``, registered: an uncached store to AXI memory with the cache disabled is
released from the drain at its AW/W handshake and counts until its B; a store to the cache
counts while it waits for its replay or is held in an MSHR's overlay, a store miss or a store
merged into a load miss's refill, until the MSHR has written its line unique). So in the
cluster a store before a FENCE RW,RW is visible to the other core before any access after it
(``make test-cluster-channel-cl_sb_miss``). Device accesses are non-posted and complete in
ME, and loads complete in ME, so this is the whole ordering work; a B error found meanwhile
stays the data master's imprecise fatal event. The I-cache invalidation and refetch of
FENCE.I are done at commit by the core; before that, ME completes a FENCE.I only once its
whole-cache clean (``DCS_CLEAN_ALL`` on the sequenced port, ``ib_lsu_dcseq``) is done, so every
dirty D-cache line is in memory before the refetch (:doc:`dcache`, "Ports with the load-store
unit").

No-interrupt flag
~~~~~~~~~~~~~~~~~

``me_noint_o`` tells commit that the uop in ME has an access under way that must complete: with
WB empty commit takes an interrupt (or NMI, or debug halt) only while it is low, and the redirect
flushes ME in the next cycle. It is the OR of the two sequencers' flags, each from registered
state only (no grant, lookup result or reservation check in front of commit's decision):

* ``ib_lsu_seq``: high from the cycle after the device request is taken, or the AMO's locked read
  or the SC's write is granted, until the sequence is done and ME completes; low while idle and
  in the two retry states (locked read, SC write requested again).
* ``ib_lsu_dcseq``: high from the cycle after the grant on the sequenced port until the answer,
  and, for an AMO or SC, in the done state until ME completes; low while idle, while the request
  waits for its grant, and for a cache-block operation or FENCE.I that is done (FENCE.I may still
  wait for posted B responses).

Every request of a sequence (the first one, a device request, a DTCM access requested again, a
request on the sequenced port waiting for its grant or requested again after ``again``) is
presented only while ``me_oldest_i`` is high, and ``me_oldest_i`` is low while an interrupt, NMI
or halt is requested. So no access is granted in a cycle in which commit may take an interrupt
while the flag is low (an assertion in each sequencer and the proof of ``ib_lsu_seq`` check it),
and a granted access is never flushed: the SC writes once, the AMO is not orphaned
(``ib_lsu_dcseq`` has no exit on a flush while it waits for the answer; its assertion
``a_no_flush_performed`` checks that none comes). A request that waits for its grant is
withdrawn while an interrupt is requested (the interrupt's flush follows); it is presented again
after the handler. The device request is the exception: its valid is held until ready (the flag
is high from its start).

The D-cache answers a granted operation from its lookup within four cycles (:doc:`dcache`,
sequenced port): performed, or ``again`` when it first needs a refill, a write-back, the FENCE.I
walk or a busy line to end. On ``again`` the sequencer goes back to requesting, so an AMO on a
missing line, a CBO of a dirty line or a FENCE.I with dirty lines hold interrupts for at most
those four cycles per grant; the refill, write-back or walk goes on in the cache, and the
instruction (executed again after a handler) is performed by a later lookup. On non-cacheable
memory an SC is an exclusive write once granted and holds interrupts until its answer (its B);
an AMO's grant starts its exclusive read and is answered ``again``, and the grant of the same
request once the read is answered issues the exclusive write, which holds interrupts until its
B; a failed write with retries left is answered ``again`` with the next read started. An LR on
non-cacheable memory is an uncached read (flushable: its answer is dropped, the LR executed
again).

Port multiplexing
~~~~~~~~~~~~~~~~~

Each read port carries either the EX request or an ME request (read again, AMO, SC). ME has
priority: its requests occur only while ME stalls, when EX does not advance, and the EX request
is additionally masked when ME owns the port. The address multiplexer's select is "ME owns the
port", derived from ME registers only (the ME action, the address region, the registered
response flags and the store-buffer lookup), so the adder reaches the RAM address through one
2:1 multiplexer with an early select.

Store buffer
------------

``Cfg.SbEntries`` entries (4 in ftl, 2 in channel) of flops, kept in age order: entry 0 is the
oldest, a drain shifts all entries down by one, a new entry is written behind the youngest. The
drain grant comes late in the cycle (the TCM bank arbitration behind the core's own EX request),
so it only sets one flop (``leave_q``): the granted entry leaves in the next cycle, at whose end
the entries shift; in that cycle the counts, the commit, the flush and the drain port already
leave it out (the port presents the entry behind it), and the forwarding lookup still sees it
(its data is in the TCM as well).
Each entry holds a valid bit, a committed bit, the word address ``[31:3]``, eight byte enables and
64 data bits.

Entry states:

================  ==========================================  ==============================
state             entered                                     left
================  ==========================================  ==============================
free              reset, the cycle after its drain grant,     push in ME
                  flush of a speculative entry
speculative       a store leaves ME for WB                    commit -> committed; flush ->
                                                              free
committed         the store commits in WB (``wb_commit_i``)   drain grant -> free (next
                                                              cycle)
================  ==========================================  ==============================

* Commit: when the uop in WB owns an entry and commits, the oldest speculative entry becomes
  committed (speculative entries are the youngest, in program order, so it is that uop's entry).
* Flush: ``flush_i``, or a WB uop that owns an entry and does not commit (it was killed by an
  older slot's trap or an interrupt), frees every speculative entry; a store leaving ME in the
  same cycle does not enter. Committed entries are never flushed.
* Drain: the oldest entry, when committed, is presented on the drain port
  (``drain_valid_o``, ``drain_req_o`` = {``addr`` = word address, ``we = 1``, ``be``, ``wdata``,
  ``lock = 0``}) and leaves in the cycle after ``drain_gnt_i``. ``drain_valid_o`` and the
  request come from flops through one multiplexer selected by ``leave_q`` (entry 1 while entry 0
  leaves), so one entry drains per cycle. The drain is in order, one write of a 64-bit word per
  grant; ``ib_top`` routes it by
  address to ITCM, DTCM or the D-cache. A partial half becomes a read-modify-write in the TCM.
* ``sb_empty_o``: no valid entry (speculative entries count).

Forwarding lookup: for each byte lane of the 64-bit word, the youngest valid entry whose word
address equals the lookup address and whose byte enable is set supplies the byte; the lane is
*covered* when there is one. This is a parallel compare of all entries and a priority select per
byte, no search.

At most one speculative entry exists at the end of a cycle: the one of the store in WB, which
commits or is freed in that cycle; a store leaving ME in a cycle in which the WB store does not
commit does not enter.

Write-back stage
----------------

The WB register is loaded when ME advances with a valid uop. Outputs (all from the WB register,
gated by its valid bit):

* ``wb_result_o``: loads and LR: the 32-bit word shifted right by ``8 * addr[1:0]``, then the
  byte or halfword sign-extended (LB, LH) or zero-extended (LBU, LHU) (``ib_lsu_align``); SC:
  0 on success, 1 on failure; AMO: the old word. Zero for other operations.
* ``wb_exc_o``, ``wb_exc_cause_o``, ``wb_exc_tval_o``: the exception from EX or ME.
* ``wb_noint_o``: a device access, an AMO or a successful SC was performed in ME.
* Retirement fields (``ib_retire_t``): ``wb_mem_valid_o`` for a load, LR, store, device access,
  AMO and successful SC without exception (zero for FENCE, FENCE.I, CBO and a failed SC);
  ``wb_mem_we_o`` for stores, AMOs and SC; ``wb_mem_addr_o`` = the effective address;
  ``wb_mem_be_o`` = the byte lanes of the 32-bit word at ``addr & ~3`` (``4'hf`` for LR, SC,
  AMO); ``wb_mem_wdata_o`` = the lane-aligned store data (AMO: the new value); ``wb_mem_rdata_o``
  = the lane-aligned word as read (loads, LR, device loads; AMO: the old value). Bytes outside
  ``wb_mem_be_o`` are zero in both data fields; ``wb_mem_rdata_o`` is zero for stores and SC,
  ``wb_mem_wdata_o`` zero for loads.

Store commit and the reservation set happen in WB as described above.

Exceptions
----------

=====================  ===========================================================  ===========
cause                  raised by                                                    stage found
=====================  ===========================================================  ===========
load misaligned (4)    misaligned load or LR                                        EX
load access (5)        load to an unmapped address; LR outside DTCM; uncorrectable  EX; ME
                       ECC or ``err`` on the load's data; device load error
store misaligned (6)   misaligned store, SC or AMO                                  EX
store access (7)       store to an unmapped address; SC or AMO outside DTCM; CBO    EX; ME
                       to an unmapped address; device store error; uncorrectable
                       ECC on the AMO's read
=====================  ===========================================================  ===========

``mtval`` = the effective address in every case. Exceptions found in EX are registered into ME
and passed on; those found in ME are registered into WB.

Stall conditions
----------------

``me_stall_o`` is high while ME holds a valid uop (``me_valid_i``) whose condition in the ME
table does not hold, and while the sequencer is in an unflushable state. It is built from
registers (the ME register, the response flags, the store buffer's count and entries, the
sequencer state) and these inputs: ``me_valid_i``, ``flush_i``, ``dev_rsp_valid_i`` (registered
in ``ib_dev_bridge``) and ``dc_rsp_valid_i``. The D-cache's answer valid comes late (its tag
compare and the cacheability of the ME address): the stall is formed for both outcomes, a
D-cache answer in this cycle or none (the load's completion ``ok_dc_o`` / ``ok_nodc_o`` of
``ib_lsu_ld``, from registered terms), and ``dc_rsp_valid_i`` selects one in the last gate
(``ib_late_mux``, a 2:1 multiplexer that synthesis keeps as a module of its own, so that logic
optimization does not merge the select into the two cones). It never depends on the EX adder,
``ex_*`` inputs, ``me_oldest_i`` (a sequence starts in one cycle and completes in a later one)
or a grant.

Cycle costs seen in ME (no competing traffic):

==================================  ==========================================================
case                                ME cycles
==================================  ==========================================================
load, TCM, granted in EX            1 (load-use distance one bubble, by the core)
load, forwarded                     1
load, read again in ME              2 (request, data), plus each lost grant
load, partial overlap               until the overlapping entries drain, then 2
store                               1 (plus the cycles the buffer is full)
device access                       1 + request wait + response latency (with
                                    ``ib_dev_bridge`` and a next-cycle peripheral: 4)
AMO                                 5
SC                                  2
FENCE, FENCE.I                      until the store buffer is empty and every drained store is
                                    performed
==================================  ==========================================================

Timing
------

* ``ex_rs1_i`` (forwarded) -> adder -> 2:1 multiplexer -> TCM/D-cache RAM address. The request
  valid comes from the base-region decode of ``ex_rs1_i``, in parallel with the adder. Synthesis
  does not know the late arrival of ``ex_rs1_i`` (logic optimization sees every input at the
  clock edge) and maps what it takes for off the critical path as area-saving chains; the RTL
  therefore fixes the structure of these paths: the adders (``ib_lsu_add``: the address of the
  decode and the ME register, a copy for the request ports' multiplexers and the narrow add of
  the D-cache row, each a module of its own with its own loads) are carry trees with kept levels,
  the window hits balanced compares with kept levels (``ib_lsu_eq``), and each request valid
  (``itcm_valid_o``, ``dtcm_valid_o``, ``dc_spec_o``) is ``ib_lsu_late_or``: the valid without an
  EX read, or the window hit and the EX read's term. The term is a table of four entries from
  registers and the uop (kept nets), one for each value of ``ex_rs1_i[1:0]`` (the misalignment
  that the offset's low bits give with it), selected by those two bits; so neither the sum nor
  the region encoding is on the path of a valid. ``dc_valid_o`` takes ``ex_adv_i`` the same way
  (the term behind the AXI-memory hit). ``dcs_valid_o`` takes the DMA write's hit of the
  reservation (the DMA address compare, ``ib_lsu_eq``) as its last gate. Figures: chapter
  "Implementation", unit constraints.
* adder -> address-region decode, alignment, exception, ME action -> ME register (the adder and a
  few gates).
* TCM response (RAM, SECDED correction) -> half select -> forwarding multiplexer -> WB register.
  The forwarding selects are computed from registers.
* WB register -> alignment and extension -> ``wb_result_o`` (one 4:1 byte multiplexer and the
  extension; the register-file write and forwarding follow in the core).
* The TCM read request valid does not depend on ``ex_adv_i`` (so not on ``me_stall_o``, the
  D-cache response valid or the device response): ``ex_valid_i``, the uop, the base-region decode
  of ``ex_rs1_i``, the port ownership of ME and ``me_drain_wait``, all from registers or the
  forwarded operand. The TCM grant, which follows it through the bank
  arbitration, enters only registers: the ITCM grant the response and kept-read flag registers
  (with ``ex_adv_i``), the DTCM grant (at 94 %) one flop, from which the response and kept-read
  flags and the sequencer's state take it in the next cycle. So no path runs from the ME stall
  network through the TCM arbitration into the AXI slave or the fetch unit.
* Store-buffer compare (registered ME address against registered entries) -> ``me_stall_o`` ->
  the core's ``ex_adv`` -> ``ex_adv_i`` -> D-cache read request valid -> D-cache grant. The
  D-cache grant is computed from the D-cache's own registers.
* The AMO computation has its own cycle between the read response and the write, so neither the
  RAM output nor the TCM's encoder sees the AMO adder in the same cycle.

Requirements on the neighbouring units
--------------------------------------

* Core: ``ex_adv_i`` and ``me_adv_i`` low while ``me_stall_o`` is high (``me_adv = !me_stall``);
  ``me_oldest_i`` high only when no older instruction is uncommitted, and low in every cycle in
  which commit may take an interrupt, NMI or debug halt (one is requested); with WB empty an
  interrupt is taken before the uop in ME only while ``me_noint_o`` is low, and an oldest uop in
  ME is flushed only by such an interrupt.
* TCM: responses exactly one cycle after a granted read; one access per bank per cycle; an access
  granted after a write's grant sees the write; the lock of an AMO's read held until core A's next
  access. AXI slave: ``dma_wr_valid_i`` in the cycle after the TCM granted the write.
* D-cache (the ``dc_*`` port): in-order responses; a load granted after a drain write sees it,
  and a drain write and a load of the same 64-bit word are not granted in the same cycle; an
  early ``dc_rsp_valid_i``.
* ``ib_top``: a drain to a region without a target must still be granted (so the buffer cannot
  block).

Parameters
----------

``ib_lsu`` passes its ``Cfg`` to every sub-module that is a unit (``ib_lsu_agu``,
``ib_lsu_ld``, ``ib_lsu_seq``, ``ib_lsu_resv``, ``ib_store_buffer``, ``ib_lsu_wb``);
``ib_lsu_align`` and ``ib_amo_alu`` are leaf datapath functions that use no configuration field
and take no ``Cfg`` (their headers say so). ``Cfg`` fields used: ``SbEntries`` (1 to 8),
``ItcmBase``, ``ItcmBytes``, ``DtcmBase``, ``DtcmBytes``, ``LocalBase``, ``PeriphBase``,
``AxiDevBase``, ``AxiMemBase`` (through ``ib_region``). Checked at elaboration: ``SbEntries`` in
range, TCM sizes powers of two, bases aligned to the region sizes. Type parameters
``tcm_req_t``, ``mem_rsp_t``, ``dev_req_t``, ``dev_rsp_t`` (defaults the ``ib_pkg`` structs).

Assertions
----------

At the end of the modules (simulation only):

* store buffer: no push when full; valid and committed bits contiguous from entry 0, committed
  only on valid entries; the drain presents only a valid committed entry; entries drain in the
  order they were pushed (sequence numbers kept in simulation); no commit without a speculative
  entry;
* device port: valid and payload stable until ready; no request while a response is outstanding;
  no response without an outstanding request;
* TCM ports: a response only in the cycle after a granted read; the AMO's write or unlock follows
  its locked read as the next DTCM access; no flush while the sequencer is in an unflushable state;
* D-cache port: at most two reads outstanding, no response without an outstanding read;
* core contract: EX and ME do not advance while ``me_stall_o`` is high; ME advances when a valid
  uop does not stall;
* WB: a committing store to memory owns a store-buffer entry and only a store owns one; a
  reported access has byte lanes;
* combinational blocks (immediate assertions in ``always_comb``, checked when the inputs are
  known): ``ib_lsu_agu``: an access's byte lanes are one naturally aligned byte, halfword or word,
  an exception has no ME action and a load/store misaligned or access-fault cause, AMO and SC
  are word accesses to DTCM, an access never targets an unmapped address; ``ib_lsu_align``: the
  result holds the bytes at the offset, extended with the sign bit or zeros; ``ib_amo_alu``: swap,
  add and the logic operations equal the language's operators, a minimum or maximum is one of
  the operands and lies on the correct side of both.

What was run
------------

Verilator ``--lint-only -Wall`` and slang on ``ib_top`` (which holds ``ib_lsu``) in both
configurations, the Verible format check, and the Yosys ``read_slang`` elaboration of ``ib_top``
(no latch, ``check -assert``). The unit has no committed testbench of its own; it is tested at
the top level (``make test-top-ftl test-top-channel``, see :doc:`testplan`) with its assertions
on.
Simulation checks made during development (not committed) are not listed here.
