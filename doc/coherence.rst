Coherent L1 interface
=====================

The memory side of the I-cache and the D-cache is one interface, the same in a single core and
in the two-core cluster. In ``ib_top`` (and ``ib_top_ls``) a bridge per cache turns it into the
AXI4 instruction and data masters; in ``ib_cluster`` both cores' caches connect to the shared
L2 (``ib_l2``). This chapter defines the interface: its channels, transactions, line states,
ordering and deadlock rules and the races each side handles. Encodings are in
``rtl/pkg/ib_coh_pkg.sv``, payload structs in the macros of ``rtl/pkg/ib_coh_typedef.svh``
(type parameters of the units, as the AXI channels).

Status: the interface is defined; the caches still speak AXI through the instruction and data
masters, and ``ib_l2`` is not built (:doc:`known_issues`).

Channels
--------

Five channels, each with ``valid`` and ``ready``; a payload is held until ``ready``.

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
completion ack  L1 to L2    requester ID of a fill that is installed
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
posted write). The bridges of ``ib_top`` grant every ReadShared and ReadUnique Exclusive,
answer CleanUnique with a completion, and never snoop; Evict is answered at once without a bus
transaction.

Line states
-----------

The D-cache keeps MESI per line in three bits under the tag parity: valid, unique, dirty.

* Invalid: no copy. Shared: a clean copy, others may hold copies. Exclusive: the only copy,
  clean. Modified: the only copy, dirty.
* A load hit needs any valid state; a store or AMO hit needs Exclusive or Modified (Exclusive
  becomes Modified without a transaction); a store to a Shared line asks CleanUnique; LR/SC and
  AMOs run only on a unique line.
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
   upgrades and writes have their completions.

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
                                       when the core no longer owns the line
an Evict on its way                    was present clear, no data
a miss outstanding (no copy yet)       was present clear, no data
=====================================  ================================================

Assertions at the interface (in the caches and the L2): one transaction per line per cache in
flight; no snoop answered with data for a line in a state that cannot be dirty; an acknowledge
after every fill of ReadShared, ReadUnique and CleanUnique; the number of data beats per
transaction equals its ``len`` + 1.
