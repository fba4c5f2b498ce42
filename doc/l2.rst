Shared L2
=========

``ib_l2`` (``rtl/l2/``) is the shared, inclusive, coherent second-level cache of the two-core
cluster. It serves both cores' coherent L1 ports (:doc:`coherence`), keeps a directory entry
per line so that snoops go only to holders, and reaches memory through one AXI4 master. It is
inclusive of both D-caches and not of the I-caches. Geometry, IDs and encodings are in
``rtl/l2/ib_l2_pkg.sv``.

Status: see :doc:`known_issues` (L2) for what is built and what is not; the unit bench
(``make test-l2``) is not built, and no test has run on the L2.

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
12 + *c*        ReadNoSnoop and ReadNoSnoopExcl of core *c* (``ARLOCK`` for the exclusive
                one), attributes from the request
14 + *c*        WriteNoSnoop and WriteNoSnoopExcl of core *c* (``AWLOCK``)
==============  ==========================================================================

Error-event ports (``L2ErrDets`` = 8): tag and directory read of bank 0 and 1, data read of
bank 0 and 1, AXI read bus error (R with SLVERR or DECERR), AXI write bus error (B), read
timeout, write timeout. Several can fire in one cycle; the timeouts of several IDs expiring in
one cycle are reported one per cycle.

Event-counter pulses (``l2_perf_t``, a bit per bank where both banks can count in one cycle):
lookups of core requests, hits, misses, snoops sent, back-invalidations, dirty victims written
back, corrected single-bit errors, AR and AW handshakes.
