Fault collector and watchdogs
=============================

This chapter specifies the fault collector (``ib_fault``): the error events of every unit, their
classes and actions, the error log, the NMI, fault, safe-state and reset-request outputs, the
programmable bus timeouts, the retire watchdog, the windowed watchdog on its own clock and the
error-injection registers. Software sees all of it in the core-local page ``LPAGE_FAULT``
(``Cfg.LocalBase + 0x2000``, 0x2000_2000 by default). The event port is the contract of
:doc:`interfaces` (error events, error injection); cycle numbers count core clock cycles unless
a ``wdt_clk`` cycle is named.

Files: ``rtl/fault/ib_fault_pkg.sv`` (register offsets, fields, record type),
``rtl/fault/ib_fault.sv`` (the unit: instances and output registers),
``rtl/fault/ib_fault_regs.sv`` (register page, actions, causes, timeouts, injection),
``rtl/fault/ib_fault_log.sv`` (event input stage, per-class counters, per-port slots, log
queue), ``rtl/fault/ib_fault_rwdt.sv`` (retire watchdog), ``rtl/fault/ib_fault_wdt.sv`` (windowed
watchdog, both clock domains). File list ``rtl/fault.f``.

Block diagram
-------------

::

   err_valid_i/err_i [port]                       retire_valid_i, running
        |                                                |
   +----v---------------------------+            +-------v--------+
   | input register (one per port)  |<-----------| ib_fault_rwdt  | expiry event
   +----+----------------+----------+<----+      +----------------+
        |                |                |      +----------------+  core | wdt_clk
        | class, kind    | record         +------| ib_fault_wdt   |<-- kick, config
        v                v                       |  cdc handshakes|    (handshake cells)
   actions, counters  per-port slot              +----------------+
   NMI/fault causes   round-robin -> log queue (ib_fifo, 8 records)
        |                                  |
        v                                  v
   nmi_o, fault_o, safe_state_o,     LOG_* registers, LOG_POP
   reset_req_o (registered)          (page LPAGE_FAULT)

Event sources
-------------

The collector takes one event port per *detector*: every check that can find an error in a
cycle has its own ``err_valid_i[p]`` and ``err_i[p]`` (``ib_err_event_t``, which names its
source), a one-cycle pulse per event. A source that can detect several errors in one cycle
(two TCM banks of two halves, the ways of the I-cache, the D-cache lookup and the two halves
of a write-back copy row, the IDs of a master) presents each on its own port, so no event of a
cycle is lost at the source: every detected error reaches the collector with its address and
syndrome. The only lost events are those of a full log (overflow, below). The port table
(``ib_fault_pkg``; the per-source counts ``IbErrTcmDets`` .. ``IbErrAxiDDets`` in
``ib_pkg``):

==================  ==========  ==============================================================
ports               source      detector (port index within the source)
==================  ==========  ==============================================================
0 .. 3              ITCM        bank ``b``, half ``h``: ``2b + h``; the check of whatever read
                                the bank did in the cycle before (fetch, read-ahead word of a
                                double read, data load, merge of a partial write, AXI slave,
                                scrubber)
4 .. 7              DTCM        as ITCM
8 .. 11             I-cache     way ``w`` (tag or data parity of that way in one lookup); ways
                                the configuration does not have stay idle
12                  D-cache     the lookup (tag parity of the set, or SECDED of the addressed
                                word of the hit way; one of the two per lookup)
13, 14              D-cache     half 0 and half 1 of the row copied into the write-back buffer
15                  AXI_I       SLVERR or DECERR beat (one R beat per cycle)
16 .. 19            AXI_I       timeout of ID 0 .. 3 (``Cfg.AxiMaxReads`` at most 4)
20, 21              AXI_D       MSHR 0, MSHR 1 (channel: port 21 unused)
22, 23              AXI_D       uncached path, write-back buffer
24                  PERIPH      peripheral-port timeout (made in ``ib_top``)
25                  RETIRE_WDT  the retire watchdog (inside the collector; input tied to zero)
26                  WDT         the windowed watchdog (inside the collector; input tied to
                                zero)
==================  ==========  ==============================================================

Each event's ``src`` field must be its port's source (an assertion checks it). ``ESRC_CORE``
has no port. The AXI slave's errors are TCM events (requester ``EREQ_AXI``) on the TCM ports:
its read and its merge go through the bank's check like any other access. The sources' events
per port:

====================  ======================  ====================================================
source                unit                    events (kind, class)
====================  ======================  ====================================================
``ESRC_ITCM``         ITCM controller         single-bit (corrected), double-bit on a fetch
                                              (latent), on a core load (uncorrected), on a merge
                                              or AXI partial write (fatal or uncorrected as the
                                              TCM chapter says); scrubber and AXI slave accesses
                                              are events of this source with requester
                                              ``EREQ_SCRUB`` or ``EREQ_AXI``
``ESRC_DTCM``         DTCM controller         as ITCM (no fetch)
``ESRC_ICACHE``       I-cache                 tag or data parity (corrected: invalidate and
                                              refetch)
``ESRC_DCACHE``       D-cache                 SECDED data single (corrected), double (uncorrected
                                              on a clean line, fatal on a dirty line), tag parity
                                              (fatal on a dirty line): the tag is unknown, so the
                                              address holds the set in its index bits (other bits
                                              zero) and the syndrome the way (bits 2:0) and the
                                              tag flag (bit 3); a reservation on that set is
                                              cleared
``ESRC_AXI_I``        instruction master      SLVERR or DECERR (uncorrected), timeout
                                              (``EKIND_TIMEOUT``, fatal, as the instruction
                                              cache chapter gives)
``ESRC_AXI_D``        data master             SLVERR or DECERR (uncorrected when precise, fatal on
                                              a write-back or a committed store's refill),
                                              timeout (uncorrected or fatal as for SLVERR)
``ESRC_PERIPH``       peripheral port         timeout: ``EKIND_TIMEOUT``, ``ECLS_UNCORRECTED``,
                                              requester ``EREQ_CORE_A``, address of the access
                                              (made in ``ib_top`` from the device bridge's
                                              ``timeout_o`` and its held request address)
``ESRC_RETIRE_WDT``   collector               retire watchdog expiry (``EKIND_WATCHDOG``,
                                              ``ECLS_FATAL``, address = pc of the last
                                              retired instruction, syndrome = expiry number 1
                                              or 2)
``ESRC_WDT``          collector               windowed watchdog expiry (``EKIND_WATCHDOG``,
                                              ``ECLS_FATAL``, address 0, syndrome bit 0..1 =
                                              expiry number, bit 2 = serviced too early)
``ESRC_CORE``         core                    reserved (no event today; tied to zero)
``ESRC_LOCKSTEP``     lockstep unit           ``ib_top_ls`` only: the two complexes diverged or
                                              the comparator self-test failed
                                              (``EKIND_LOCKSTEP``, ``ECLS_FATAL``, address bits
                                              7:0 = groups, bit 8 = self-test failure, syndrome
                                              0; :doc:`lockstep`); tied to zero in ``ib_top``
====================  ======================  ====================================================

Classes (architecture, errors and the fault collector): ``ECLS_CORRECTED`` (no data lost, no
trap), ``ECLS_UNCORRECTED`` (delivered to software as a precise trap or a bus error),
``ECLS_FATAL`` (data lost or state unknown), ``ECLS_LATENT`` (detected on a path that was not
used: a wrong-path fetch).

Actions
-------

Each event, in the cycle after its source pulsed it (the *input cycle*), is counted, offered to
the log and given its action. The action of an event is a set of four bits:

======  ==========  ====================================================================
bit     name        effect
======  ==========  ====================================================================
0       ``NMI``     sets the event's bit in ``NMI_CAUSE``; the NMI request is held while any
                    ``NMI_CAUSE`` bit is set
1       ``FAULT``   sets the event's bit in ``FAULT_CAUSE``; ``fault_o`` is high while any
                    ``FAULT_CAUSE`` bit is set
2       ``SAFE``    ``safe_state_o`` goes high and stays high until the core-domain reset
3       ``RESET``   ``reset_req_o`` goes high and stays high until the core-domain reset
======  ==========  ====================================================================

* Kinds other than timeout and watchdog: the action is ``ACT_<class>`` of the event's class.
* ``EKIND_TIMEOUT``: ``ACT_<class>`` as for any event (class cause bits), and ``ACT_TIMEOUT``
  in addition: its ``NMI`` sets ``NMI_CAUSE.TIMEOUT`` (bit 4), its ``FAULT`` sets
  ``FAULT_CAUSE.TIMEOUT``, its ``SAFE`` and ``RESET`` act as above.
* Watchdog events take no class action; their action is fixed by the watchdog (below) and
  their cause bits are ``RETIRE_WDT`` (bit 5) and ``WDT`` (bit 6).

Reset values: ``ACT_CORRECTED`` 0, ``ACT_UNCORRECTED`` 0, ``ACT_FATAL`` ``NMI | FAULT``,
``ACT_LATENT`` 0, ``ACT_TIMEOUT`` ``NMI``. So after reset a timeout of either AXI master or the
peripheral port, a fatal error and a watchdog expiry raise the NMI, and a fatal error also
raises ``fault_o``.

The events of one input cycle are combined: the cause bits are ORed, ``SAFE`` and ``RESET`` of
any event apply. Software clears a cause by writing 1 to its bit; a cause set by an event in the
same cycle as the clear stays set (set wins).

NMI
---

``nmi_o`` = OR of the ``NMI_CAUSE`` bits, from a register. In ``ib_top``
``core_irq.nmi = nmi_o | nmi_sync`` (``nmi_sync``: the ``nmi_i`` input through a two-flop
synchronizer). The core samples ``irq_i.nmi`` as a level into a register qualified with
``mnstatus.NMIE`` (reset 0: no NMI until software sets NMIE) and takes it at WB before the
oldest instruction; trap entry clears NMIE, so the handler runs with the request still high and
is not re-entered; it reads ``NMI_CAUSE``, handles, clears the bits it handled, and returns with
MNRET, which sets NMIE again: a cause still set (or set again meanwhile) is taken at once.
``NMI_TAKEN`` holds the ``NMI_CAUSE`` value of the cycle in which the core reported an NMI taken
(``nmi_ack_i``, one cycle after trap entry).

Error log
---------

Record (``ib_fault_rec_t``): source (4 bits), kind (3), class (2), requester (3), address (32),
syndrome (7), timestamp (32). The timestamp is the value of the free-running ``TIME`` counter
(core cycles since the core-domain reset, wrapping) in the event's input cycle.

Path of an event to the log:

1. Input cycle ``t+1`` (port pulse in ``t``): the event sits in the input register of its
   port. It is counted (``CNT_<class>`` += 1, saturating at 0xFFFF; all events of the cycle,
   any number of ports), given its action, and offered to the port's slot.
2. Each port has one slot (one record). If the slot is empty, or is drained in the same
   cycle, the record enters it. Otherwise the record is dropped: ``CNT_DROP`` += 1 and
   ``STATUS.OVERFLOW`` is set (log overflow).
3. Each cycle a round-robin arbiter over the full slots moves one record into the log queue
   (8 records) if the queue is not full; a slot waits while the queue is full. The arbiter
   grants the first full slot at or after its pointer (port number, wrapping to 0); after a
   grant the pointer moves to the granted port plus one (reset: 0). A slot drained in a cycle
   takes that cycle's new event of its port.
4. Software reads the oldest record in ``LOG_INFO``, ``LOG_ADDR``, ``LOG_TIME`` and removes it
   by writing ``LOG_POP``. Records leave the queue in the order they entered it.

So the events of one cycle, of different sources or of several detectors of one source, are all
counted and all logged (within as many cycles as there are events, with room in the queue, and
in the same input cycle, so their records carry one timestamp); an event that finds its port's
slot full (a detector with a second event while its record waits behind a full queue or the
other slots) is dropped: counted in ``CNT_DROP`` (and in its class counter) and sets
``OVERFLOW``. This is the only way an event is lost. An event's action never waits for the
log.

Timeouts
--------

``AXI_TIMEOUT`` drives ``axi_timeout_limit_o`` to the per-ID timeout cells of both AXI masters
(``ib_axi_id_timeout.limit_i``: cycles without progress after which an outstanding ID expires);
reset ``Cfg.AxiTimeoutReset``. ``PERIPH_TIMEOUT`` drives ``periph_timeout_limit_o`` into the
device bridge's ``timeout_i`` (cycles after the peripheral request without a response); reset
``Cfg.PeriphTimeoutReset``. Both take effect in the cycle after the write; values below 1 are
stored as 1.

Timeout to NMI, cycle by cycle (requirement: the timeout plus 16 cycles, from the transaction's
last progress ``P`` to the NMI trap entry, i.e. the cycle in which the core's retirement port
shows the NMI, ``RET_INTR`` with ``nmi``). ``L`` is the programmed limit.

=========  ==================================================================================
cycle      step
=========  ==================================================================================
``P``      last progress handshake of the ID (AR, R beat; AW, W beat or B for writes); for the
           peripheral port, the request cycle (``periph_req_o``)
``P+L``    the counter reaches the limit: ``expire_o`` (AXI cell) or ``timeout_o`` (bridge);
           a handshake in this cycle wins and nothing below happens
``P+L+1``  AXI: the master's registered event (``err_valid_o``; the data master's through
           the requester it completes). Peripheral: ``ib_top`` feeds
           ``timeout_o`` to the collector in ``P+L``, one cycle earlier
``P+L+2``  event in the collector's input register; ``NMI_CAUSE.TIMEOUT`` written at the end
``P+L+3``  ``nmi_o`` high; the CSR unit registers the request at the end
``P+L+4``  NMI request visible at commit: taken at WB unless an instruction whose device access
           or AMO was performed is in WB, or ME holds a memory operation (its access may be
           under way)
``P+L+8``  at the latest, when the only blocker is the timed-out access itself: completed with
           an error at ``P+L`` (+1 through the master or bridge, +1 bridge response register,
           +1 to WB where it traps), after which the NMI is taken before the next instruction
=========  ==================================================================================

Budget: ``L + 8`` cycles against ``L + 16`` (peripheral port ``L + 7``). The collector's own
share is two cycles (input register, cause register). The bound assumes no other device access
is outstanding: an interrupt of any kind waits for a device access already issued to another
target (which is bounded by that target's own timeout), and an NMI that arrives while
``mnstatus.NMIE`` is clear waits for MNRET.

An instruction fetch whose fill expired delivers its instruction access fault only if the
instruction reaches WB before the NMI is taken: the NMI is taken before the oldest instruction,
and after MNRET the instruction is fetched again (a new fill). ``fault_axi_i`` saw the NMI first
in both of its cases with the NMI enabled, in both configurations; with the NMI masked the fault
is taken.

Retire watchdog
---------------

Counts core cycles in which the core is *running* and no instruction retired (no slot of the
retirement port with ``RET_INSN``). Running: ``fetch_enable_i`` high, ``halted_i`` low (debug
halt: the debug unit's halted state) and ``wfi_i`` low (waiting in WFI: the core's WFI
state), both driven in ``ib_top``. The count restarts from 0 on a retirement; it holds (does
not count, not cleared) while not running.

* ``RWDT_CTRL.EN`` (reset 1) enables it; with EN low the count is 0.
* When the count reaches ``RWDT_LIMIT`` (reset ``Cfg.RetireWdtReset``, at least 1): expiry. The
  first expiry logs an event (``ESRC_RETIRE_WDT``, syndrome 1) and sets
  ``NMI_CAUSE.RETIRE_WDT``; the count restarts.
* A second expiry with no retirement since the first logs an event (syndrome 2), sets
  ``NMI_CAUSE.RETIRE_WDT`` again, and, if ``RWDT_CTRL.SAFE`` (reset 0) is set, the safe state;
  if ``RWDT_CTRL.RESET`` (reset 0) is set, the reset request. Further expiries repeat the
  second one. A retirement makes the next expiry a first one again.

The watchdog's registered event pulse follows the cycle in which the count reaches the limit
and enters the input register one cycle later, like an external event. A new ``RWDT_LIMIT``
takes effect at the next retirement, expiry or enable.

Windowed watchdog
-----------------

A counter in the ``wdt_clk_i`` domain (50 MHz), reset by ``wdt_rst_ni`` through
``ib_rst_sync``. ``ib_fault_wdt`` (the crossings and the counter) sits in the shell of
``ib_top``, beside the complex that holds ``ib_fault``; it reaches the collector through the
``wdt_*`` ports. Configuration (``WDT_CTRL.EN``, ``WDT_OPEN``, ``WDT_LIMIT``) is held in the core
domain and copied to the watchdog domain by an ``ib_cdc_handshake`` cell after every write of
one of these registers, and once after the core-domain reset so that both domains agree (a
write while a copy is in flight starts another copy when it ends; ``WDT_CTRL.CFG_BUSY`` reads 1
meanwhile). A kick is a write of ``WdtKickKey`` (0x0000_5A5A) to
``WDT_KICK``; it crosses by a second ``ib_cdc_handshake`` cell (``WDT_STATUS.KICK_BUSY``
reads 1 while it is in flight; kicks written meanwhile merge into one that follows it). Expiry
reports return by a third handshake cell.

In the watchdog domain, with EN set, ``count`` counts ``wdt_clk`` cycles since the last good
service, since the enable, or since the last expiry:

* kick arriving with ``count < WDT_OPEN``: serviced too early: expiry (early);
* kick arriving with ``count >= WDT_OPEN``: good service: ``count`` = 0, the expiry number
  returns to 0;
* ``count`` reaching ``WDT_LIMIT`` (at least 1) with no kick: serviced too late: expiry (late).

An expiry increments the expiry number and restarts ``count``. Expiry 1: event
(``ESRC_WDT``, syndrome = 1 | early << 2) and ``NMI_CAUSE.WDT``. Expiry 2: event (syndrome 2 |
early << 2), ``NMI_CAUSE.WDT``, the safe state and the reset request; the counter then stops
until EN is cleared or the watchdog domain is reset. EN clear: ``count`` and the expiry number
are 0. ``WDT_CTRL.LOCK`` (write 1; reset 0) makes ``WDT_CTRL``, ``WDT_OPEN`` and ``WDT_LIMIT``
read-only until the core-domain reset.

Timing of the crossings (handshake cells: two-flop synchronizers each way): a kick acts on the
counter 3 to 4 ``wdt_clk`` cycles after the register write (plus two core cycles: pending
register, source request), as does a configuration copy; an expiry report reaches the collector's
input register within one ``wdt_clk`` cycle plus 4 core cycles of the ``wdt_clk`` edge at which
the watchdog domain registered it. Software places its kicks at least 5 ``wdt_clk`` cycles
(100 ns, 43 core cycles) inside the window to cover the crossing, and at least 8 ``wdt_clk``
cycles after the previous kick (a kick written while the previous one is in flight waits for
it). The ``fault_wdt`` test draws its kicks 6 cycles inside the window edges and measures the
crossings (make test-top-ftl-fault_wdt).
The two resets should be asserted together (handshake-cell rule). A reset of the watchdog domain
alone leaves the watchdog disabled (its copy of the configuration is reset) until software
writes one of the configuration registers again; a copy in flight during that reset completes
after it.

Error injection
---------------

``INJ_CTRL`` drives ``ib_inject_t``; the targets answer with ``ib_inject_ack_t``:

* ``ITCM_ARM``, ``DTCM_ARM``, ``DC_ARM`` (bits 0..2): write 1 to arm; the target inverts
  ``INJ_MASK`` (39 bits: ``INJ_MASK_LO`` data bits 31..0, ``INJ_MASK_HI[6:0]`` check bits
  38..32) over the next encoded data word it writes, pulses its ``*_done``, and the bit clears.
  One mask bit gives a single-bit error, two a double-bit error. Writing 0 disarms.
* ``IC_TAG_ARM``, ``DC_TAG_ARM`` (bits 3, 4): the next tag written gets a wrong parity bit;
  cleared by ``ic_tag_done`` / ``dc_tag_done``. I-cache: the next tag entry written by a line
  allocation (valid bit set) takes the inverted parity bit and ``ic_tag_done`` pulses in the
  cycle after that write (walk and invalidation writes do not take it); the next lookup of the
  set detects the error, invalidates the way and refetches the line, with a corrected parity
  event of ``ESRC_ICACHE`` (syndrome bit 3 set, bits 2..0 the way) (instruction cache chapter,
  error injection).
* ``AXI_I_TIMEOUT``, ``AXI_D_TIMEOUT`` (bits 8, 9): write 1: a one-cycle pulse into the
  master's timeout cell (``force_i``): the next transaction started on that master expires at
  its first cycle without progress. They read 0.

Reads show the armed bits. The injection registers follow ``CTRL.LOCK``.

Register map (page ``LPAGE_FAULT``)
-----------------------------------

32-bit registers at word offsets; byte enables apply to writes. A read of an offset not listed,
or a write to a read-only register, answers an error (access fault). A write to a register
locked by ``CTRL.LOCK`` or ``WDT_CTRL.LOCK`` is ignored (no error) and sets
``STATUS.LOCK_VIOL``. W1C: write 1 to clear. The locked registers are marked L (``CTRL.LOCK``)
or WL (``WDT_CTRL.LOCK``).

======  ===================  =====  ============  ================================================
offset  register             acc.   reset         fields
======  ===================  =====  ============  ================================================
0x000   ``CTRL``             RW     0             [0] LOCK (write 1 sets; cleared only by reset)
0x004   ``STATUS``           RO     0             [0] LOG_VALID, [1] OVERFLOW (W1C), [2]
                             W1C                  LOCK_VIOL (W1C), [3] SAFE_STATE, [4] FAULT,
                                                  [5] RESET_REQ, [11:8] LOG_COUNT (records in
                                                  the queue, 0..8)
0x008   ``NMI_CAUSE``        W1C    0             [0] CORRECTED, [1] UNCORRECTED, [2] FATAL,
                                                  [3] LATENT, [4] TIMEOUT, [5] RETIRE_WDT,
                                                  [6] WDT
0x00C   ``FAULT_CAUSE``      W1C    0             same bits; ``fault_o`` = OR
0x010   ``ACT_CORRECTED``    RW L   0             [0] NMI, [1] FAULT, [2] SAFE, [3] RESET
0x014   ``ACT_UNCORRECTED``  RW L   0             as above
0x018   ``ACT_FATAL``        RW L   0x3           as above
0x01C   ``ACT_LATENT``       RW L   0             as above
0x020   ``ACT_TIMEOUT``      RW L   0x1           as above (timeouts, in addition to the class)
0x024   ``NMI_TAKEN``        RO     0             ``NMI_CAUSE`` when the last NMI was taken
0x030   ``CNT_CORRECTED``    RW     0             [15:0] events, saturating; a write clears
0x034   ``CNT_UNCORRECTED``  RW     0             as above
0x038   ``CNT_FATAL``        RW     0             as above (watchdog expiries included)
0x03C   ``CNT_LATENT``       RW     0             as above
0x040   ``CNT_DROP``         RW     0             [15:0] events not logged; a write clears
0x050   ``LOG_INFO``         RO     0             oldest record: [3:0] SRC, [6:4] KIND, [9:8]
                                                  CLS, [14:12] REQ, [22:16] SYND, [31] VALID
                                                  (all 0 when the queue is empty)
0x054   ``LOG_ADDR``         RO     0             address of the oldest record
0x058   ``LOG_TIME``         RO     0             timestamp of the oldest record
0x05C   ``LOG_POP``          WO     -             any write removes the oldest record (none
                                                  when empty); reads answer an error
0x060   ``TIME``             RO     0             free-running core-cycle counter
0x070   ``AXI_TIMEOUT``      RW L   Cfg           limit of both masters' per-ID timeouts
0x074   ``PERIPH_TIMEOUT``   RW L   Cfg           limit of the peripheral-port timeout
0x080   ``RWDT_CTRL``        RW L   0x1           [0] EN, [1] SAFE, [2] RESET
0x084   ``RWDT_LIMIT``       RW L   Cfg           cycles without retirement
0x090   ``WDT_CTRL``         RW WL  0             [0] EN, [1] LOCK (write 1 sets), [2] CFG_BUSY
                                                  (RO)
0x094   ``WDT_OPEN``         RW WL  0             ``wdt_clk`` cycles before the window opens
0x098   ``WDT_LIMIT``        RW WL  0x00FFFFFF    ``wdt_clk`` cycles to the end of the window
0x09C   ``WDT_KICK``         WO     -             write ``WdtKickKey`` (0x0000_5A5A) to kick;
                                                  other values are ignored; reads answer 0
0x0A0   ``WDT_STATUS``       RO     0             [1:0] expiry number of the last report, [2]
                                                  last expiry early, [3] KICK_BUSY
0x0B0   ``INJ_CTRL``         RW L   0             [0] ITCM_ARM, [1] DTCM_ARM, [2] DC_ARM,
                                                  [3] IC_TAG_ARM, [4] DC_TAG_ARM,
                                                  [8] AXI_I_TIMEOUT (W), [9] AXI_D_TIMEOUT (W)
0x0B4   ``INJ_MASK_LO``      RW L   0             flip mask, code bits 31..0
0x0B8   ``INJ_MASK_HI``      RW L   0             [6:0] flip mask, code bits 38..32
======  ===================  =====  ============  ================================================

``WDT_KICK`` reads answer 0 without error (a read-modify-write sequence is harmless); writes to
``STATUS`` only act on the W1C bits; writes to ``TIME``, ``NMI_TAKEN``, ``LOG_INFO``,
``LOG_ADDR``, ``LOG_TIME`` answer an error.

Ports of ib_fault
-----------------

====================================  ===  ====================================================
port                                  dir  function
====================================  ===  ====================================================
``clk_i``, ``rst_ni``                 in   core clock, core-domain reset (synchronized)
``err_valid_i[FltPorts]``             in   event pulse per detector (port table above)
``err_i[FltPorts]``                   in   ``ib_err_event_t`` per port (naming its source)
``retire_valid_i[1:0]``               in   a slot retired an instruction (``RET_INSN``)
``retire_pc_i[31:0]``                 in   pc of the youngest instruction retired this cycle
``fetch_enable_i``                    in   the core may run
``halted_i``                          in   debug halt (the debug unit's halted state)
``wfi_i``                             in   waiting in WFI (the core's WFI state)
``nmi_ack_i``                         in   the core took an NMI (registered pulse)
``wdt_cfg_o``, ``wdt_cfg_write_o``,   out  windowed watchdog configuration, its write pulse and
``wdt_kick_o``                             the kick pulse, to ``ib_fault_wdt``
``wdt_cfg_busy_i``,                   in   from ``ib_fault_wdt``: copy or kick pending or in
``wdt_kick_busy_i``                        flight
``wdt_err_valid_i``, ``wdt_err_i``,   in   expiry report of ``ib_fault_wdt`` (one cycle), its
``wdt_exp_i``                              event and expiry number
``reg_valid_i/reg_req_i/reg_rsp_o``   i/o  page ``LPAGE_FAULT`` (``ib_reg_req_t``,
                                           ``ib_reg_rsp_t``, answer in the same cycle)
``axi_timeout_limit_o[31:0]``         out  limit of both AXI masters' timeout cells
``periph_timeout_limit_o[31:0]``      out  device bridge ``timeout_i``
``inject_o``                          out  ``ib_inject_t``
``inject_ack_i``                      in   ``ib_inject_ack_t``
``nmi_o``                             out  NMI request (registered, level)
``fault_o``                           out  fault output (registered, level)
``safe_state_o``                      out  safe state (registered, sticky until reset)
``reset_req_o``                       out  reset request (registered, sticky until reset)
====================================  ===  ====================================================

Verification
------------

Directed top-level tests, both configurations (``make test-top-ftl-<test>``,
``make test-top-channel-<test>``), each with its program in ``dv/tests/cases``. All run the
fault-collector model ``dv/env/ib_fault_model.sv``, a cycle model of this chapter (actions,
log with its slots and arbiter, counters, register map, retire watchdog) that compares every
page access answer and the ``nmi_o``, ``fault_o``, ``safe_state_o``, ``reset_req_o``, timeout
and injection outputs each cycle, besides the reference-model scoreboard.

==================  ==========================================================================
test                what it checks
==================  ==========================================================================
``fault_periph``    peripheral-port timeout (``PERIPH_TIMEOUT`` 100) to NMI: access fault, NMI
                    cause and record, a response in the expiry cycle is normal; the timeout to
                    NMI trap entry is measured against the timeout plus 16 cycles
``fault_rwdt``      retire watchdog (limit 300) on a device access answered after 1350 cycles:
                    the expiries equal the longest run without retirement over the limit, the
                    second one sets the safe state (sticky), the NMI waits for the access;
                    ``CTRL.LOCK``, a locked write ignored (``LOCK_VIOL``), a write to ``TIME``
                    faults
``fault_wdt``       windowed watchdog at random kick delays and a random ``wdt_clk`` phase: a
                    watchdog-domain model predicts each expiry; early, late, second expiry with
                    safe state and reset request; crossing latencies measured; locked
                    configuration
``fault_tcm``       backdoor bit flips in 16 DTCM and 16 ITCM words and a double-bit DTCM word:
                    AXI slave reads of a flipped and the double-bit word (events with
                    requester AXI, SLVERR); simultaneous ITCM and DTCM events, two events of
                    one TCM in one cycle, overflow, every record's address and syndrome against
                    the testbench's SECDED model, an uncorrected load with NMI, fault output
                    and safe state
``fault_multi``     two or more detectors of one source in one cycle, every event logged with
                    no overflow: both halves of a fetch restart's block and the read-ahead word
                    of its double read (three ITCM events, two banks), both halves of a loaded
                    DTCM word and of a word the AXI slave reads (random bits); the program
                    reads every record back; each record's source, requester, address and
                    syndrome (testbench SECDED model) and one timestamp per group
``fault_axi_d``     data-master timeouts (``AXI_TIMEOUT`` 200; the memory model answers 1500
                    cycles late): a load's refill, a store's refill, an uncached load, an AXI
                    device store's B, a write-back's B; the precise faults, the imprecise
                    (fatal) cases, the NMI causes and records; the late responses dropped and
                    the IDs quarantined until them (a timeout model of the master's pins,
                    ``ib_fault_axi_tmo``, predicts every expiry); a refill whose first beat
                    comes in the expiry cycle is normal (no trap, no NMI, no record); timeout to
                    NMI against the timeout plus 16 cycles, per expiry
``fault_axi_i``     instruction-master timeouts (``AXI_TIMEOUT`` 200, code in AXI memory): a
                    fill whose first beat comes in the expiry cycle (normal), one cycle later and
                    1500 cycles late (expired: the instruction access fault, or the NMI first and
                    a refetch; record, NMI), once with the NMI masked (the fault is taken);
                    timeout to NMI against the timeout plus 16 cycles
``fault_inject``    every built injection target: ITCM and DTCM with one and two data bits and
                    one and two check bits (random positions; corrected or precise load fault,
                    record syndrome against the SECDED model), the I-cache tag (corrected parity
                    record with the tag syndrome bit, the line refetched), the forced timeout of
                    each master (expiry in the first cycle without progress of the next
                    transaction, record, NMI)
``fault_inj_dc``    the D-cache injection arms: data with one data bit, one check bit and two
                    data bits on a store hit's word (corrected; on the dirty line a precise load
                    fault, fatal, NMI), tag parity on a clean line (refetched, corrected) and a
                    dirty line (fatal, NMI, the store lost)
``fault_rwdt_wfi``  retire watchdog (limit 300): no expiry during a WFI of 3000 cycles and a
                    debug halt of 3000 cycles (``DCTRL.HALTREQ`` over the APB agent), expiries
                    on a device access answered after 800 cycles
==================  ==========================================================================

Measured, timeout to NMI trap entry from the transaction's last progress (requirement: the
timeout plus 16 cycles):

================  =========================================  =============  =============
port              make target                                ftl            channel
================  =========================================  =============  =============
peripheral port   ``make test-top-<cfg>-fault_periph``       timeout + 4    timeout + 4
data master       ``make test-top-<cfg>-fault_axi_d``        timeout + 6    timeout + 6
instruction       ``make test-top-<cfg>-fault_axi_i``        timeout + 5    timeout + 5
master
================  =========================================  =============  =============

The data-master figure is the worst of its five cases (the reads and the device store +5, the
write-back +6).

``fault_inject`` also locks the page (``CTRL.LOCK``): a write of ``INJ_CTRL`` is then ignored
(``LOCK_VIOL``) and the next DTCM write takes no flip. Not tested: a D-cache data flip taken by
a fill, a scrub write or an AMO (the tests make a store hit the next data write); the injection
into two targets armed at once.
