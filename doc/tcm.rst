TCM controller and AXI4 slave port
==================================

This chapter specifies the tightly coupled memories (``ib_tcm_ctrl``, instanced as ITCM and
DTCM) and the AXI4 slave port into both (``ib_axi_slave``). The port lists extend the contract
in :doc:`interfaces`; cycle numbers below count core clock cycles, ``t`` being the cycle in which
a request is granted (``*_valid_i`` and ``*_gnt_o`` both high).

Files: ``rtl/tcm/ib_tcm_ctrl.sv`` (requests, write-back registers, data-port stale flag,
injection, response routing), ``rtl/tcm/ib_tcm_arb.sv`` (per-bank arbitration and write select,
lock, starvation counters, hold and turns), ``rtl/tcm/ib_tcm_bank.sv`` (one bank: RAMs, SECDED,
read-modify-write), ``rtl/tcm/ib_tcm_err_events.sv`` (error events: one detector and registered
event port per bank and half),
``rtl/tcm/ib_tcm_scrub.sv`` (background scrubber), ``rtl/tcm/ib_tcm_regs.sv`` (TCM
configuration page), ``rtl/tcm/ib_axi_slave.sv`` (port sharing between the read and write paths),
``rtl/tcm/ib_axi_slave_wr.sv`` (AW, W, B), ``rtl/tcm/ib_axi_slave_rd.sv`` (AR, R),
``rtl/tcm/ib_axi_slave_beat.sv`` (beat register between a path and its TCM request),
``rtl/tcm/ib_axi_excl_mon.sv`` (exclusive access monitors of the slave port),
``rtl/tcm/ib_axi_burst.sv`` (address FIFO, burst decode and beat address generation, one per
path), ``rtl/tcm/ib_axi_slave_pkg.sv`` (default AXI channel types), ``rtl/tcm/ib_tcm_sub.sv``
(the TCM subsystem of the complex, *ib_tcm_sub* below). File list ``rtl/tcm.f``.

Block diagram
-------------

::

                 core A   core B   drain    AXI     scrub
                   |        |        |       |        |
                 +-v--------v--------v-------v--------v-+
                 | per bank: request decode (addr[3]),  |  registered: RMW busy, lock,
                 | priority B > A > drain > AXI > scrub,|  AXI, drain, scrub starvation flags
                 | lock, starvation override, hold      |  and counters, hold, turns
                 +------+------------------------+------+
                        | bank 0 access          | bank 1 access
                 +------v------+          +------v------+
                 | ib_tcm_bank |          | ib_tcm_bank |   two ib_ram_sp (39 bit) per bank,
                 | half0 half1 |          | half0 half1 |   encode on write, decode at the
                 +------+------+          +------+------+   RAM output, RMW merge register
                        +-----------+------------+
                                    v
                  response routing (bank of each requester's read, registered),
                  error events, one port per bank and half -> err_valid_o[3:0] / err_o[3:0]

   AW -> [ib_fifo 2] -> burst decode -> burst register --+
   W  -> [ib_spill_reg] ---------------------------------+-> write beat -> [beat reg] --+
                                      B <- [ib_fifo 4] <- beat meta (t+1)               |
                                                                     per TCM port:      |
                                                                     read/write share <-+
   AR -> [ib_fifo 2] -> burst decode -> burst register --> read beat -> [beat reg] -----+
                                      R <- [ib_fifo 4] <- beat meta (t+1) + TCM response

ib_tcm_ctrl
-----------

Parameters
~~~~~~~~~~

================  ======================================================================
parameter         meaning
================  ======================================================================
``Cfg``           configuration struct (``ib_pkg::ib_cfg_t``); its DTCM size and base are
                  the defaults of ``SizeBytes`` and ``BaseAddr``, no other field is used
``SizeBytes``     size of this TCM in bytes: ``Cfg.ItcmBytes`` or ``Cfg.DtcmBytes``
``BaseAddr``      base byte address: ``Cfg.ItcmBase`` or ``Cfg.DtcmBase``
``ErrSrc``        ``ib_err_src_e`` placed in every error event (``ESRC_ITCM``, ``ESRC_DTCM``)
``CoreAFetch``    core port A carries instruction fetches (ITCM): its uncorrectable errors are
                  logged as latent
``tcm_req_t``     request struct, default ``ib_pkg::ib_tcm_req_t``
``mem_rsp_t``     response struct, default ``ib_pkg::ib_mem_rsp_t``
================  ======================================================================

Elaboration checks (``$error``): ``SizeBytes`` is a power of two and at least 8 KiB;
``BaseAddr`` is aligned to ``SizeBytes``; the request struct has a 64-bit data word; four error
event ports (``IbErrTcmDets``). The width of ``starve_limit_i`` and ``scrub_limit_i`` is
that of ``Cfg.TcmStarveReset``. Each bank (``ib_tcm_bank``) takes ``Cfg``
(no field used) and ``Rows = SizeBytes / 16`` from the controller, checked to be a power of two.

Ports
~~~~~

================================  ===  ====================================================
port                              dir  function
================================  ===  ====================================================
``clk_i``, ``rst_ni``             in   clock, asynchronous active-low reset
``core_a_valid_i/core_a_req_i``   in   core primary port (fetch for ITCM, data for DTCM)
``core_a_gnt_o``                  out  granted this cycle
``core_a_rsp_valid_o``            out  read response, cycle ``t+1`` of a granted read
``core_a_rsp_o``                  out  ``mem_rsp_t``: corrected data, ``corr``, ``uncorr``
``core_b_*``                      i/o  core secondary port, same signals as core A
``drain_valid_i/drain_req_i``     in   store-buffer drain (writes only; no response)
``drain_gnt_o``                   out
``axi_valid_i/axi_req_i``         in   AXI slave (reads and writes)
``axi_gnt_o``                     out
``axi_rsp_valid_o/axi_rsp_o``     out  read response
``axi_wr_err_o``                  out  cycle ``t+1`` of a granted AXI write: a partial half
                                       of it was uncorrectable and was not written
``scrub_valid_i/scrub_req_i``     in   scrubber (reads and writes)
``scrub_gnt_o``                   out
``scrub_rsp_valid_o/_rsp_o``      out  read response
``starve_limit_i[7:0]``           in   lost cycles before the AXI slave or the drain wins
                                       a bank
``scrub_limit_i[7:0]``            in   lost cycles before the scrubber wins a bank
``inject_arm_i``                  in   error injection armed (``ib_inject_t``)
``inject_mask_i[38:0]``           in   bits inverted in the carrier's code word
``inject_done_o``                 out  the injection was applied (one cycle)
``data_drop_i``                   in   the core data port's read (core B with ``CoreAFetch``,
                                       else core A) granted in the last cycle was dropped by
                                       the core: its ECC check reports no event and queues no
                                       write-back
``data_stale_o``                  out  registered: a write (not a write-back) to the word of
                                       the data port's last granted read has been granted
                                       since that read (*Kept reads of the data port*)
``err_valid_o[3:0]/err_o[3:0]``   out  ``ib_err_event_t`` per bank ``b`` and half ``h``
                                       (index ``2b + h``), registered
``core_a_dbl_i``                  in   with ``core_a_valid_i``: read the following 64-bit
                                       word too (double-width fetch, ITCM)
``core_a_dbl_gnt_o``              out  with ``core_a_gnt_o``: the following word is read
``core_a_rsp_hi_o``               out  ``mem_rsp_t`` of the following word, with
                                       ``core_a_rsp_valid_o`` after a double grant
================================  ===  ====================================================

``axi_wr_err_o``, ``scrub_limit_i`` and the ``core_a_dbl`` ports extend the port list
of :doc:`interfaces`; the DTCM ties ``core_a_dbl_i`` low.

Double read of core A
~~~~~~~~~~~~~~~~~~~~~

The word after core A's word (``addr + 8``) is in the other bank: the same row when core A's
word is in bank 0, the next row when it is in bank 1. With ``core_a_dbl_i`` it is read in the
cycle of core A's read request, as a second access of that bank, when the bank has no request
of any requester, no busy cycle of a read-modify-write and no lock. No requester loses a cycle
to it, and the read is decided from the arbitration's inputs only, not from core A's grant, so
the other bank's RAM enable is no later than with its own arbitration; the next row is formed
by a parallel-prefix increment of core A's row (no carry chain). ``core_a_dbl_gnt_o`` is that
read together with core A's grant and the word lying inside the TCM (core A's word is not the
last one); otherwise the word is read for nothing: when core A's word is the last one the row
wraps to the first, and that read is treated as dropped (no event, no write-back), so the
all-ones compare of the row is not on the RAM's address and enable path. Its data,
``corr`` and ``uncorr`` come in ``core_a_rsp_hi_o`` one cycle later; its
corrected halves are written back like those of any read, and its errors are events with
``requester = EREQ_CORE_A`` (class as for core A). Among the events of one cycle it ranks
below all others, so it never hides an event of an access that was needed (its word is a fetch
ahead of need and is read again when fetched on its own, unless it was corrected).

The ``err`` field of every response is zero. Responses are never back-pressured. The request
address is the full byte address (``BaseAddr`` plus offset); the controller uses bits
``[log2(SizeBytes)-1:3]`` and asserts (simulation) that a granted address lies in its window,
except for a read of the core data port (core B with ``CoreAFetch``, else core A): the LSU's
read in EX goes to the port of the base register's region before the address is known, and
when the offset took the address out of the window that read is not used (chapter "Load-store
unit", *Region decode*). Such a read is arbitrated and answered like any other and reads the
row and bank of its low address bits; the controller decodes the address's upper bits, keeps
the result with the access and treats the read as dropped (*Dropped data reads* below: no error
event, no write-back).

Organization
~~~~~~~~~~~~

The TCM word is 64 bits. Bank ``b = addr[3]``, row ``addr[log2(SizeBytes)-1:4]``. Each bank has
two halves: half 0 holds bytes 0 to 3 of the word (byte enables ``be[3:0]``, data
``[31:0]``), half 1 bytes 4 to 7. A half is one ``ib_ram_sp #(.Depth(SizeBytes/16),
.Width(39))`` holding a Hsiao (39,32) code word (data ``[31:0]``, check bits ``[38:32]``); the
RAM wrapper chooses the macro shape. Yosys elaboration of both controllers gave: ftl, 8192 rows,
four ``fakeram7_2048x39`` per half, 16 per TCM; channel, 512 rows, two ``fakeram_256x64`` per
half (39 of 64 bits used), 8 per TCM.

Instance path of a half (for error injection by tests):
``<tcm>.g_bank[b].u_bank.g_half[h].u_ram`` (then the RAM wrapper's own path to ``mem``); in the
complex ``<tcm>`` is ``u_cpu.u_tcm_sub.u_itcm`` or ``u_cpu.u_tcm_sub.u_dtcm``.

Arbitration
~~~~~~~~~~~

A requester *requests bank b* in a cycle when its ``*_valid_i`` is high and its
``*_req_i.addr[3] == b``. Each bank grants at most one requester per cycle; each requester has
one request, so it is granted by at most one bank, and ``*_gnt_o`` is the grant of the bank it
addresses. Three requesters have a starvation counter per bank: the AXI slave, the store-buffer
drain and the scrubber (below); one of them *starves* on bank ``b`` when its flag
``starve_axi[b]``, ``starve_drain[b]`` or ``starve_scrub[b]`` is set and it requests bank ``b``.
In cycle ``t``, for each bank ``b``, in this order:

1. ``busy[b]`` (the bank is in the second cycle of a read-modify-write): no grant.
2. ``lock[b]`` (reserved by a locked read of core A): core A is granted if it requests bank
   ``b``; nobody else is.
3. The AXI slave, the drain or the scrubber starves on bank ``b``: the *served starving
   requester* is the scrubber when it starves and ``sturn[b]`` is set or neither of the others
   starves; otherwise the one of the AXI slave and the drain that starves, and when both do,
   the drain if ``turn[b]`` is set, else the AXI slave.

   a. ``hold[b]`` clear: the served starving requester is granted.
   b. ``hold[b]`` set: a core request of bank ``b`` is granted (core B before core A); without
      one, the served starving requester is granted.

4. Otherwise the highest-priority requester of bank ``b`` is granted: core B, core A, drain,
   AXI slave, the bank's write-back (*ECC recovery* below), scrubber.

A grant in rule 3 (to the served starving requester, in 3a or 3b) is a *starvation grant*. At
the end of a starvation grant's cycle ``hold[b]`` is set, ``turn[b]`` is set if the AXI slave
was served, cleared if the drain was (kept if the scrubber was), and ``sturn[b]`` is set if the
AXI slave or the drain was served while the scrubber starved, cleared otherwise. ``hold[b]`` stays set through a ``busy[b]`` cycle and is
cleared at the end of any other cycle without a starvation grant; so the first cycle after a
starvation grant (and its read-modify-write cycle) in which the bank is free goes to a core
request first, and two starving requesters alternate.

*Write select.* Each bank also selects one write: the first write request in the same
priority order among the requests its rule allows (rules 1 to 4 with the read requests left
out), of the drain, the AXI slave, the write-backs and the scrubber. The core ports' writes are
never selected: their requests arrive late in the cycle, so a granted core write is *deferred*
(*Writes and read-modify-write*). When the bank grants a selected write, it grants this one (the
first write among the allowed requests is the first request when the first request is a write
and no core request takes the bank), so the write data, its byte enables, the injected flips,
their multiplexer and the SECDED encoders in front of the RAMs take their select from the write
requests alone, never from the grant or a core request; only the RAM enables, the write enables
and the address follow the grant. A granted read or core write ignores the selected write's
data. The write select depends on the write requests' ``valid``, ``addr[3]`` and ``we`` (the
drain, the AXI slave and the write-backs from registers) and on the same registered flags.

Grants are combinational from the requests' ``valid`` and ``addr[3]`` and the registered
``busy``, ``lock``, starvation, ``hold`` and ``turn`` flags; they do not depend on ``we``,
``be``, data or the response path. The logic puts the late core requests last: per bank, the
requesters other than the cores are arbitrated among themselves from the mask (registers and
the AXI, drain and scrub requests, early signals) and their requests; a core request of the bank
allowed by the mask (core B before core A) then takes the bank over them. So a core's grant is
its own bank bit selecting a registered-and-early term, and every other grant is an early term
cleared by the core requests of its bank, two gates after the late core address.

*RAM address and enables.* The same order holds in front of the RAM pins. Per bank, the early
access (the other requesters' row under their grant, their write flag and enables) and the
second cycle of a read-modify-write (its registered row) are selected among themselves first;
the late requesters, core B, core A and the double read of core A (one-hot: core A's take
excludes core B's, the double read needs a bank without requests), then select their own row
in the last AND-OR in front of the address pins, and the early row only passes when none of
them takes the bank (an OR of the takes formed in parallel with them). The RAM enable is that
OR with the early enable; the write enable is the early access's full half unless a late
requester takes the bank (a core write is deferred, *Writes and read-modify-write*). A core's
take is its valid and the mask (early) with its bank bit, so the late address reaches the RAM
pins through the take (the bank bit) or directly (the row bits) and one AND-OR; the double
read's select is formed in the same way from the early terms (the other bank free of early
requests, no busy cycle, no lock), core A's bank bit and core B's request of the bank, and its
row from the increment of core A's row. Synthesis is not told which inputs arrive late, so the
early terms, the takes and the double read's select are kept as nets of their own (``keep``
attribute) and the late bits are not folded into the early logic.

Where the grants go: the core requests arrive late in the cycle (the fetch request follows the
next-pc selection, the LSU's EX read the address adder), so every grant is late too. Each
requester takes its grant into one flop or a few: the AXI slave port and the store buffer
remove a granted entry in the next cycle, in which they already present the entry behind it
(*Write path pipeline*, *Read path pipeline*; chapter "Load-store unit", *Store buffer*), the
LSU takes the DTCM grant into one flop, which selects its response flags and its sequencer's
step in the next cycle. The core's data requests do not depend
on the pipeline's stall of the same cycle (chapter "Load-store unit", *Read request in EX*), so
no path runs from the ME stall network through a bank arbiter.

Starvation counters
~~~~~~~~~~~~~~~~~~~

Each bank has three 8-bit saturating counters, ``lost_axi[b]`` for the AXI slave,
``lost_drain[b]`` for the drain and ``lost_scrub[b]`` for the scrubber, with the same rule; the
first two use the limit ``starve_limit_i``, the scrubber's ``scrub_limit_i``: at the
end of a cycle in which the requester requested bank ``b`` and was not granted it the counter
increments, otherwise it clears. The requester's flag (``starve_axi[b]``, ``starve_drain[b]``,
``starve_scrub[b]``) is registered: it is set at the end of such a losing cycle when the
incremented count is at least its limit, and cleared at the end of any other cycle. A limit of 0
behaves as 1. A busy or locked cycle counts as lost.

Of several starving requesters of a bank, the scrubber is served when it is the only one or its
*scrub turn* is set; otherwise the AXI slave or the drain as their turn gives. The scrub turn
(one flag per bank) is set when the AXI slave or the drain is served by a starvation grant
while the scrubber starves, and cleared when the scrubber is served by one, so of two starvation
grants in a row with the scrubber starving one is the scrubber's. Every starvation grant sets
the hold, so a core request goes first in the next free cycle.

Bounds (``N = max(starve_limit_i, 1)``; a requester that keeps requesting the same bank; lock
cycles, which only core A's atomic sequence causes, not counted):

* Core: a core A request that core B does not compete with waits at most three cycles for the
  AXI slave, the drain and the scrubber (a read-modify-write in its second cycle, one starvation
  grant and its read-modify-write cycle; then the hold gives the core the bank). An assertion
  checks this bound in simulation. With the DTCM's core B unused, this is the bound of every
  core data access into the DTCM (the requirement is four cycles).
* AXI slave and drain: after ``N`` lost cycles the requester starves. It then loses a free,
  unlocked cycle only to the other starving requester when that one has the turn (after which
  the turn is its own) or, in a hold cycle, to a core request. So it is granted after at most
  six more cycles: a core access in a hold cycle, the other requester's starvation grant, a core
  access in the hold cycle after it, each possibly followed by its read-modify-write or deferred
  write cycle (four when the core accesses are reads, as the LSU's loads are; its AMO and SC
  writes are deferred and take the second cycle).
  A committed store in the drain and every AXI beat therefore progress within a bound. A
  starving scrubber adds to it: each scrub starvation grant in between adds at most three
  cycles (the scrub read, then a core access in the hold cycle with its read-modify-write
  cycle), and the scrub turn allows one scrub starvation grant per starvation grant of the AXI
  slave or the drain (the unit bench checks the bound with this extension).
* Scrubber: after ``M = max(scrub_limit_i, 1)`` lost cycles it starves and is granted
  after at most seven more: the second cycle of a read-modify-write granted in its last lost
  cycle, a core access in a hold cycle (the hold of a starvation grant in that last lost cycle,
  made while the scrubber did not starve yet, so the scrub turn stays clear), one starvation
  grant of the AXI slave or the drain (then the scrub turn is set), a core access in the next
  hold cycle, the last three each possibly with its read-modify-write cycle. So a background
  scrubber progresses under a requester that takes its bank every cycle (requirement: a
  forward-progress bound as the AXI slave's); the unit bench checks ``M + 7`` on every scrub
  read, and ``scrub_starve`` measures it at the top level (*What was run*). (The bound was
  stated as ``M + 6`` before; the unit bench found a scrub read waiting ``M + 7`` cycles, the
  sequence above, in its channel configuration once its random stream changed.)

With only the AXI slave starving and ``N >= 2``, the hold never changes a grant (the AXI slave's
flag is clear in the cycle after its own starvation grant), so the slave wins bank ``b`` in the
first cycle after its ``N`` lost cycles in which the bank is neither busy nor locked, as before
the drain had a counter. With the reset value 2 and full-strobe DMA, the AXI slave gets at least
one of every three cycles of a bank, and a core request waits at most one cycle for the AXI
slave (two if that AXI beat is a read-modify-write).

Reads
~~~~~

A granted read (``we = 0``) reads both halves of the word in cycle ``t``. In cycle ``t+1`` the
requester's ``*_rsp_valid_o`` is high and ``*_rsp_o`` carries ``rdata`` (both halves decoded
and corrected at the RAM output), ``corr[h]`` (single-bit error corrected in half ``h``) and
``uncorr[h]`` (uncorrectable error; ``rdata`` of that half is the raw stored data). The drain has
no response port; a drain read is granted and not answered. A corrected half is also written
back to the RAM (*ECC recovery* below).

Writes and read-modify-write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A granted write (``we = 1``) treats each half ``h`` by its byte enables ``be[4h+3:4h]``:

* all four set: *full half*, encoded and written in cycle ``t``;
* none set: untouched;
* otherwise: *partial half*, read in cycle ``t`` and, in cycle ``t+1``, decoded, the enabled
  bytes merged into the corrected old data, encoded and written.

A write with at least one partial half is a read-modify-write: ``busy[b]`` is set for cycle
``t+1`` and the bank grants nobody in that cycle (the requester was granted once, in ``t``).

*Deferred writes.* A write of core A or core B (the LSU's DTCM sequences: the AMO write and the
SC write, full 32-bit halves) is deferred: its request arrives late in ``t`` (the LSU's EX/ME
address multiplexer), so its byte enables and data go into the bank's merge registers only, and
every enabled half is written in ``t+1`` from there, a full half encoded from the new data, a
partial half merged as above. ``busy[b]`` is set for ``t+1`` for every such write with a byte
enabled (a core write thus takes its bank for two cycles, as a read-modify-write does). In ``t``
the bank reads both halves; only the partial halves are checked (events, drop rule above). If
the old data of a partial half is uncorrectable, the write of that half is dropped (the stored
word stays as it was, never re-encoded over bad data), an error event is raised and, for the AXI
slave, ``axi_wr_err_o`` is high in ``t+1``. A full half of the same write is written in ``t``
regardless. A single-bit error in the old data of a partial half is corrected by the merge (the
merged word is encoded from corrected data) and reported as corrected.

Ordering: any access granted in a cycle after a write's grant cycle sees that write (a partial
half and a deferred write are written in ``t+1``, when the bank grants nobody). Responses of one
requester come back in
grant order, each exactly one cycle after its grant.

Lock
~~~~

A granted read of core A with ``lock = 1`` sets ``lock[b]`` for its bank at the end of ``t``. While
``lock[b]`` is set, bank ``b`` grants only core A (arbitration rule 2). All lock flags clear at
the end of the next cycle in which core A is granted any access (either bank); if that access is
itself a locked read, the flag of its bank is set again. ``lock`` of other requesters, and of
core A writes, is ignored. The AMO sequence is: locked read of the word, then the write of the
same word as core A's next access; nothing else reaches the bank in between.

Error events
~~~~~~~~~~~~

Every half read in cycle ``t`` (by a read or by the first cycle of a read-modify-write) is checked
in ``t+1``, except a core data read dropped by the core (``data_drop_i`` in ``t+1``, *ECC
recovery*) or whose address lies outside the window; each single or double error is an event with ``src = ErrSrc``, ``requester`` the
requester of the access (``EREQ_CORE_A``, ``EREQ_CORE_B``, ``EREQ_DRAIN``, ``EREQ_AXI``,
``EREQ_SCRUB``), ``addr`` the byte address of the 32-bit half (``{addr[31:3], h, 2'b00}``) and
the decoder's ``syndrome``. Class:

==========  ===========================  ===================  =================================
error       requester                    access               class
==========  ===========================  ===================  =================================
single      any                          read or RMW          ``ECLS_CORRECTED``
double      core A with ``CoreAFetch``   read (fetch)         ``ECLS_LATENT`` (the fetch may be
                                                              on a wrong path)
double      core A, core B, AXI slave    read                 ``ECLS_UNCORRECTED`` (trap or
                                                              SLVERR by the requester)
double      AXI slave                    RMW (write dropped)  ``ECLS_UNCORRECTED`` (SLVERR on B)
double      drain, scrubber              read                 ``ECLS_FATAL`` (data lost)
double      core A, core B, drain,       RMW (write dropped)  ``ECLS_FATAL`` (data lost)
            scrubber
==========  ===========================  ===================  =================================

Both halves of a read are checked, also a half the requester does not use (for example the
other half of a 32-bit load); its class follows the table. Whether a fetch error was on the
wrong path is not known here: with the parameter ``CoreAFetch`` (set for the ITCM, whose port A
carries the fetches) a fetch error is logged as latent, and the instruction access fault that
the core takes when such an instruction commits is what software sees.

Up to four events (two banks, two halves) can be detected in one cycle, whatever the requesters
of the two banks (a core port, the read-ahead word of a double read, the merge of a partial
write, the AXI slave, the scrubber). Each bank and half is a detector with its own event port:
``err_valid_o[2b+h]`` and ``err_o[2b+h]`` are registered and show the event of bank ``b``, half
``h`` in cycle ``t+2``, so every detected error is reported with its address and syndrome,
including the read-ahead word's (whose single-bit error is also written back like any other
read's). The detectors and their event registers are ``ib_tcm_err_events``, inside the
controller; it takes the banks' check flags and syndromes, the drop flags, and the requester and
row of each bank's last access. The fault collector logs each port in its own slot (chapter "Fault collector and
watchdogs", event ports).

ECC recovery
~~~~~~~~~~~~

Every single-bit error is corrected in line (the requester gets corrected data with ``corr``
set) and the corrected word is written back to the RAM, so that a second error in the same
word does not make it uncorrectable.

*Reads.* Each bank has one write-back register: valid, row, half mask ``fix_half[1:0]`` and the
corrected 64-bit word. At the end of cycle ``t+1`` of a read granted in ``t`` (by core A, core
B, the AXI slave or the scrubber) that found a single-bit error in half ``h`` and no
uncorrectable error in that half, the register is loaded with the row, ``fix_half[h] = 1`` and
the corrected data, when it is empty and no write to the same row of the bank is granted in
``t+1``. While valid it is a requester of its own bank (write, ``be`` = four ones on each half of
``fix_half``, so always a full-half write without read-modify-write), below the AXI slave and
above the scrubber in rule 4 of *Arbitration*, and masked out in rules 1 to 3 (busy, lock,
starvation). It is cleared when granted, and cancelled (cleared without a write) when a write
of any requester to the same row of the bank is granted, so a newer write is never overwritten
with older data. A corrected read that finds the register of its bank full is not written back
(the error event is reported as always; the scrubber corrects the word on its next pass).

*Dropped data reads.* A read of a load held in EX is reported by the LSU in ``t+1``
(``data_drop_i``, from a register of the LSU), and if it found an error the read's ECC check
takes no action: the write-back register is not loaded from it and it gives no error event
(*Error events*). The LSU does not keep such an answer and reads the word again; the read the
load uses (granted in the cycle EX advances, or from ME) reports and corrects the error, once.
An error-free held read is kept by the LSU (*Kept reads of the data port*); its drop flag has
no effect, as there is nothing to report. A data-port read whose address lies outside the window
is dropped in the same way without a flag from the LSU: its error, if any, belongs to a row the
load does not access, and the load itself takes its access fault in ME.

The write-back wins only a cycle that no core, drain or AXI request of that bank takes, and it
never makes the bank busy: it delays no core access beyond the arbitration above (the core wait
bounds of *Starvation counters* are unchanged; the write-back is not a starving requester). It
raises no event and gets no response; the corrected event of the read is the one reported, with
its address and syndrome.

*Read-modify-writes* (store-buffer drain and AXI beats with a partial half, AMO writes are full
words): the partial half is merged into the corrected old data and encoded, so the write itself
corrects the word in place; the event is corrected. An uncorrectable old half is left unchanged
(*Writes and read-modify-write*): ``axi_wr_err_o`` and an uncorrected event for the AXI slave
(SLVERR on B), a fatal event for the drain.

Double-bit errors, by path: core load, LR or AMO read: ``uncorr`` in the response, the LSU takes
a precise load access fault (AMO: store/AMO access fault) with ``mtval`` = the address
(:doc:`lsu`); fetch: ``uncorr`` marks the halfwords, the instruction access fault is taken only
if the instruction commits, the event is latent; AXI slave read beat: SLVERR; partial-write
merge: above. Nothing is written back for an uncorrectable half.

Kept reads of the data port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The LSU keeps the answer of a read of a load held in EX instead of reading the word again in
every cycle of the hold (chapter "Load-store unit", *Read request in EX*). The controller tells
it when the kept word may have changed: ``data_stale_o`` is set at the end of a cycle in which a
write of any requester except the write-back registers (the drain, the AXI slave, the core data
port's own writes, core B) is granted to the row and bank of the data port's last granted read,
and cleared at the end of a cycle in which the data port's read is granted (that read's word is
then watched). A write-back writes the corrected value of the word and does not count. Set by
reset. A write granted in ``c`` is seen in ``c+1``; a read granted in ``t`` sees every write
granted before ``t`` (one grant per bank and cycle, and a partial write's second cycle is a busy
cycle). So a kept answer with the flag clear in cycle ``c`` is the word's value as of cycle
``c``, and the data port reads a held load's word once per hold unless the word is written.

Measured by ``dma_hold`` (``make test-top-<cfg>-dma_hold``: 4096 full-strobe DMA beats into the
DTCM while the program's DTCM loads wait in EX behind divides and device loads), ftl: before the
kept reads 0.541 beats per cycle with 5,329 core DTCM grants during the stream of 7,576 cycles;
with them 0.974 beats per cycle, 215 core DTCM grants in 4,205 cycles; channel (32-bit bus,
figure printed, not checked) 0.974 beats per cycle with 216 grants, not measured before (the
test checks the 0.9 beats per cycle that the requirements set with the core idle).

Error injection
~~~~~~~~~~~~~~~

Ports ``inject_arm_i``, ``inject_mask_i[38:0]`` (from ``ib_inject_t``: ``itcm_arm`` or
``dtcm_arm``, ``flip_mask``) and ``inject_done_o`` (``itcm_done`` or ``dtcm_done`` of
``ib_inject_ack_t``). While ``inject_arm_i`` is high and the injection has not been used, the
next write granted to core A, core B, the drain or the AXI slave (not the write-back) that
writes at least one half is the *carrier*, taken from the write selects (*Arbitration*): the
flips go into bank 0's selected write when that is such a write, else into bank 1's, and the
injection counts as used when that write is granted (so when bank 0's selected write loses its
bank to a read, bank 1's write in the same cycle does not carry it). ``inject_mask_i`` is
inverted over the 39-bit code word of the lowest half the carrier writes (half 0 when any of ``be[3:0]`` is set, else half 1), in the
cycle that half is written (``t`` for a full half, ``t+1`` for a merged one; a merge dropped for
an uncorrectable old half writes nothing). ``inject_done_o`` is high for one cycle in ``t+1``.
The injection then counts as used until ``inject_arm_i`` falls, so an arm still high in the
cycle after the done pulse does not flip a second word. A mask of one bit plants a single-bit
error, two bits a double-bit error.

Reset
~~~~~

Reset clears ``busy``, ``lock``, the starvation flags and counters, ``hold``, ``turn``, pending
responses, the write-back registers, the injection state and the error output, and sets the
data port's stale flag.
RAM contents are kept. A read granted in the cycle before reset is asserted is not answered.

RAM contents after power-up are undefined: a word must be written (both halves full, or through
the AXI slave port) before it is read, otherwise the read reports whatever errors the random
contents decode to. Initialization of the TCMs after power-up is the job of the loader (AXI slave
port) or of the boot code; a hardware initialization pass is not built.

Latencies
~~~~~~~~~

============================================  ==============================================
event                                         cycle
============================================  ==============================================
read granted                                  ``t``; ``*_rsp_valid_o`` in ``t+1``
full-half write                               RAM written at the end of ``t``
partial-half write (RMW)                      RAM written at the end of ``t+1``; bank busy in
                                              ``t+1``
core port's write (deferred)                  RAM written at the end of ``t+1``; bank busy in
                                              ``t+1``
``axi_wr_err_o`` of an AXI write              ``t+1``
error event of an access                      ``err_valid_o`` in ``t+2``
write-back of a corrected read                register loaded at the end of ``t+1``; written
                                              in the first later cycle the bank grants it
``inject_done_o`` of the carrier write        ``t+1``
============================================  ==============================================

Assertions
~~~~~~~~~~

Per bank the grant is one-hot or zero; a grant implies the request; at the controller's ports,
each grant (``core_a_gnt_o``, ``core_b_gnt_o``, ``drain_gnt_o``, ``axi_gnt_o``,
``scrub_gnt_o``) comes only with its port's request valid, which the LSU relies on, and
``core_a_dbl_gnt_o`` only with ``core_a_dbl_i`` and ``core_a_gnt_o``; no grant while busy; while
locked only core A is granted; a served starving AXI or drain request on a free, unlocked bank
without hold is granted; in a hold cycle a core request is granted; a starvation grant sets the
hold and passes the turn; a free, unlocked, requested bank grants someone; a core A request
without core B competition waits at most three cycles; each response comes exactly one cycle
after a granted read; granted addresses lie in the TCM window (reads of the data port
excepted); drain requests are writes; a
valid write-back register holds at least one half; a write-back is granted only when no core,
drain or AXI request addresses its bank; an injection done pulse follows a used injection; the
write select is one-hot or zero and a granted write is the selected one; the fetch port of
``CoreAFetch`` never writes; a write granted to the watched word sets the stale flag.
``ib_tcm_err_events``: no half is flagged both corrected and uncorrectable; an event carries a
nonzero syndrome and an address in the TCM window.
``ib_tcm_scrub``: a request is held until granted; the response comes one cycle after the
grant; requests lie in the TCM window. ``ib_tcm_regs``: an offset decodes to at most one
register block.

ib_tcm_scrub
------------

The background scrubber, one per TCM, on the ``scrub_*`` requester port of its controller.

Ports: ``clk_i``, ``rst_ni``; ``en_i`` (scrubbing enabled), ``interval_i[23:0]`` (cycles between
two word reads); ``scrub_valid_o``/``scrub_req_o``/``scrub_gnt_i``,
``scrub_rsp_valid_i``/``scrub_rsp_i`` (the controller's scrub port); ``word_o`` (index of the
next word read); ``cnt_word_o``, ``cnt_corr_o``, ``cnt_uncorr_o``, ``cnt_pass_o`` (one-cycle
count pulses: a word read, a word read with a corrected half, a word read with an uncorrectable
half, a pass completed). Parameters ``Cfg``, ``SizeBytes``, ``BaseAddr``, ``tcm_req_t``,
``mem_rsp_t``.

Operation: the scrubber walks the 64-bit words ``0 .. SizeBytes/8 - 1`` in order. A down-counter
is loaded with ``max(interval_i, 1) - 1`` after each granted read (and when ``en_i`` rises);
when it is zero and ``en_i`` is high, the scrubber requests a read (``we = 0``, ``user = 0``) of
``BaseAddr + 8 * word`` and holds the request until it is granted (or ``en_i`` falls, which
withdraws it; the word is read after the next enable). Its requester has the lowest
priority, so it is granted in a cycle no other requester (core, drain, AXI slave, write-back)
takes on that bank, or, after ``scrub_limit_i`` lost cycles, by a starvation grant
(*Starvation counters*): a requester that takes the bank every cycle delays a scrub read by a
bounded number of cycles. On the grant the word index advances
(wrapping after the last word, which counts a pass). The response in the next cycle is counted;
a corrected half is written back by the controller's write-back register (*ECC recovery*),
which is how the scrubber corrects in place; an uncorrectable half is reported by the controller
as a fatal event and left unchanged. While ``en_i`` is low no request is made and the position
is kept.

Interval: with ``N = max(interval_i, 1)`` and free banks, one pass takes ``(SizeBytes/8) * N``
cycles; a word planted with a single-bit error is read, and its write-back requested, within one
pass of the moment the error was planted (plus the cycles the scrubber waited for a free bank).
Reset clears the position and the counter.

ib_tcm_regs (core-local page LPAGE_TCM)
---------------------------------------

The TCM configuration page (``LocalBase + 0x3000``, see :doc:`registers`), a register file
with the page port of the core-local block (``reg_valid_i``, ``reg_req_i``, ``reg_rsp_o``,
combinational read from registers). It drives the starvation limit of both controllers (reset
``Cfg.TcmStarveReset``), the scrubbers' starvation limit of both controllers
(``TCM_SCRUB_STARVE``, reset 16, ``ib_tcm_pkg::IbScrubStarveReset``), the enable and interval
of both scrubbers, and holds the scrub counters
that the scrubbers' count pulses increment (32 bits, wrapping; a write sets a counter, a count
pulse in the same cycle is lost).

ib_axi_slave
------------

Parameters
~~~~~~~~~~

``Cfg``, ``aw_chan_t``, ``w_chan_t``, ``b_chan_t``, ``ar_chan_t``, ``r_chan_t`` (declared by the
instantiating module with the macros of ``rtl/pkg/ib_axi_typedef.svh``; the defaults, in
``ib_axi_slave_pkg``, are those of the default configuration), ``tcm_req_t``, ``mem_rsp_t``.
Fields used: ``AxiDataWidth`` (32 or 64), ``AxiIdWidth``, ``ItcmBase``, ``ItcmBytes``,
``DtcmBase``, ``DtcmBytes``. Elaboration checks: data width 32 or 64; each channel struct has the
width the macros give for ``AxiIdWidth`` and ``AxiDataWidth``; both TCM sizes powers of two of at
least 8 KiB, bases aligned, windows disjoint. The sub-modules check the fields they use
themselves: ``ib_axi_slave_wr`` and ``ib_axi_slave_rd`` the data width (32 or 64) and
``AxiIdWidth >= 1``, ``ib_axi_burst`` those and the TCM sizes and bases.

Ports
~~~~~

================================  ===  ====================================================
port                              dir  function
================================  ===  ====================================================
``clk_i``, ``rst_ni``             in   clock, reset
``aw_valid_i/aw_i/aw_ready_o``    i/o  AXI4 write address
``w_valid_i/w_i/w_ready_o``       i/o  write data
``b_valid_o/b_o/b_ready_i``       i/o  write response
``ar_valid_i/ar_i/ar_ready_o``    i/o  read address
``r_valid_o/r_o/r_ready_i``       i/o  read data
``itcm_valid_o/itcm_req_o``       out  ITCM requester port (to ``axi_*`` of the ITCM)
``itcm_gnt_i``                    in
``itcm_rsp_valid_i/itcm_rsp_i``   in   read response, one cycle after a granted read
``itcm_wr_err_i``                 in   ``axi_wr_err_o`` of the ITCM
``dtcm_*``                        i/o  the same for the DTCM
``core_wr_valid_i[2:0]``          in   a core write into a TCM is granted in this cycle:
                                       DTCM data port, ITCM data port, store-buffer drain
``core_wr_addr_i[2:0]``           in   its 32-byte granule (address bits 31:5)
``dma_wr_valid_o/dma_wr_o``       out  ``ib_dma_wr_t``: a write beat reached a TCM word
================================  ===  ====================================================

``itcm_wr_err_i`` and ``dtcm_wr_err_i`` extend the port list of :doc:`interfaces`.
``aw_ready_o``, ``w_ready_o``, ``ar_ready_o``, ``b_valid_o/b_o`` and ``r_valid_o/r_o`` come from
registers; no path runs from a TCM grant or an AXI input to an AXI output.

Supported transactions
~~~~~~~~~~~~~~~~~~~~~~

INCR (1 to 256 beats), WRAP (2, 4, 8 or 16 beats), FIXED (1 to 256 beats, more than the AXI4
limit of 16 is accepted), any ``AxSIZE`` up to
the data width, unaligned INCR and FIXED start addresses, any strobes, exclusive accesses
(``AxLOCK``, below). ``AxCACHE``, ``AxPROT`` and ``AxQOS`` are ignored. W beats may arrive before their AW. IDs are carried; bursts are
processed in the order of their address handshakes, and all responses of a channel come back in
that order (in order for every ID, and across IDs). Reads and writes are independent paths;
there is no ordering between them (AXI4 requires none).

Burst decode and errors
~~~~~~~~~~~~~~~~~~~~~~~

When a burst enters its path's burst register, its response code is decided:

* ``DECERR`` when the start address is in neither TCM window, or for INCR when the aligned
  address of the last beat, ``(start & ~(2**size-1)) + len * 2**size``, lies beyond the end of the
  TCM that holds the start (a WRAP or FIXED burst that starts in a TCM stays in it);
* else ``SLVERR`` when ``AxSIZE`` exceeds the data width, ``AxBURST`` is the reserved value 3,
  or a WRAP burst has a length other than 2, 4, 8 or 16 beats or a start address not aligned to
  ``2**size``;
* else ``OKAY`` (the burst accesses the TCM).

A burst with ``DECERR`` or ``SLVERR`` makes no TCM access: its W beats are accepted and
discarded, one per cycle, and B carries the code; each of its R beats carries the code with zero
data, ``RLAST`` on beat ``len``.

Exclusive accesses
~~~~~~~~~~~~~~~~~~

Exclusive accesses follow the AMBA AXI4 specification, section "Exclusive accesses", with the
monitors in ``ib_axi_excl_mon``:

* Monitors: ``Cfg.ExclMonitors`` of them (ftl 4, channel 2; a power of two, at most the 16 IDs of
  the 4-bit ``AxID``). ID ``i`` uses monitor ``i mod ExclMonitors`` (its low ID bits); the
  monitor holds the full ID, the 32-byte granule and a size class. IDs that share low bits
  share a monitor: an exclusive read of one takes the monitor from the other, whose exclusive
  write then fails (``OKAY``, nothing written).
* Rules: an exclusive burst is legal when it is a TCM burst (``OKAY`` decode above) of 1, 2, 4, 8
  or 16 beats, at most 128 bytes in all, with the start address aligned to the total number of
  bytes. Its region is the 32-byte granule of the start, or the aligned 64- or 128-byte block
  for a larger burst.
* Exclusive read: a legal one sets its ID's monitor to its region (in the cycle after its burst
  is loaded, before its first beat can be granted) and answers ``EXOKAY`` on every beat (or
  ``SLVERR`` for a beat with an uncorrectable half). A read breaking the rules is an ordinary
  read: ``OKAY``, no monitor set.
* Exclusive write: decided atomically with the TCM grant of its first beat. While that beat
  waits in the beat register it is checked in every cycle against the monitor registers and
  the core writes granted in the cycle before (registered in the monitor): it is presented to
  the TCM only while its ID's monitor holds its ID and the same region (start granule and size
  class), and it is dropped (the burst fails) as soon as the check fails. It is not presented in
  a cycle in which the core could be granted a write into its region on the other bank: while
  the data port's request of its TCM has its write flag set (an SC or AMO write; the address of
  that port comes late from the LSU's adder, so only the registered write flag is used) or the
  store-buffer drain requests a write into its region. So every write to the region granted
  before the first beat's grant fails the burst, and none is granted in the same cycle. A burst
  that wins the grant writes every beat and answers ``EXOKAY`` (``SLVERR`` after a merge error);
  otherwise (monitor lost, other ID or region, a write in between, rules broken) none of its
  beats reaches the TCM (discarded like those of an error burst, no ``dma_wr_valid_o``) and B is
  ``OKAY``. The later beats of a multi-beat exclusive burst follow the first beat's result.
* Clearing: every write beat of the slave granted to a TCM (normal or a succeeding exclusive, any
  ID, including the writer's own monitor) clears each monitor whose region covers the beat's
  granule at the end of its grant cycle (the write path grants its beats in order, so a later
  exclusive write's check sees it; an exclusive read whose beats were granted before it loses
  its monitor). Every core write into either TCM (DTCM and ITCM data ports and the store-buffer
  drain, ``core_wr_*``) is registered and clears the covering monitors one cycle later; the
  exclusive write's check sees the registered writes at once. A set wins over a clear of the
  same cycle. Reset clears all monitors. A failed exclusive write clears nothing. Scrubber and
  ECC write-backs change no data and clear nothing.
* The core's LR/SC reservation is not changed: it is cleared by ``dma_wr_valid_o`` as before,
  so a succeeding exclusive write clears a core reservation on its granule and a failed one does
  not.
* Ordering: the check and the wait come from registers (the monitors, the registered core
  writes, the beat register, the LSU's registered write flag and drain request), so the slave
  keeps one beat per cycle and no core address reaches the slave's request. The assertion
  ``a_excl_atomic`` of ``ib_axi_slave`` checks the rule with a model of its own: a winning
  first beat finds its ID's slot set by its ID for its region, no slave or core write to the
  region granted since that set, and no core write to it granted in the same cycle. A core SC
  to the granule and an exclusive write are never granted in one cycle; the later one fails
  (the SC sees ``dma_wr_valid_o`` of the exclusive write, the exclusive write the SC's core
  write). A clear that comes after the set of a monitor whose read was granted before the write
  only fails the exclusive write (never a wrong success). The first beat may wait for the core
  while the data port keeps its write flag or the drain keeps writing the region; each such
  write is granted within the TCM's arbitration bounds.

Beat addresses
~~~~~~~~~~~~~~

Beat 0 is at the start address. For ``size`` ``s``, ``n = 2**s`` bytes and the wrap mask
``m`` (INCR: all ones; FIXED: zero; WRAP: ``(len+1)*n - 1``), beat ``k+1`` is at
``(((a_k & ~(n-1)) + n) & m) | (a_k & ~m)``. The byte lanes of a beat are the bytes from
``a_k mod B`` to ``(a_k mod B) | (n-1)`` of the data bus of ``B`` bytes (AXI4 specification, narrow
and unaligned transfers).

Mapping of a beat onto the 64-bit TCM word at ``a_k & ~7``:

* 64-bit bus: data lane ``i`` is byte ``i`` of the word. Write: ``be = WSTRB & lanes``, ``wdata =
  WDATA``. Read: ``RDATA`` is the corrected word.
* 32-bit bus: the beat lies in half ``a_k[2]``. Write: ``wdata = {WDATA, WDATA}``, ``be`` is
  ``WSTRB & lanes`` placed on that half. Read: ``RDATA`` is that half of the corrected word.

Strobes outside the beat's byte lanes are ignored. A beat with no strobe set is still sent to the
TCM (it writes nothing).

``RRESP`` of a TCM beat is ``SLVERR`` when ``uncorr`` is set for a half that holds a byte lane of
the beat (64-bit bus: half 0 when ``a_k[2] = 0``, half 1 when ``a_k[2] = 1`` or ``s = 3``;
32-bit bus: half ``a_k[2]``), else ``OKAY``; the data is returned either way. ``BRESP`` of a TCM
burst is ``SLVERR`` when ``*_wr_err_i`` was high for any of its beats (those halves are
unchanged; the other beats of the burst are written), else ``OKAY``.

Write path pipeline
~~~~~~~~~~~~~~~~~~~

* AW: ``ib_fifo`` of 2 (``aw_ready_o`` = not full). W: ``ib_spill_reg`` (``w_ready_o`` from a
  register).
* Burst register: loaded from the AW FIFO head (decode above) when it is empty or its last beat is
  taken in this cycle, and fewer than 4 bursts are outstanding (loaded, B not yet handshaken). So
  the first beat of the next burst follows the last beat of the previous one without a dead
  cycle.
* Write beat: valid when the burst register and the W register are valid. It is taken into the
  beat register (``ib_axi_slave_beat``: two entries, ready from registers) when that has room;
  taking the beat pops W and advances the beat address. The beat register holds the TCM word
  address, strobes and data and the burst's last flag, target, ID and response code.
* Beat register output: the older entry is the held beat. A beat of a TCM burst presents the
  write on the port of its TCM (``we = 1``, ``lock = 0``) and leaves when granted; a beat of an
  error burst leaves at once. The request is held until granted. The TCM grant depends on the
  core's requests of the same cycle (bank arbitration), so it only sets a flop: the entry that
  left is removed at the end of the next cycle, in which the entry behind it is already the held
  beat (one beat per cycle). The grant reaches that flop, the valid of the beat information
  below, the exclusive monitors and the port-sharing flag, never an entry register, the burst
  register, the W register or the outstanding-burst count.
* Beat information taken from the held beat in every cycle and valid in ``t+1`` for the beat
  that left in ``t`` is used in ``t+1``: the TCM's ``*_wr_err_i`` is accumulated into the burst's
  error flag; after the last
  beat, the B response ``{id, resp}`` is pushed into an ``ib_fifo`` of 4 (``b_valid_o`` in
  ``t+2``).
* ``dma_wr_valid_o`` is high in ``t+1`` for every write beat granted by a TCM in ``t`` (strobes
  set or not), with ``dma_wr_o.addr = {a_k[31:3], 3'b000}``.

WLAST is not used to end a burst (the beat count is); an assertion checks that WLAST is set
exactly on the last beat.

Read path pipeline
~~~~~~~~~~~~~~~~~~

* AR: ``ib_fifo`` of 2. Burst register: loaded as for writes (no outstanding limit per burst).
* Read beat: valid when the burst register is valid and fewer than 4 beats are outstanding
  (taken, R not yet handshaken). It is taken into the beat register (``ib_axi_slave_beat``) when
  that has room, which advances the beat address.
* Beat register output: a TCM beat presents a read (``we = 0``, ``be = 0``, ``lock = 0``) and
  leaves when granted; an error beat leaves at once. As for writes, the grant reaches only the
  leave flop of the beat register and the valid of the beat information.
* Beat information of the beat that left in ``t`` (the cycle the beat leaves) is combined in
  ``t+1`` with
  the TCM response and pushed into the R ``ib_fifo`` of 4; ``r_valid_o`` in ``t+2``. The
  outstanding limit equals the FIFO depth, so a response always has room; the TCM's responses
  are never back-pressured. A beat taken in ``c`` and granted at once is popped from the FIFO at
  the earliest in ``c+3``, so at most three beats are outstanding when the next is taken and
  reads stream at one beat per cycle.

Port sharing
~~~~~~~~~~~~

Each TCM port carries the beat of one path per cycle. When both paths present a beat for the same
TCM, the path with priority goes first; the priority flag of that port toggles in every cycle in
which such a conflict is granted, so reads and writes alternate and neither starves. Beats for
different TCMs go in the same cycle.

Throughput and latencies
~~~~~~~~~~~~~~~~~~~~~~~~

With the TCMs granting every request, full-strobe writes and reads stream at one beat per cycle,
including across back-to-back bursts (requirement: at least 0.9 beats per cycle for 64-bit DMA
into DTCM with the core idle; measured by the top-level test, not by this chapter). A
read-modify-write beat costs its bank one extra cycle; the next beat, in the other bank, is not
delayed.

=========================================  ==================================================
event                                      cycle
=========================================  ==================================================
AW or AR handshake                         ``a``
first beat request of that burst           ``a+3`` at the earliest (W handshake at ``w``: not
                                           before ``w+2``)
beat granted (leaves the beat register)    ``t``
``dma_wr_valid_o``                         ``t+1``
B of the burst whose last beat is ``t``    ``b_valid_o`` from ``t+2``
R of a beat                                ``r_valid_o`` from ``t+2``
=========================================  ==================================================

Reset
~~~~~

Reset empties all FIFOs and registers; bursts in progress are dropped. The master must be reset
with the slave.

Assertions
~~~~~~~~~~

Inputs (properties of the master): AW, W and AR keep valid and payload stable until ready; WLAST
is set exactly on the last beat of its burst. Outputs: B and R keep valid and payload stable until
ready; no B without an outstanding write burst, no R without an outstanding read burst, RLAST on
the last beat; a TCM read response arrives exactly when a TCM read beat expects it; the R and B
FIFOs are never pushed when full.

ib_tcm_sub
----------

The TCM subsystem of ``ib_complex`` (``rtl/tcm/ib_tcm_sub.sv``, instanced by ``ib_cpu``): the ITCM controller
(``u_itcm``, ``CoreAFetch`` set: fetch on core port A, the LSU's ITCM loads on core port B), the
DTCM controller (``u_dtcm``: the LSU on core port A, core port B tied off), their banks and
RAMs, the AXI slave (``u_axi_slave``), one scrubber per TCM (``g_scrub[0]`` ITCM,
``g_scrub[1]`` DTCM) and the TCM configuration page (``u_tcm_regs``), with the wiring between
them. Parameters ``Cfg``, the AXI channel types ``ax_chan_t``, ``w_chan_t``, ``b_chan_t``,
``r_chan_t`` and ``tcm_req_t``, ``mem_rsp_t``. Its ports are those of the units toward the rest of
the complex: the fetch port with the double read, the LSU's ITCM and DTCM data ports with their
dropped-read and stale flags, the drain (its valid split by TCM in the complex, which also
routes the drain grant), the AXI slave channels (structs) and the DMA write notification, the
TCM page port, the error event ports of both TCMs and the injection arms, mask and done pulses.
The slave is closed (no ready, valids ignored) in the first cycle after reset, as before the
split. Instance paths below the complex: ``u_cpu.u_tcm_sub.u_itcm``, ``u_cpu.u_tcm_sub.u_dtcm``
(the RAM path of *Organization* follows), ``u_cpu.u_tcm_sub.u_axi_slave``,
``u_cpu.u_tcm_sub.u_tcm_regs``.

What is not built
-----------------

* Refinement of the error class by the halves a requester uses (an uncorrectable error in an
  unused half is reported with its requester's class).
* Hardware initialization of the RAMs after power-up.

What was run
------------

Verilator ``--lint-only -Wall`` and slang on ``ib_top`` in both configurations, the Verible
format check and the Yosys elaboration (``make lint``, ``make elab``); the top-level tests
(``make test-top-ftl test-top-channel``), among them ``dma_tput`` and ``dma_wait``, which
measure the DMA throughput and the core DTCM wait. The unit testbench (``make test-tcm``)
compares every grant with its reference model, written from the *Arbitration* and *Starvation
counters* sections, and checks the bounds: on its seeds of both configurations core A waited at
most three cycles, the drain at most nine and an AXI request at most nine, with DMA writes at
one beat per cycle. The reference also models the write-back register of each bank (*ECC
recovery*: loaded from a corrected read, granted below the AXI slave, cancelled by a write to
its word; the corrected word is then read back clean) and the injection port (phase 6: 40
injections of one or two bits carried by core, drain and AXI writes, full and merged halves,
read back); two planted faults, one removing the flip and one disabling the write-back, were
run against it and both were caught. It also models the scrubbers' starvation counter (limit 4
in the bench, every scrub read checked against limit + 7 (limit + 6 before the correction of
the bound) and the AXI and drain bounds extended by three cycles per scrub starvation grant):
on its seeds of both configurations 300 to 467 scrub starvation grants per run, the longest
scrub wait 8 or 9 cycles (bound 10 then), and each of
the four event ports checked every cycle (9 to 15 cycles per run with two or more events of one
TCM).

The unit bench's reference also models the data port's stale flag (*Kept reads of the data
port*) and the write select (*Arbitration*), and the bench drops one core A read in four at
random (``data_drop_i`` in the next cycle; its reference then expects no event and no
write-back from that read). On the source with these (``make test-tcm``, two seeds of each
configuration, all passed): the stale flag, compared in every cycle, rose 828 to 1,031 times per
run (1 to 12 of them in the ITCM, whose core A is rarely written over); the write data (enabled
bytes) and byte enables at each bank's input, compared in every cycle with the write its
reference would grant with only the write requests presented, in 62,423 to 75,345 bank cycles
per run, 14,023 to 18,355 of them with a read granted instead; 6,032 to 7,860 dropped reads per
run, 38 to 86 of them with an event or a write-back withheld; 294 to 470 scrub starvation grants
per run, the longest scrub wait 11 cycles (channel seed 1; bound 11 = limit + 7); core A waited
at most three cycles, a drain write at most eight, an AXI request at most nine. On the source
before the write select the bench failed at once (ITCM bank 0 presenting the granted read's
zero byte enables while the drain's write waited).

The bench's core A (the data port of its controllers) also reads outside the window: 5 % of its
random reads in phase 1 have one address bit above the window's offset bits flipped, and the
directed error phase reads, eight times per TCM, outside the window a word with a single or a
double error, then the word itself, and once a word the drain writes next (the stale flag).
Its reference expects the answer of the word of the low address bits, no event and no
write-back from those reads, and the event from the read in the window after them. On this
source (``make test-tcm``, two seeds of each configuration, all passed): 725 to 1,042 such reads
per run, 19 to 24 of them of a word with an error. On the source before the controller treated
them as unused every run stopped at the first such read on ``a_addr_in_tcm``.

At the top level (``make test-top``, both configurations): ``ecc`` plants single- and
double-bit errors by backdoor before the program ``ecc`` runs (load, LR, AMO, byte store, fetch,
a wrong-path fetch after a jump, AXI slave reads and partial writes in both TCMs) and checks
the responses, the faults (through the reference model), the stored words afterwards and the
error events; with the write-back disabled (planted fault) it fails. ``scrub`` plants eight
single-bit errors in free words of each TCM and one double-bit error in the DTCM, enables both
scrubbers at one read per cycle from the program and streams DMA into the DTCM: every planted
error was found within the first pass and corrected and the page's counters agree; the core
DTCM wait, measured on every core DTCM request with DMA and both scrubbers running, was at most
0 cycles in both configurations (requirement: four; the program's loads are a light load, the
heavier random-program measurement without scrubbing is ``dma_wait``). Measured first-pass times (from the test start, scrubber
enabled a few cycles later, DMA and core traffic running): ftl ITCM 18336 and DTCM 30310 cycles
for 16384 words (with the scrubbers' starvation counter at its reset value; before it, 18335
and 30315); channel ITCM 1436 and DTCM 3101 cycles for 1024 words (measured before the
starvation counter; not measured again). The page is tested on
its own by ``tb_tcm_regs`` (``make test-tcm``): reset values, every offset of the page's first
0x60 bytes and one past them (unmapped offsets answer an error), 200 random writes with byte
enables followed by reads (read-only and unmapped offsets unchanged), the outputs following the
registers, counter pulses of both TCMs with wrap-around, and a write winning over a pulse of the
same cycle, all against the test's own model of the register map (a planted fault in the block
offset decode was caught). At the top level programs do not read the page (the reference model
does not predict core-local register reads); its write path is exercised by ``scrub`` and
``scrub_starve``.

Scrubber forward progress, ``scrub_starve`` (``make test-top-<cfg>-scrub_starve``): the
program sets ``TCM_SCRUB_STARVE`` to 8 and both scrubbers to one read per cycle; the test
streams FIXED bursts of 16 beats back to back from a zero-wait master, writes to one DTCM word
in bank 1 and reads of one ITCM word in bank 0, so the AXI slave requests those banks in every
cycle. Measured from every scrub request and grant at the controllers, ftl: the longest wait of
a scrub read was 8 cycles for both scrubbers (the limit; bound checked: limit + 6 = 14), 1275
DTCM and 715 ITCM scrub reads of the hammered banks in 12837 cycles, the DMA write stream at
0.901 beats per cycle (the scrubber takes one cycle of the bank per starvation period);
channel: 8 cycles for both, 1273 and 714 reads in 12773 cycles, 0.901 beats per cycle.

Error events of several detectors in one cycle: ``fault_multi``, ``fault_tcm`` and ``ecc``
(chapter "Fault collector and watchdogs", verification); in ``fault_multi`` (ftl) the three
ITCM events of a restart's double read, the two of a DTCM load and the two of an AXI slave read
were logged with one timestamp each and no drop; ``fault_tcm`` saw 21 cycles with two events of
one TCM. The unit bench checks all four event ports each cycle against its reference.

On the source before the RAM address change below (the core requests entering the grants last,
deferred core writes, the beat register's and the store buffer's registered removal), run with the
top-level testbench's command line and seeds: in channel ``ftl_ipc``, ``pipe_perf``, ``dma_tput``,
``dma_wait``, ``dma_hold``, ``lr_sc_dma``, ``reset_traffic``, ``rand``, ``ecc``, ``scrub``,
``scrub_starve``, ``tcm_edge``, ``fault_tcm``, ``fault_inject``, ``fault_multi``, ``fault_log``,
``atomic_irq:lrsc_irq``, ``atomic_irq:amo_irq``, ``irq_lat``, ``irq_rand``, ``irq_cost``,
``irq_amo_evict``, ``irq_amo_nc``, ``idle``, ``rand_sys``, ``rand_pmp``, ``periph_timeout``,
``axi_excl``, ``axi_excl_race``, ``axi_excl_sc``, ``axi_excl_mem``, ``axi_excl_err``, ``dc_resv``
and ``prog:`` ``atomics``, ``memops``, ``c_mix``, ``ftl_kernel``, ``fetch_dbl``, ``pipe_lat``,
``dc_en_drain``; in ftl the same less ``periph_timeout``, ``rand_pmp`` and ``prog:dc_en_drain``;
all passed, the other top-level tests (the ``axi-`` layouts, the I-cache, D-cache, debug and trace
tests) were not run on it. In cycles, unchanged from the source before: ``ftl_ipc`` 36,144 cycles,
IPC 1.508 (ftl) and 4,752 cycles, 1.373 (channel); ``pipe_perf`` dependent TCM loads 1.969 cycles
each (63 for 32) in both; ``dma_tput`` 1.000 beats per cycle in both; ``dma_wait`` longest core
DTCM wait 2 cycles in both (mean 0.24 in channel and 0.21 in ftl, 0.34 and 0.32 before; the change
of the mean is not analysed); ``dma_hold`` 0.974 beats per cycle in both (215 and 216 core DTCM
grants during the stream); ``scrub_starve`` longest scrub wait 8 cycles in both, DMA 0.901 beats
per cycle; ``scrub`` first passes ftl ITCM 18,334 and DTCM 30,312 cycles, channel 1,429 and 3,094.
``make test-tcm`` (two seeds of each configuration) passed: DMA writes at 1.000 beats per cycle,
core A waited at most 3 cycles, the drain at most 7 and an AXI request at most 8 under continuous
DMA. ``make lint`` passed on it.

RAM address change (*RAM address and enables*: the late requesters selected last in front of
the RAM pins, their OR in parallel with the takes, the double read's select from early terms
and the bank bits, the deferred write's injection flag from each core's take): the controller
before and after it was proved equivalent with Yosys (``read_slang -DSYNTHESIS``, the packages,
``rtl/common.f`` and the TCM files, ``--top ib_tcm_ctrl``; ``hierarchy``, ``flatten``,
``proc``, ``memory``, ``opt_clean``, ``async2sync``, ``equiv_make``, ``equiv_simple -seq 2``,
``equiv_induct``, ``equiv_status -assert``), with its default DTCM parameters and with the
ITCM's (``SizeBytes``, ``BaseAddr``, ``ErrSrc``, ``CoreAFetch`` of ``ib_tcm_sub``), in both
configurations: all ``$equiv`` cells proven (channel 12,463 and ftl 13,635 for each parameter
set), among them every RAM pin (enable, write enable, address, write data). For the
run each RAM macro model was replaced, in both designs alike, by a two-word model of the same
pins (the shipped models draw random read data after a write, which Yosys does not elaborate,
and their full arrays made the proof too large); the bank's two inputs whose meaning changed
(``acc_row_i``, ``acc_we_i``) were left out of the name matching. A planted fault (the double
read's select without core B's request of the bank) left two ``$equiv`` cells unproven and the
run failed. ``make test-tcm`` (two seeds of each configuration) passed on it, with the same
bounds as above (core A at most 3 cycles under continuous DMA), and the top-level ``dma_tput``,
``dma_wait``, ``ftl_ipc``, ``rand``, ``ecc`` and ``scrub`` passed in both configurations with
the figures above: ``ftl_ipc`` 36,144 cycles, IPC 1.508 (ftl) and 4,752, 1.373 (channel);
``dma_tput`` 1.000 beats per cycle; ``dma_wait`` longest wait 2 cycles, mean 0.21 (ftl) and
0.24 (channel); ``scrub`` first passes ftl 18,334 and 30,312 cycles, channel 1,429 and 3,094,
core DTCM wait 0 cycles. The other top-level tests were not run on it.

Error events in ``ib_tcm_err_events`` (the detectors and event registers moved out of
``ib_tcm_ctrl`` unchanged) and the port grant assertions: the controller before and after was
proved equivalent with Yosys (``read_slang -DSYNTHESIS`` of ``rtl/top.f``, ``--top
ib_tcm_ctrl``, the RAM macros black boxes; ``hierarchy``, ``proc``, ``memory``, ``flatten``,
``opt_clean``, ``async2sync``, ``equiv_make``, ``equiv_simple -seq 2``, ``equiv_induct``,
``equiv_status -assert``), with its default DTCM parameters and with the ITCM's, in both
configurations: all ``$equiv`` cells proven (ftl 10,847, channel 10,163 for each parameter
set). ``make test-tcm``, ``make lint``, ``make elab`` and ``make formal`` passed on it; the
top-level ``dma_tput``, ``dma_hold``, ``lr_sc_dma``, ``ecc``, ``scrub``, ``scrub_starve``,
``fault_tcm``, ``fault_multi``, ``fault_inject``, ``tcm_edge`` and ``rand`` passed in both
configurations (``fault_log`` in channel) with the figures above. The other top-level tests
were not run on it.
