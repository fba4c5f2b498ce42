Coherent L1 interface
=====================

The memory side of the I-cache and the D-cache is one interface, the same in a single core and
in the two-core cluster. In ``ib_top`` (and ``ib_top_ls``) a bridge per cache turns it into the
AXI4 instruction and data masters; in ``ib_cluster`` both cores' caches connect to the shared
L2 (``ib_l2``). This chapter defines the interface: its channels, transactions, line states,
ordering and deadlock rules and the races each side handles. Encodings are in
``rtl/pkg/ib_coh_pkg.sv``, payload structs in the macros of ``rtl/pkg/ib_coh_typedef.svh``
(type parameters of the units, as the AXI channels).

Status: the D-cache side speaks the interface: ``ib_dcache_l1`` (the D-cache, its MSHRs,
write-back buffer and uncached and device path) has the six channels of the port list below, and
``ib_dcoh_axi_bridge`` turns them into the AXI4 data master. Both sit in ``ib_dside``, which
``ib_cpu`` (in ``ib_complex``) instances where the data master was, so ``ib_top``, ``ib_top_ls`` and their
lockstep comparison keep their ports. ``ib_cluster`` will instance ``ib_dcache_l1`` without the
bridge and connect its coherent side to the L2. The I-side speaks it too: ``ib_icache_l1``
(the I-cache) has the request and response channels (no snoop, no acknowledge: it issues only
ReadOnce and ReadNoSnoop), and ``ib_icoh_axi_bridge`` turns them into the AXI4 instruction
master; both sit in ``ib_iside``, whose ports are unchanged (I-side ports below). ``ib_l2``
(:doc:`l2`) is tested alone (``make test-l2``); ``ib_cluster`` (:doc:`cluster`) connects both
cores' caches to it, each complex built with ``InCluster`` so that the L1s' coherent channels
are its ports and no AXI bridge is built.

What the D-side L1 does (``ib_dcache_l1``): its lines hold the four MESI states. A load miss
asks ReadShared and installs the granted state (Shared, Exclusive, or Modified: installed
dirty); a store, AMO or LR miss asks ReadUnique; a store, SC or AMO to a Shared line, and an LR
that hits one when an MSHR is free, ask CleanUnique from an MSHR that reserves the line's way
(a completion makes the line unique; data, when a snoop took the line meanwhile, fill it as a
ReadUnique, and an SC waiting for that upgrade then fails); stores merged into a ReadShared
that is granted Shared wait in the MSHR, which installs the line Shared and then asks
CleanUnique for it. An upgrade answered with an error leaves the line Shared: an SC waiting for
it fails, an AMO takes an access fault, and a store waiting for it is dropped, reported by the
answer's memory-side event with class fatal, as a store merged into a failed refill (stores held
in the MSHR of a ReadShared granted Shared are lost so too); none asks again, so an L2 that
answers every upgrade of a line with an error keeps nothing waiting. A completion acknowledge
follows every ReadShared, ReadUnique and CleanUnique once the engine has installed it (or
dropped it on an error). Dirty victims and cleaned or flushed dirty lines leave by WriteBack; every other
line that leaves the cache with its address known (a clean or Shared victim, a flushed clean
line, an invalidated line, dirty or clean) sends an Evict from the evict line of the buffer,
and the operation that drops it waits for the evict line (a clean line with a double-bit error
stays in the cache while the evict line is busy); only a line invalidated for a tag parity
error (its address lost) leaves without an Evict. Uncached and device accesses are ReadNoSnoop
and WriteNoSnoop. The snoop port (``ib_dcache_snoop``) takes one snoop at a time into the
lookup pipeline, ahead of the core's requests: a dirty line is copied into the snoop line and
returned with data, a clean one answers was-present without data, a line in a write-back line
is answered from that line (once a to-Invalid has taken its data there, a later snoop of it
answers was-present clear), a line whose Evict is on its way or that is only an outstanding
miss answers was-present clear. A to-Invalid drops the line from the cache (the evict pulse
clears a reservation on it); a to-Shared keeps it Shared, clean, and sends no Evict.

Channels
--------

Six channels, each with ``valid`` and ``ready``; a payload is held until ``ready``.

==============  ==========  ===============================================================
channel         direction   payload
==============  ==========  ===============================================================
request         L1 to L2    operation, requester ID, address, beats (``len``), size, wrap,
                            AxCACHE, user (U-mode access)
request data    L1 to L2    data, byte strobes, last: the beats of WriteBack and the
                            WriteNoSnoop variants, in the order of their requests
response        L2 to L1    kind (data beat or completion), requester ID, data, last,
                            status (AXI encodings OKAY, EXOKAY, SLVERR, DECERR), grant
snoop           L2 to L1    operation (to Shared, to Invalid), snoop ID, line address
snoop response  L1 to L2    snoop ID, was present, data valid, data, last
completion ack  L1 to L2    requester ID of a fill that is installed (or dropped on an error)
==============  ==========  ===============================================================

Widths: data is the configuration's AXI data width (64 bits in ftl, 32 in channel), so a
32-byte line is four or eight beats. Requester IDs are the AXI IDs the masters use today
(MSHR *i* reads with ID *i*; the write-back buffer and the uncached paths have their own), so
the bridges pass them through; the L2 widens them with the core number toward its own AXI
master. One transaction per requester ID is outstanding.

The L1 never de-asserts ``ready`` of the response channel (as R and B today), the L2 never
de-asserts ``ready`` of the completion-acknowledge channel.

Transactions
------------

===================  ===============  ======================================================
operation            issued by        answer
===================  ===============  ======================================================
ReadShared           D-cache load     line data (wrap order, critical word first); grant
                     miss             Shared or Exclusive (Modified when the L2 passes dirty
                                      data on); acknowledged
ReadUnique           D-cache store    line data; grant Exclusive or Modified; acknowledged
                     or AMO miss
CleanUnique          store or AMO to  a completion with grant Exclusive, or, when a snoop
                     a Shared line    took the line while the upgrade waited, line data as a
                                      ReadUnique; acknowledged
WriteBack            dirty victim,    request data (the line's beats); a completion
                     clean, flush
Evict                clean victim     a completion (the L2 clears the core's presence)
ReadOnce             I-cache fill     line data; a snapshot: no presence is recorded, no
                                      acknowledge, never snooped
ReadNoSnoop          uncached or      data beats of the access, AXI attributes from
                     device read      ``cache``; passed to the AXI master in order
WriteNoSnoop         uncached or      request data; a completion
                     device write
ReadNoSnoopExcl      LR.W and the     data; EXOKAY when the exclusive read was taken, OKAY
                     AMO read to      when the memory has no monitor
                     non-cacheable
                     memory
WriteNoSnoopExcl     SC.W and the     a completion: EXOKAY success, OKAY failure (nothing
                     AMO write        written)
===================  ===============  ======================================================

A status SLVERR or DECERR on any answer is the error the requester reports today (a refill
error event, a precise access fault for an uncached load, an imprecise fatal event for a
posted write). An error does not change a transaction's flow: a ReadShared, ReadUnique or
CleanUnique answered with an error (on a data beat or on the completion) is acknowledged as any
fill once the L1 has dropped it, and the L2 holds the line's transaction until that
acknowledge, as the completion acknowledge of AMBA ACE (RACK) and CHI (CompAck) follows a read
whatever its response. A store that cannot be performed because of an error answer (its
refill's, or the upgrade's it waits for) is reported by a fatal memory-side event and ends: no
request is repeated for it. The bridges of ``ib_top`` grant every ReadShared and ReadUnique Exclusive,
answer CleanUnique with a completion, and never snoop; Evict is answered without a bus
transaction, from the cycle after its request (the D-side bridge registers the completion, so
that its response channel depends on registers only).

Line states
-----------

The D-cache keeps MESI per line in three bits (valid, unique, dirty), flops beside the tag
RAMs as valid and dirty were before (not under the tag parity): Shared is valid alone,
Exclusive valid and unique, Modified all three.

* Invalid: no copy. Shared: a clean copy, others may hold copies. Exclusive: the only copy,
  clean. Modified: the only copy, dirty.
* A load hit needs any valid state; a store or AMO hit needs Exclusive or Modified (Exclusive
  becomes Modified without a transaction); a store to a Shared line asks CleanUnique; LR/SC and
  AMOs run only on a unique line (an LR miss asks ReadUnique; an LR hit of a Shared line is
  answered and starts the upgrade when an MSHR is free; the SC and the AMO wait for it).
* A dirty victim leaves by WriteBack, a clean one by Evict. The Zicbom operations keep their
  effect of :doc:`dcache`: clean writes a Modified line back and keeps it, now Exclusive; flush
  writes it back and sends Evict for a clean line; inval drops the line (its dirty data too)
  and sends Evict; ``menvcfg.CBIE`` selects inval or flush as today.
* The I-cache holds no state the L2 tracks: its lines are read by ReadOnce and invalidated by
  software (FENCE.I, the I-cache control CSRs).

Ordering and deadlock rules
---------------------------

1. The L2 serializes the transactions of one line: one in progress per line, later ones wait in
   its queue.
2. The L2 sends no snoop for a line to a core before that core has acknowledged its own fill of
   the line. A fill is installed before its acknowledge, so a snoop always finds the line in a
   stable state or in the write-back buffer.
3. The snoop and snoop-response channels never wait for the request, request-data or response
   channels: the L1 accepts a snoop and answers it while its own requests wait; the L2 accepts
   snoop responses while it holds requests. A snoop never waits for the L1's own misses.
4. The L1 accepts every response beat at once (``ready`` high), the L2 every acknowledge.
5. Request data follow their requests in request order; the L2 may accept a request before its
   data.
6. ReadNoSnoop and WriteNoSnoop requests of one core reach the AXI master in that core's order
   (the uncached and device ordering of :doc:`lsu`). FENCE waits until the core's outstanding
   upgrades and writes have their completions: every store the core has drained is written to
   a unique line (a store held in an MSHR, a store miss's or one merged into a load miss's
   refill, counts until the MSHR has written its line, after the upgrade when the refill was
   granted Shared) or has its B (``wr_idle_o``); an AMO or SC starts under the same
   condition.

Races
-----

Snoop against the L1's own transactions on the same line (the L2's rule 1 orders the others):

=====================================  ================================================
the L1 holds the line as               the snoop's answer
=====================================  ================================================
a stable line (S, E, M)                data when M; the state follows the snoop (S keeps
                                       a clean Shared copy, to Invalid drops it); a
                                       reservation on the line is cleared by to Invalid
a Shared line with a CleanUnique out   to Invalid: the line is dropped and the upgrade's
                                       MSHR expects data (the L2 serves it as a
                                       ReadUnique); to Shared: no change
a victim in the write-back buffer      data from the buffer; the WriteBack still goes out
                                       and the L2 completes it without taking its data
                                       when the core no longer owns the line; once a to
                                       Invalid has taken the data, later snoops of the
                                       line answer was present clear, no data (a to
                                       Shared keeps the buffer's copy: the L2 records
                                       the core Shared, so no other core writes the line)
an Evict on its way                    was present clear, no data
a miss outstanding (no copy yet)       was present clear, no data
=====================================  ================================================

Assertions at the interface (in the caches and the L2): one transaction per line per cache in
flight; no snoop answered with data for a line in a state that cannot be dirty; an acknowledge
after every fill of ReadShared, ReadUnique and CleanUnique; the number of data beats per
transaction equals its ``len`` + 1. In the D-side L1: ``ib_dcache_memport`` checks, per
requester ID, that a request names no line another transaction of the L1 has in flight
(``a_one_txn_per_line``), that an ID has one transaction (``a_one_txn_per_id``), that a write
sends ``len`` + 1 beats with ``last`` on the final one (``a_wdat_beats``) and a read is
answered by ``len`` + 1 data beats (``a_rsp_beats``; an error beat that ends it aside), and
that an MSHR requests again only after its fill's acknowledge (``a_ack_before_next``);
``ib_dcache_snoop`` answers with data only from a buffer line that holds the whole line
(``a_data_from_buf``) and that no to-Invalid has given up (``a_no_data_given_up``; the flag
stays stable while an answer is sent, ``a_owned_stable``), ``ib_dcache_wbb`` is given up only
while it holds a copied, owned line (``a_give_up_held``), and ``ib_dcache_lookup`` takes a
dirty line into the snoop line only when that line is free. They run in every simulation of
the D-cache (unit benches and ``ib_top``). In the I-side L1, ``ib_icache_l1`` checks that an ID has one transaction and none while it is
quarantined (``a_one_per_id``), that a ReadOnce is a whole-line wrap burst and a ReadNoSnoop
one transfer (``a_req_shape``), that every response is a data beat of a transaction in flight
(``a_rsp_data``) and that ``last`` marks beat ``len`` + 1 (``a_rsp_beats``); an expired
transaction is over for these checks. ``ib_icoh_axi_bridge`` checks that only ReadOnce and
ReadNoSnoop of the bus width arrive (``a_req_op``) and that the status agrees with the
master's error bit (``a_rsp_status``). They run in every ``ib_top`` simulation (the I-cache
unit bench instances ``ib_icache`` and ``ib_axi_imaster`` without them).

D-side ports
------------

``ib_dcache_l1`` (``rtl/dcache/ib_dcache_l1.sv``) is the D-side unit with the coherent memory
side; ``ib_dside`` is ``ib_dcache_l1`` with ``ib_dcoh_axi_bridge`` behind it. Parameters:

=================  ==============================================================================
parameter          meaning
=================  ==============================================================================
``Cfg``            ``ib_pkg::ib_cfg_t`` configuration (ID width ``Cfg.AxiIdWidth``, data width
                   ``Cfg.AxiDataWidth``)
``tcm_req_t``      core request (``ib_pkg::ib_tcm_req_t``)
``mem_rsp_t``      read answer (``ib_pkg::ib_mem_rsp_t``)
``dev_req_t``      device access (``ib_pkg::ib_dev_req_t``)
``dev_rsp_t``      device answer (``ib_pkg::ib_dev_rsp_t``)
``coh_req_t``      ```IB_COH_TYPEDEF_REQ(coh_req_t, Cfg.AxiIdWidth)``
``coh_wdat_t``     ```IB_COH_TYPEDEF_WDAT(coh_wdat_t, Cfg.AxiDataWidth)``
``coh_rsp_t``      ```IB_COH_TYPEDEF_RSP(coh_rsp_t, Cfg.AxiIdWidth, Cfg.AxiDataWidth)``
``coh_snp_t``      ```IB_COH_TYPEDEF_SNP(coh_snp_t, SnpIdW)``, any snoop ID width (the unit
                   copies the ID into its answer)
``coh_srsp_t``     ```IB_COH_TYPEDEF_SRSP(coh_srsp_t, SnpIdW, Cfg.AxiDataWidth)``
``coh_ack_t``      ```IB_COH_TYPEDEF_ACK(coh_ack_t, Cfg.AxiIdWidth)``
=================  ==============================================================================

Ports, in order (the core-side ports are those of ``ib_dside`` in :doc:`dcache`):

=====================  =====  ==========================  =========================================
port                   dir    type                        meaning
=====================  =====  ==========================  =========================================
``clk_i``              in     ``logic``                   core clock
``rst_ni``             in     ``logic``                   asynchronous reset, active low
``cache_ctl_i``        in     ``ib_cache_ctl_t``          cache control of the CSRs
``dc_busy_o``          out    ``logic``                   a whole-cache walk runs
``core_idle_o``        out    ``logic``                   no core request or answer outstanding
``wr_idle_o``          out    ``logic``                   every drained store performed
``rd_valid_i``         in     ``logic``                   read port: loads and LR
``rd_req_i``           in     ``tcm_req_t``
``rd_gnt_o``           out    ``logic``
``rd_rsp_valid_o``     out    ``logic``
``rd_rsp_o``           out    ``mem_rsp_t``
``rd_deny_i``          in     ``logic``                   the read in lookup is PMP-denied
``rd_live_i``          in     ``logic``                   the next read answered has a live uop
``rd_oldest_i``        in     ``logic``                   ... which is the oldest
``st_valid_i``         in     ``logic``                   drain port: committed stores
``st_req_i``           in     ``tcm_req_t``
``st_gnt_o``           out    ``logic``
``dcs_valid_i``        in     ``logic``                   sequenced port: AMO, SC, CMO, clean
``dcs_req_i``          in     ``dcs_req_t``
``dcs_gnt_o``          out    ``logic``
``dcs_done_o``         out    ``logic``
``dcs_rsp_o``          out    ``dcs_rsp_t``
``evict_valid_o``      out    ``logic``                   a line leaves the cache
``evict_addr_o``       out    ``logic [31:0]``
``evict_set_o``        out    ``logic``                   only the set is known
``dev_valid_i``        in     ``logic``                   device access of the device bridge
``dev_req_i``          in     ``dev_req_t``
``dev_ready_o``        out    ``logic``
``dev_rsp_valid_o``    out    ``logic``
``dev_rsp_o``          out    ``dev_rsp_t``
``req_valid_o``        out    ``logic``                   request channel (L1 to L2)
``req_o``              out    ``coh_req_t``
``req_ready_i``        in     ``logic``
``wdat_valid_o``       out    ``logic``                   request-data channel (L1 to L2)
``wdat_o``             out    ``coh_wdat_t``
``wdat_ready_i``       in     ``logic``
``rsp_valid_i``        in     ``logic``                   response channel (L2 to L1)
``rsp_i``              in     ``coh_rsp_t``
``rsp_ready_o``        out    ``logic``                   high (the L1 takes every beat)
``rsp_timeout_i``      in     ``logic``                   with an error response: the error is a
                                                          progress timeout (kind of the error
                                                          event); low where none is detected
``snp_valid_i``        in     ``logic``                   snoop channel (L2 to L1)
``snp_i``              in     ``coh_snp_t``
``snp_ready_o``        out    ``logic``
``srsp_valid_o``       out    ``logic``                   snoop-response channel (L1 to L2)
``srsp_o``             out    ``coh_srsp_t``
``srsp_ready_i``       in     ``logic``
``ack_valid_o``        out    ``logic``                   completion-acknowledge channel (L1 to L2)
``ack_o``              out    ``coh_ack_t``
``ack_ready_i``        in     ``logic``
``err_valid_o``        out    ``logic [2:0]``             D-cache error events (ESRC_DCACHE)
``err_o``              out    ``ib_err_event_t [2:0]``
``mem_err_valid_o``    out    ``logic [3:0]``             memory-side error events (ESRC_AXI_D):
``mem_err_o``          out    ``ib_err_event_t [3:0]``    MSHR 0, MSHR 1, uncached, write-back
``perf_miss_o``        out    ``logic``                   a miss allocated an MSHR
``inj_i``              in     ``ib_inject_t``             error injection
``inj_done_o``         out    ``logic``
``inj_tag_done_o``     out    ``logic``
=====================  =====  ==========================  =========================================

Requester IDs (``ib_dcache_pkg``): MSHR *i* uses ID *i*, the uncached read ``DcUcReadId`` (3),
write-back line 0 ``DcWbId`` (4), the uncached write ``DcUcWriteId`` (5), write-back line 1
``DcWb1Id`` (6), the evict line ``DcEvictId`` (7; the bridge completes its Evict itself, so
the ID never reaches the AXI master). A response is routed by its ID alone. The unit keeps at
most one write request whose data beats are not all sent, so the request-data channel carries
one write at a time in request order. An error completion of a write whose beats are still
owed (a timeout of the bridge) ends that write: the unit sends no further beats of it.

``ib_dcoh_axi_bridge`` (``rtl/dcache/ib_dcoh_axi_bridge.sv``) has the mirror image of these six
channels (``req_valid_i``, ``req_i``, ``req_ready_o``, ``wdat_valid_i``, ``wdat_i``,
``wdat_ready_o``, ``rsp_valid_o``, ``rsp_o``, ``rsp_ready_i``, ``rsp_timeout_o``, ``snp_valid_o``,
``snp_o``, ``snp_ready_i``, ``srsp_valid_i``, ``srsp_i``, ``srsp_ready_o``, ``ack_valid_i``,
``ack_i``, ``ack_ready_o``), the AXI4 data master of ``ib_dside`` (``aw_*``, ``w_*``, ``b_*``,
``ar_*``, ``r_*``), ``timeout_limit_i`` and ``timeout_force_i``.

I-side ports
------------

``ib_icache_l1`` (``rtl/icache/ib_icache_l1.sv``) is the I-side unit with the coherent memory
side: ``ib_icache`` whose fill buffers' reads are requests and whose fill beats are the
response channel's data beats, without a register of its own; ``ib_iside`` is ``ib_icache_l1``
with ``ib_icoh_axi_bridge`` behind it. Parameters:

=================  ==============================================================================
parameter          meaning
=================  ==============================================================================
``Cfg``            ``ib_pkg::ib_cfg_t`` configuration (ID width ``Cfg.AxiIdWidth``, which must
                   be 4, data width ``Cfg.AxiDataWidth``)
``imem_req_t``     fetch request (``ib_pkg::ib_imem_req_t``)
``mem_rsp_t``      fetch answer (``ib_pkg::ib_mem_rsp_t``)
``coh_req_t``      ```IB_COH_TYPEDEF_REQ(coh_req_t, Cfg.AxiIdWidth)``
``coh_rsp_t``      ```IB_COH_TYPEDEF_RSP(coh_rsp_t, Cfg.AxiIdWidth, Cfg.AxiDataWidth)``
=================  ==============================================================================

Ports, in order (the fetch-side ports are those of ``ib_icache`` in :doc:`icache`):

==========================  =====  ==========================  ===================================
port                        dir    type                        meaning
==========================  =====  ==========================  ===================================
``clk_i``                   in     ``logic``                   core clock
``rst_ni``                  in     ``logic``                   asynchronous reset, active low
``req_valid_i``             in     ``logic``                   fetch request of a 64-bit block
``req_i``                   in     ``imem_req_t``
``req_dbl_i``               in     ``logic``                   the following block is asked too
``req_dbl_use_i``           in     ``logic``                   and used
``req_deny_i``              in     ``logic``                   PMP: not executable
``gnt_o``                   out    ``logic``                   request taken
``dbl_gnt_o``               out    ``logic``                   both blocks taken
``flush_i``                 in     ``logic``                   drop the requests not answered
``rsp_valid_o``             out    ``logic``                   answer of the oldest request
``rsp_o``                   out    ``mem_rsp_t``
``rsp_hi_o``                out    ``mem_rsp_t``               following block
``rsp_hi_valid_o``          out    ``logic``                   ``rsp_hi_o`` holds it
``idle_o``                  out    ``logic``                   no request held (registered)
``nonspec_i``               in     ``logic``                   no older instruction in flight
``pmp_entry_i``             in     ``ib_pmp_entry_t [PmpW]``   decoded PMP entries
``ctl_i``                   in     ``ib_cache_ctl_t``          enable and maintenance pulses
``pma_i``                   in     ``ib_pma_t``                memory attribute regions
``busy_o``                  out    ``logic``                   walk or line invalidate running
``coh_req_valid_o``         out    ``logic``                   request channel (L1 to L2)
``coh_req_o``               out    ``coh_req_t``
``coh_req_ready_i``         in     ``logic``
``coh_rsp_valid_i``         in     ``logic``                   response channel (L2 to L1)
``coh_rsp_i``               in     ``coh_rsp_t``
``coh_rsp_ready_o``         out    ``logic``                   high (the L1 takes every beat)
``coh_rsp_expire_i``        in     ``logic [16]``              per ID: its transaction expired
                                                               (the missing beats are errors);
                                                               low where no timeout is detected
``coh_rsp_quarantine_i``    in     ``logic [16]``              per ID: not to be requested
                                                               (late beats owed); low where none
``err_valid_o``             out    ``logic [IbErrIcDets]``     I-cache parity events, per way
``err_o``                   out    ``ib_err_event_t [..]``
``perf_miss_o``             out    ``logic``                   a demand miss took a fill buffer
``perf_fill_wait_o``        out    ``logic``                   the lookup waits for a fill
``inject_arm_i``            in     ``logic``                   tag parity flip on the next fill
``inject_done_o``           out    ``logic``
==========================  =====  ==========================  ===================================

Requests: fill buffer *i* uses requester ID *i* (``Cfg.AxiMaxReads`` buffers, four in both
configurations). A demand fill is a ReadOnce with ``wrap`` set from the critical block, a
next-line prefetch a ReadOnce with ``wrap`` from the line start (``len`` = beats per line - 1,
``cache`` write-back); an uncached fetch (cache disabled, a device or non-cacheable memory
attribute region) is a ReadNoSnoop of one transfer per request (``len`` 0, ``cache``
normal non-cacheable or device), one fetch block at a time. ``size`` is the bus width, ``user``
a U-mode fetch. The request is combinational from the fill buffer's registers (a new buffer's
read can go out in the cycle it is taken, as the fill request did before). Responses: data
beats only, status OKAY, SLVERR or DECERR (an error beat is an erring fill beat); ``grant`` is
not read. Several IDs can expire in one cycle, so the expiries travel beside the response
channel as per-ID vectors (the memory side's per-ID timeouts); an agent without timeouts ties
them low.

``ib_icoh_axi_bridge`` (``rtl/icache/ib_icoh_axi_bridge.sv``) has the mirror image of the two
channels (``req_valid_i``, ``req_i``, ``req_ready_o``, ``rsp_valid_o``, ``rsp_o``,
``rsp_ready_i``, ``rsp_expire_o``, ``rsp_quarantine_o``), the AXI4 read channels of
``ib_iside`` (``ar_*``, ``r_*``), ``timeout_limit_i``, ``timeout_force_i`` and the master's
error events (``err_valid_o``, ``err_o``). It is ``ib_axi_imaster`` unchanged (IDs, INCR and
WRAP, four reads outstanding, R beats routed by ID in any order, per-ID timeouts and
quarantine, SLVERR and DECERR events) plus a register of RRESP beside the master's R beat
register, so a response beat carries the beat's status: ``req_ready_o`` is the master's AR
FIFO not full (a register) and a response beat is the master's R register, so the bridge adds
no cycle; between the fill buffer and the master's AR FIFO the field conversions are a compare
and an inverter (the burst type), and the bridge does not read the operation.

Verification
------------

What was run on the D-side L1 with its MESI states: ``make lint-verilator`` and
``make lint-slang`` in both configurations, ``make lint-format``, ``make elab`` in both
configurations; ``make test-dcache`` (the AXI-facing ``ib_dside`` with the unit bench's AXI
slave, both configurations, seeds 1 and 2) with the coherent unit bench of ``ib_dcache_l1``
(``make test-dcache-coh``: an L2 agent with a directory and memory, a snoop agent, a reference
of the line data) in its four modes (``excl``: Exclusive grants, no snoops; ``mei``: no Shared
grant, snoops; ``shared``: Shared, Exclusive and Modified grants, no snoops; ``snoop``: as
``shared``, with snoops and writes of the other core), both configurations, seeds 1 and 2:
every run passes (a directed sequence of mode ``snoop`` reaches the cover point of a to-Shared
snoop meeting a queued upgrade, which channel seed 1 used to miss by its timing). The bench's random reads never set ``lock``; its directed requests run
the LR's ReadUnique and its upgrade of a Shared line (below). In ftl and channel, ``make test-top-<cfg>-<test>``
for dc_ftl_ipc, dc_perf, dc_clean_dma, dc_ecc, dc_ecc_ops, dc_envcfg, dc_err, dc_err_resp,
dc_evict, dc_fence_local, dc_fence_wr, dc_fill, dc_maint, dc_rand, dc_reset, dc_resv,
dc_wb_stream, dc_wb_stream_b20, dc_wbb, irq_dc_lat, irq_dc_load, atomic_irq:amo_irq,
atomic_irq:lrsc_irq, lr_sc_dma, prog:atomics, axi_excl, axi_excl_sc and axi_excl_mem pass, and
their logs are identical, cycle for cycle, to those of the same tests on the source without the
Shared state (the AXI bridge grants Exclusive only, so no line is Shared and no CleanUnique is
asked): the figures of :doc:`dcache` are unchanged. Not run on this source: the rest of
``make test-top``, ``make test-ls``, coverage, formal and mutants.

What was run on the I-side L1 and its bridge: ``make lint`` (Verilator and slang in both
configurations; the format check passes on the I-side files and fails on five D-side and
test files that fail it without this change too) and Verilator lint of
``ib_icache_l1`` and ``ib_icoh_axi_bridge`` as tops of their own (ftl); ``make elab`` in both
configurations; ``make test-icache`` (``ib_icache`` with ``ib_axi_imaster``, both
configurations, seeds 1 to 3); in ftl and channel ``make test-top-<cfg>-<test>`` for
axi-branch_perf, axi-ic_half, axi-ftl_ipc, ic_rand, axi-ic_uncached, axi-prog-c_mix, pma,
axi-ic_err and axi-ic_timeout, with the interface assertions on. The figures of
:doc:`icache` are unchanged: taken branch through the I-cache 0.422 / 0.500 bubbles,
mispredict 3.992 cycles (ftl; worst 4, mean 4.000 over 290 / 507 in the trace), FTL kernel IPC
from AXI memory 1.531 / 1.454, restart with a hitting lower block answered 1 cycle after its
grant. The logs of ``make test-top-ftl-axi-branch_perf`` and
``make test-top-channel-axi-ic_err`` are identical, cycle for cycle, to those of the same
source without the I-side interface. channel axi-ic_err fails in both (:doc:`known_issues`);
the other 17 runs pass. The lockstep pair in ftl: ``make test-ls-ftl-axi-prog-c_mix`` and
``make test-ls-ftl-rand`` pass. Not run: the rest of ``make test-top`` and ``make test-ls``.

What was run on the error paths (the acknowledge after an error answer, upgrades answered with
errors, LRs): the coherent unit bench's L2 agent and its checker ``ib_dc_coh_checker`` require
the acknowledge after every fill, an error answer included, and its directed requests (modes
``shared`` and ``snoop``) add an LR miss (ReadUnique; its SC succeeds), an LR hit of a Shared
line (CleanUnique; its SC succeeds), a store waiting for an upgrade answered with an error (a
fatal memory-side event, one CleanUnique, the word unchanged; a later store to the line is
performed), every CleanUnique of one line answered with an error (two stores, each reported
and dropped after one CleanUnique; an SC fails, an AMO faults, events uncorrected) and stores
merged into a ReadShared granted Shared whose upgrade fails (a fatal event, the stores lost).
``make test-dcache`` (the 16 coherent runs and the four ``tb_dcache``
runs) passes, channel ``snoop`` included; ``DCC_KNOWN_FAIL`` is empty. The L2 unit
bench acknowledges failed fills too: ``make test-l2`` passes (88 runs, both configurations).
In ftl and channel, ``make test-top-<cfg>-<test>`` for the 19 ``dc_*``
tests of ``TB_DC_TESTS`` and ``fault_axi_d`` pass, their logs identical, cycle for cycle, to
those of the source before these changes (the bridge of ``ib_top`` answers no upgrade with an
error). ``make test-cluster`` passed (14 runs, both configurations) on that source. The
cluster bench's bus-error tests (``cl_buserr``, ``cl_wrerr``, :doc:`cluster`, *Verification*)
came later and are not part of that run. Not run on that source: the rest of ``make test-top``, ``make test-ls``,
coverage, formal and mutants.
