Instruction trace
=================

This chapter specifies the instruction-trace unit: an encoder in the core clock domain that
takes the core's retirement port, filters, a packetizer, and an on-chip trace buffer that a
debugger reads over the APB debug port and software reads through a page of the core-local
register block. It is the contract between the RTL and the trace decoder of the testbench: the
packet format, the rules that decide which packets are written, and the registers are complete
here, so that a decoder can rebuild the retired PC stream from the buffer and the program image
without reading the RTL.

The trace is a branch trace: only what the program image cannot tell is written (the outcome of
conditional branches, the targets of indirect jumps and trap returns, traps, privilege changes,
debug halts and resumes, and the points where the traced stream starts and stops). The format
is the block's own; it borrows the ideas of the RISC-V Efficient Trace specification (branch
maps, differential addresses, periodic synchronization) but not its packet encoding.

Terms used below. A *record* is one entry of the retirement port (``ib_retire_t``): a retired
instruction (``RET_INSN``), an instruction that raised a synchronous exception (``RET_EXC``)
or an interrupt or NMI taken before the instruction at ``pc`` (``RET_INTR``). Records come in
retirement order, slot 0 before slot 1 of a cycle, up to two per cycle. ``len`` of an
instruction is 2 for a compressed encoding (``insn[1:0] != 2'b11``) and 4 otherwise.

Overview
--------

::

   retirement port (2 records/cycle)   debug status (halted, DPC)   registers (EN, FLUSH, ...)
        |                                   |                              |
   +----v-----------------------------------v------------------------------v----+
   | input stage: classify, trace triggers (start/stop), filters, events, map   |
   +----+-----------------------------------------------------------------------+
        | one entry per cycle with a packet to write (never stalls)
   +----v-----------------------------------+
   | input FIFO (Cfg.TraceFifoEntries)      |  full: entry dropped, OVERFLOW packet later
   +----+-----------------------------------+
        |
   +----v-----------------------------------+      +-----------------------------------+
   | packetizer: branch map, packets,       |----->| buffer controller: write pointer, |
   | periodic sync, staging of words        | word | wrap, stop-when-full, read port   |
   +----------------------------------------+      +----+------------------------------+
                                                        |  ib_ram_sp (Cfg.TraceBufBytes)
                                  APB debug registers --+-- core-local page LPAGE_TRACE

The encoder never stalls the core: it has no ready signal toward the retirement port. When the
input FIFO cannot take an entry, the entry is dropped and an overflow packet is written as soon
as there is room again; the stream then resynchronizes (section "Overflow").

Buffer words and byte order
---------------------------

The trace buffer holds ``SIZE`` 32-bit words (``TRINFO.SIZE``: ``Cfg.TraceBufBytes`` / 4,
2048 words in ftl, 256 in channel), word indices 0 .. ``SIZE`` - 1. The trace is a sequence of
words; a packet is one to four consecutive words (consecutive modulo ``SIZE`` in circular mode),
packets follow each other with no padding, and every packet starts with a header word.

Every word has a start bit, bit 31:

* bit 31 = 1: the word is the header of a packet: bits 30:27 are ``KIND``, bits 26:0 the
  header payload of that kind.
* bit 31 = 0: the word continues the packet whose header came before it; bits 30:0 are payload.

So a decoder that starts at any word (after a wrap of the circular buffer) finds the next packet
boundary by skipping words with bit 31 = 0. Reserved payload bits are written as 0; a decoder
ignores them.

Byte order: a word is read as one 32-bit register value (``TRRDATA``); bit numbers refer to that
value. When software copies the buffer to memory or a file it stores each word little-endian
(byte 0 = bits 7:0), first word first; the testbench's buffer image is that layout.

Addresses in packets are instruction addresses with bit 0 always 0: a packet carries
``addr[31:1]`` in 31 bits (``{field, 1'b0}`` restores it) or a difference in halfwords.

Packet kinds
------------

=====  ==========  =====  ==================================================================
KIND   name        words  meaning
=====  ==========  =====  ==================================================================
0x1    SYNC        2      full PC and privilege: the traced stream (re)starts, or a periodic
                          synchronization point
0x2    BMAP        1      branch map: outcomes of 1 to 22 conditional branches (and backward
                          direct jumps), oldest first
0x3    JUMP        1-2    target of an uninferable jump, as a difference from the last
                          reported address
0x4    RET         1-2    target of a trap return (MRET, MNRET), as a difference
0x5    TRAP        4      exception, interrupt or NMI: cause, tval, PC and handler address
0x6    PRIV        1      privilege change
0x7    HALT        2      the core entered debug mode; PC where it halted
0x8    RESUME      1      the core left debug mode
0x9    OVERFLOW    2      records were dropped; PC where the traced stream stops
0xA    GAP         2      the traced stream stops (filter, trigger stop, flush, disable)
other  reserved    -      never written
=====  ==========  =====  ==================================================================

Header and continuation layouts (``H`` = header word, ``W1`` .. ``W3`` = continuation words;
every continuation word has bit 31 = 0 and is listed by its bits 30:0):

SYNC (2 words)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         26     PERIODIC: 1 a periodic sync of an open stream; 0 the stream (re)starts
H         1:0    PRIV: privilege of the instruction at PC (0 U-mode, 3 M-mode)
W1        30:0   PC[31:1]: the PC of the next traced record
========  =====  =============================================================================

BMAP (1 word)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         26:22  COUNT: number of valid bits, 1 to 22
H         21:0   BITS: bit i is the outcome of the i-th reported branch of this map (bit 0 the
                 oldest): 1 taken, 0 not taken; bits at and above COUNT are 0
========  =====  =============================================================================

JUMP and RET (1 or 2 words). ``D`` = target - ``LAST`` modulo 2^32 (``LAST``: the last
reported address, below), a multiple of 2.

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         26     LONG: 0 short form (one word), 1 long form (two words)
H         25:0   short form: ``D[26:1]``, a signed number of halfwords: the target is
                 ``LAST + sign_extend({H[25:0], 1'b0})``; long form: 0
W1        30:0   long form only: ``D[31:1]``: the target is ``LAST + {W1[30:0], 1'b0}``
                 modulo 2^32
========  =====  =============================================================================

The short form is written when ``D``, read as a signed 32-bit number, lies in
[-2^26, 2^26 - 2]; otherwise the long form.

TRAP (4 words)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         26     NMI: the record is an NMI (cause is ``mncause``)
H         25     INTR: interrupt or NMI (``RET_INTR``); 0 a synchronous exception
H         24     TVAL31: bit 31 of tval
H         15:0   CAUSE: bits 15:0 of the cause written (``mcause`` or ``mncause``); bit 31 of
                 the cause is INTR; bits 30:16 are zero in this design and are not reported
W1        30:0   PC[31:1]: the PC of the trapping instruction (exception) or of the
                 instruction before which the interrupt or NMI was taken
W2        30:0   TVAL[30:0]: ``mtval`` written (0 for interrupts and NMI)
W3        30:0   HANDLER[31:1]: the address of the first instruction of the handler (the
                 record's ``next_pc``)
========  =====  =============================================================================

PRIV (1 word)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         1:0    PRIV: the privilege of the next traced record (0 U-mode, 3 M-mode)
========  =====  =============================================================================

HALT (2 words)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         2:0    CAUSE: ``DSTATUS.CAUSE`` at the halt (1 EBREAK, 2 trigger, 3 halt request,
                 4 step, 5 halt-on-reset)
W1        30:0   PC[31:1]: ``DPC`` at the halt (the next instruction to execute)
========  =====  =============================================================================

RESUME (1 word): no payload.

OVERFLOW (2 words)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
W1        30:0   PC[31:1]: the ``next_pc`` of the last record that entered the trace before
                 the drop (the PC of the first dropped record)
========  =====  =============================================================================

GAP (2 words)

========  =====  =============================================================================
word      bits   field
========  =====  =============================================================================
H         2:0    REASON: 0 filter (address range or privilege), 1 stop trigger, 2 flush
                 (``TRCTRL.FLUSH``), 3 disable (``TRCTRL.EN`` cleared), 4 core reset
W1        30:0   PC[31:1]: the ``next_pc`` of the last traced record
========  =====  =============================================================================

Instruction classes: what is inferable and what is reported
-----------------------------------------------------------

Each ``RET_INSN`` record is classified from its ``insn`` field (the original encoding; a
compressed instruction in bits 15:0):

===================  ========================================================  =============
class                instructions                                              reported as
===================  ========================================================  =============
branch               BEQ, BNE, BLT, BGE, BLTU, BGEU (opcode ``1100011``);      one BMAP bit
                     C.BEQZ, C.BNEZ
backward jump        JAL (opcode ``1101111``), C.J, C.JAL with an offset       one BMAP bit,
                     <= 0 (the immediate's sign bit set, or the immediate      always 1
                     zero: a jump to itself)
forward jump         JAL, C.J, C.JAL with an offset > 0                        nothing
                                                                               (inferable)
indirect jump        JALR (opcode ``1100111``), C.JR, C.JALR                   JUMP
trap return          MRET (``0x3020_0073``), MNRET (``0x7020_0073``)           RET
other                every other instruction (sequential: next PC = PC + len)  nothing
===================  ========================================================  =============

The branch bit is 1 when the record's ``next_pc`` differs from ``pc + len``, 0 otherwise (a
branch whose target is ``pc + len`` reads as not taken; its successor is the same either way).

Why backward direct jumps take a bit: every loop in the program must contain an edge to a lower
or equal address, and such an edge is a reported item (a branch bit, a backward-jump bit, a
JUMP, RET or TRAP). So between two reported items the path the decoder walks is acyclic, and a
PC where the trace says the stream stops is reached exactly once on it (section "Decoding").
Without the rule, a loop made only of jumps (``1: j 1b`` waiting for an interrupt) would retire
an unknown number of times.

``RET_EXC`` and ``RET_INTR`` records are reported by a TRAP packet, whatever the instruction.
An instruction that raised an exception did not execute: it has no branch bit and no JUMP.
Records carry no instructions of debug mode (abstract commands do not retire records).

Encoding rules
--------------

The encoder keeps this state: ``OPEN`` (the stream is synchronized: a SYNC has been written
and no HALT, OVERFLOW or GAP since), ``MAP`` (pending branch bits, 0 to 21 of them),
``LAST`` (last reported address), ``CURPRIV`` (privilege of the last traced record),
``LASTNEXT`` (``next_pc`` of the last traced record), ``NPKT`` (packets written since the last
SYNC) and ``SYNCREQ`` (a periodic SYNC is due). ``NPKT`` changes at most once a cycle (the one
packet of the cycle counts, or a SYNC restarts it), so ``ib_trace_pack`` compares it with the
period before the cycle's item walk, for the count unchanged and counted once, and the walk
selects the comparison (or none after a SYNC).

*Flushing the branch map*: if ``MAP`` holds at least one bit, write BMAP with those bits and
clear ``MAP``. The branch map is flushed before every packet other than BMAP, so a packet
never overtakes a branch bit: the packets are in retirement order.

A traced record r is *passed* when it needs a packet itself (it is not a branch, backward
jump, forward jump or other instruction; or ``OPEN`` is 0 or ``r.priv`` != ``CURPRIV`` before
it) or when a later item of its cycle writes a packet (the other slot's record is passed, or the
stream is closed between the two slots). A record that is not passed writes no packet; its bit,
if any, only joins ``MAP``.

For each traced record r, in retirement order:

1. If not ``OPEN``: write SYNC (PERIODIC 0, PC = ``r.pc``, PRIV = ``r.priv``); ``OPEN`` = 1.
   Else if ``SYNCREQ`` and r is passed: flush, write SYNC (PERIODIC 1, PC = ``r.pc``, PRIV =
   ``r.priv``).
   Else if ``r.priv`` != ``CURPRIV``: write PRIV (``r.priv``). (SYNC resets ``NPKT`` and
   ``SYNCREQ``; ``LAST`` = ``r.pc``.)
2. By record kind and class:

   * ``RET_EXC`` or ``RET_INTR``: flush, write TRAP; ``LAST`` = ``r.next_pc``.
   * branch, backward jump: append the bit to ``MAP``; when ``MAP`` holds 22 bits, write BMAP,
     and then, if ``SYNCREQ`` and no later item of r's cycle writes a packet, write SYNC
     (PERIODIC 1, PC = ``r.next_pc``, PRIV = ``r.priv``), the point after r.
   * indirect jump: flush, write JUMP with ``D`` = ``r.next_pc - LAST``; ``LAST`` =
     ``r.next_pc``.
   * trap return: flush, write RET with ``D`` = ``r.next_pc - LAST``; ``LAST`` =
     ``r.next_pc``.
   * forward jump, other: nothing.

3. ``CURPRIV`` = ``r.priv``; ``LASTNEXT`` = ``r.next_pc``.

So a periodic SYNC stands before the first passed record after ``SYNCREQ`` is set, or right
after the first full BMAP, whichever comes first; in either place its PC is a PC the stream
reaches after the last branch bit before it and before the next reported item, which is all the
decoder relies on (*Decoding*). Records that are not passed may come between the packet that set
``SYNCREQ`` and the SYNC.

*Closing the stream* (reason R): if ``OPEN``: flush, write GAP (REASON R, PC = ``LASTNEXT``),
``OPEN`` = 0. The stream is closed when a record is not traced (reason 0: the first record
outside the filters after a traced one), after the record that fired a stop trigger (reason
1), by ``TRCTRL.FLUSH`` (reason 2), when ``TRCTRL.EN`` is cleared (reason 3) and when the core
domain enters reset (reason 4: the trace unit is reset by the debug reset and keeps running; the
records after the core reset start at the boot address after a SYNC).

*Periodic sync*: every packet written other than SYNC increments ``NPKT``; when ``TRSYNC.PERIOD``
is not 0 and ``NPKT`` reaches it, ``SYNCREQ`` is set and the next traced record gets a
periodic SYNC (step 1). ``TRSYNC.PERIOD`` = 0 turns periodic sync off.

*Debug halt*: when the core enters debug mode while tracing is enabled (``TRCTRL.EN`` = 1 and
the buffer not stopped), after the records of that cycle: flush if ``OPEN``, write HALT
(CAUSE, PC = ``DPC``), ``OPEN`` = 0. *Resume*: when the core leaves debug mode while tracing is
enabled, write RESUME (the first traced record after it then gets a SYNC). HALT and RESUME are
written whatever the address, privilege and trigger filters say. A single step gives RESUME,
SYNC, the stepped record's packets, HALT.

*Overflow*: see the section "Overflow".

So the stream always has the form: a SYNC, then packets of traced records, then a closing
packet (HALT, OVERFLOW or GAP), then possibly packets that need no synchronization (RESUME,
HALT outside a traced stretch), then the next SYNC. The last stretch of the buffer may have no
closing packet: set ``TRCTRL.FLUSH`` (or clear ``TRCTRL.EN``) and wait for ``TRSTATUS.BUSY`` =
0 before reading the buffer to get one.

Decoding
--------

The rules above fix what a decoder does; this section states it as the algorithm the decoder
follows. It keeps ``POS`` (the PC of the next instruction it expects), ``OPEN`` and ``LAST``,
and reads the program image at ``POS``.

* Not ``OPEN``: skip every packet until a SYNC (note HALT and RESUME as events). On a SYNC:
  ``POS`` = ``LAST`` = PC, privilege = PRIV, ``OPEN``.
* ``OPEN``, take the instruction at ``POS``:

  - branch or backward jump: take the next bit of the current BMAP (read the next packet when
    the current map is used up; it must be a BMAP); the instruction retired; ``POS`` = its
    target when the bit is 1, ``POS + len`` when it is 0 (a backward jump's bit must be 1);
  - forward jump: retired; ``POS`` = its target;
  - indirect jump or trap return: every bit of the current map is used up; the next packet
    must be JUMP (RET for a trap return); the instruction retired; ``POS`` = ``LAST`` = the
    target;
  - other: retired; ``POS`` = ``POS + len``.

  Before taking an instruction, when every bit of the current map is used up, look at the next
  packet. If it is a *stop-point packet* (SYNC with PERIODIC 1, TRAP, HALT, OVERFLOW, GAP) with
  PC equal to ``POS``, the instructions before ``POS`` were all that retired before it: a
  periodic SYNC sets ``LAST`` = PC (and the privilege) and decoding goes on at ``POS``; TRAP
  reports the exception or interrupt at ``POS`` (the instruction at ``POS`` did not retire),
  then ``POS`` = ``LAST`` = HANDLER; HALT, OVERFLOW and GAP end the stretch (not ``OPEN``).
  A PRIV packet as next packet sets the privilege. A RESUME packet cannot come while ``OPEN``.
  Any other mismatch (a JUMP where a branch bit is expected, a stop-point PC never reached
  before the next reported instruction) is a decoding error.

A stop-point PC is reached exactly once between two reported items (the path between them is
acyclic: "Instruction classes"), so "the next packet's PC equals ``POS``" is the first time the
walk meets it. TRAP, HALT, OVERFLOW and GAP write the BMAP before them, so their PC is never
reached while branch bits are still pending.

Filters and trace triggers
--------------------------

A record is *traced* when all of these hold when it arrives:

* tracing is enabled (``TRCTRL.EN`` = 1), the buffer has not stopped (``TRSTATUS.STOPPED`` = 0)
  and tracing is started (``TRSTATUS.STARTED`` = 1, below);
* privilege: ``r.priv`` is M-mode and ``TRCTRL.PRIVM`` = 1, or U-mode and ``TRCTRL.PRIVU`` =
  1;
* address: with ``TRCTRL.R0MODE`` and ``TRCTRL.R1MODE`` (0 off, 1 include, 2 exclude, 3
  reserved, treated as off), range n holds ``r.pc`` when ``TRRnLO <= r.pc < TRRnHI``
  (unsigned); the record passes when no range is in include mode or some include-mode range
  holds ``r.pc``, and no exclude-mode range holds it.

Trace triggers. The trigger control register TCTRLn of the debug unit (:doc:`debug`,
"Triggers") gets a field TRACE in bits 11:10: 0 the trigger has the action of its ACTION bit
(breakpoint exception or halt) as before; 1 trace start; 2 trace stop; 3 reserved (as 0). As
ACTION, the TRACE field of a chain is that of its last trigger. A chain whose TRACE is 1 or 2
is a *trace chain*: the core does not check it (it never takes a breakpoint or halts; the
instruction executes normally), and the trace unit checks it on the records instead:

* on every ``RET_INSN`` record while ``TRCTRL.EN`` = 1 (traced or not);
* EXEC matches the record's ``pc``; LOAD matches a record with ``mem_valid`` = 1 and
  ``mem_we`` = 0 on ``mem_addr``; STORE one with ``mem_valid`` = 1 and ``mem_we`` = 1 on
  ``mem_addr`` (an AMO is reported with ``mem_we`` = 1 and matches STORE only); M and U match
  the record's privilege; MATCH, CHAIN and TADDR as in the debug chapter. A chain fires when all
  its triggers match the same record with the same kind of check (EXEC, or LOAD/STORE);
* a firing trace chain sets the HIT bit of each of its triggers, as a breakpoint does.

``STARTED`` is set when ``TRCTRL.EN`` is written from 0 to 1 with ``TRCTRL.TRIGSTART`` = 0, and
cleared when it is written with ``TRIGSTART`` = 1 (tracing then waits for a start trigger). A
record that fires a start chain sets ``STARTED`` before its own filter decision (the record is
traced if the other filters pass). A record that fires a stop chain is decided with the
``STARTED`` it found; after it ``STARTED`` is cleared and the stream is closed (GAP reason 1, if
open). Start and stop chains firing on the same record: start applies first, then stop.

Control: enable, flush, clear
-----------------------------

* ``TRCTRL.EN`` 0 to 1: tracing starts; the first traced record gets a SYNC. The buffer is
  not cleared: tracing appends after ``TRWPTR``.
* ``TRCTRL.EN`` 1 to 0: the stream is closed (GAP reason 3); nothing more is written after the
  packets in flight.
* ``TRCTRL.FLUSH`` (write 1, reads 0): with ``EN`` = 1 the stream is closed (GAP reason 2) and
  the next traced record gets a SYNC; with ``EN`` = 0 nothing happens.
* ``TRCTRL.CLEAR`` (write 1, reads 0): only with ``EN`` = 0 and ``TRSTATUS.BUSY`` = 0 (else
  ignored): ``TRWPTR`` = 0, ``WRAP``, ``STOPPED`` and ``OVF`` cleared, ``TRRADDR`` = 0. The
  buffer contents are not erased.
* ``TRSTATUS.BUSY`` = 1 while packets are on their way (an entry in the input FIFO, words in
  the packetizer, a close or event not yet written). After clearing EN, wait for BUSY = 0:
  every packet of the records that retired before is then in the buffer. While EN = 1 and the
  core retires instructions, BUSY may stay 1; after a FLUSH the GAP stands after the packets
  of the records that retired before the write, and ``TRWPTR`` passes it once it is written.
* Events (start, stop, flush, disable, halt, resume) pass through the input FIFO in order with
  the records, so their packets stand at the right place in the stream.

Trace buffer
------------

A one-port RAM (``ib_ram_sp``, 32-bit words, ``Cfg.TraceBufBytes`` bytes: 8 KiB in ftl, one
fakeram7_2048x39 with 7 bits unused; 1 KiB in channel, one fakeram7_256x32), written by the
packetizer one word per cycle and read by the read port of the registers. Contents survive
every reset (they are not initialized); the registers are reset by the debug reset, so the
trace of a program that ended in a core reset or watchdog reset stays readable.

* ``TRWPTR``: index of the word after the last complete packet. It advances only when the
  last word of a packet has been written; so the words before it hold complete packets only,
  also while tracing goes on. It wraps from ``SIZE`` - 1 to 0.
* Circular mode (``TRCTRL.MODE`` = 0): writing goes on past the end at word 0 and overwrites
  the oldest words; ``TRSTATUS.WRAP`` is set when ``TRWPTR`` first wraps. With ``WRAP`` = 1 the
  oldest word is at ``TRWPTR``; a decoder reads ``TRWPTR`` .. ``SIZE`` - 1, then 0 ..
  ``TRWPTR`` - 1, skips continuation words and waits for a SYNC.
* Stop-when-full mode (``TRCTRL.MODE`` = 1): a packet that does not fit in the words left
  (``SIZE`` - ``TRWPTR``, or none when ``WRAP`` = 1) is not written; ``TRSTATUS.STOPPED`` is
  set and nothing more is written (records are no longer traced) until ``CLEAR``. The buffer
  then holds the words 0 .. ``TRWPTR`` - 1; its last stretch has no closing packet. A packet
  that ends exactly at the last word moves ``TRWPTR`` to 0 and sets ``WRAP``: the buffer is
  full and holds words 0 .. ``SIZE`` - 1. So in both modes the words in the buffer, oldest
  first, are 0 .. ``TRWPTR`` - 1 when ``WRAP`` = 0, and ``TRWPTR`` .. ``SIZE`` - 1 then 0 ..
  ``TRWPTR`` - 1 when ``WRAP`` = 1.
* Reading: ``TRRADDR`` selects a word; ``TRRDATA`` reads it without side effect; ``TRRDATAI``
  reads it and then increments ``TRRADDR`` (from ``SIZE`` - 1 to 0). The read port fetches the
  word at ``TRRADDR`` into a holding register whenever ``TRRADDR`` changes or the packetizer
  writes that word, with priority over the packetizer's write; the value is valid 2 core cycles
  after the change. Accesses through either port are at least 3 core cycles apart (the APB
  crossing takes about 20; the core's device bridge answers a core-local access two cycles
  after accepting it and takes one access at a time), so a read always sees the current word.
  Reading while tracing is allowed: words before ``TRWPTR`` are complete packets; in circular
  mode, words the packetizer overwrites while they are read change under the reader (stop
  tracing first for a consistent copy).

Overflow
--------

The input FIFO holds ``Cfg.TraceFifoEntries`` entries (8 in ftl, 4 in channel). The input
stage pushes an entry only for a cycle that writes a packet: its events and its traced records
up to the last passed one, with the bits of ``MAP`` collected since the last entry (written
first) and ``LASTNEXT``; or, for a cycle with no packet item, the map alone when it reaches 22
bits (a 23rd bit of the cycle stays). The bits of records that are not passed are appended to
the input stage's
map and take no entry and no packetizer cycle. When an entry must be pushed and the FIFO is
full, the entry is dropped and an overflow is pending; from then on every cycle is dropped. In
the first cycle with room in the FIFO, an overflow entry is pushed instead of that cycle's entry
(whose records and events are dropped too), with the map and ``LASTNEXT`` as they were before
the first dropped cycle. The packetizer then: flushes, writes OVERFLOW (PC = ``LASTNEXT``, the
``next_pc`` of the last traced record taken before the drop), ``OPEN`` = 0, and sets
``TRSTATUS.OVF``. The next traced record gets a SYNC. Records, halts, resumes, flushes and
trigger firings in the dropped cycles are lost (a stop trigger still stops and a start trigger
still starts: the trigger state lives in the input stage; only their packets are lost). An
overflow when the stream was not open writes OVERFLOW too (PC = ``LASTNEXT``); a decoder that is
not ``OPEN`` ignores it.

Every entry writes at least one packet, and the packetizer writes one packet per cycle while the
packet queue has room; the buffer writer writes one word per cycle. So the FIFO fills only when
more words than one per cycle are written on average over the burst (a cycle with an indirect
jump costs up to 3 words with the BMAP before it, a trap up to 6, a periodic SYNC 2 more), or
while the read port takes the RAM.

Registers
---------

The same registers appear in two places:

* APB debug port: in the debug unit's map (:doc:`debug`, "Register map") at byte offsets
  ``0x100`` + offset below, through the same crossing and with the same rules (an unlisted
  offset or a write to a read-only register answers ``PSLVERR``; writes need all four strobes).
* Core-local page ``LPAGE_TRACE`` (page 4, ``Cfg.LocalBase + 0x4000``, default 0x2000_4000):
  at the offset below, M-mode only, with the rules of :doc:`registers` (unlisted offsets and
  U-mode accesses are access faults). Byte enables: a register is written only when all four
  byte enables are set (a partial write changes nothing and is not refused). ``TRRDATAI`` is
  the one register of the block whose read has a side effect.

Both ports see the same registers. A write from both ports to the same register in the same
cycle: the APB write takes effect. Two ``TRRDATAI`` reads in the same cycle return the same
word and increment ``TRRADDR`` once.

======  =========  ======  ===================================================================
offset  name       access  fields
======  =========  ======  ===================================================================
0x000   TRCTRL     RW      [0] EN; [1] MODE (0 circular, 1 stop-when-full); [2] TRIGSTART;
                           [3] PRIVM; [4] PRIVU; [6:5] R0MODE; [8:7] R1MODE; [16] FLUSH
                           (write 1, reads 0); [17] CLEAR (write 1, reads 0). Reset 0x18
                           (both privileges traced, everything else 0)
0x004   TRSTATUS   RO      [0] STARTED; [1] WRAP; [2] STOPPED; [3] OVF (an overflow since the
                           last CLEAR); [4] BUSY; [5] OPEN (the encoder's stream is open).
                           Reset 0
0x008   TRWPTR     RO      [15:0] write pointer (word index after the last complete packet).
                           Reset 0
0x00C   TRRADDR    RW      [15:0] read word index (bits past ``SIZE`` are written as 0 and
                           read 0). Reset 0
0x010   TRRDATA    RO      the word at TRRADDR
0x014   TRRDATAI   RO      the word at TRRADDR; the read increments TRRADDR
0x018   TRSYNC     RW      [15:0] PERIOD: packets between periodic SYNCs (0: none). Reset 64
0x01C   TRINFO     RO      [15:0] SIZE (words); [23:16] format version, 1
0x020   TRR0LO     RW      range 0 low bound (inclusive); bit 0 reads 0. Reset 0
0x024   TRR0HI     RW      range 0 high bound (exclusive); bit 0 reads 0. Reset 0
0x028   TRR1LO     RW      range 1 low bound. Reset 0
0x02C   TRR1HI     RW      range 1 high bound. Reset 0
======  =========  ======  ===================================================================

Other bits are reserved: written as 0, read 0. Configuration fields (MODE, TRIGSTART, PRIVM,
PRIVU, R0MODE, R1MODE, TRSYNC, TRRn) are meant to be written with ``EN`` = 0; written while
tracing, they apply to the records that arrive from the next cycle on. ``EN`` does the same:
a write applies to the records that reach the filters from the cycle after the write (the
records on the retirement port from the write's own cycle on, one register stage earlier).
A core store to ``TRCTRL`` is performed before its own record arrives, so the store that sets
``EN`` is the first record traced and the store that clears it is not traced (records that
retire in the same cycle as the store are treated as the store). The C header
``sw/include/ib_regs.h`` has the offsets and fields (``IB_TR_*``).

Configuration fields
--------------------

``ib_cfg_t`` gets ``TraceBufBytes`` (trace buffer size in bytes, a power of two from 1 KiB to
64 KiB; ftl 8192, channel 1024) and ``TraceFifoEntries`` (input FIFO entries, a power of two,
at least 2; ftl 8, channel 4), checked at elaboration by the trace unit.

Latency and bandwidth
---------------------

A passed record is pushed into the input FIFO one cycle after it appears on the retirement port
(one register stage, then the filters in front of the FIFO); a debug halt one cycle after that,
so that it follows the records of its cycle. A branch bit of a record that is not passed waits
in the input stage's map until the next entry (an item that writes a packet, a close of the
stream, or the map reaching 22 bits). The packetizer writes at most one word per cycle. Bits per
retired instruction of the FTL kernel are reported by the trace tests of :doc:`testplan`
(figure and make target there when measured).

Implementation
--------------

Files: ``rtl/trace/ib_trace_pkg.sv`` (packet kinds and fields, register offsets, the input
FIFO entry, instruction classes, packet-building functions), ``ib_trace_in.sv`` (input
registers, trace triggers, filters, events, overflow), ``ib_trace_pack.sv`` (packetizer),
``ib_trace_buf.sv`` (buffer RAM, write pointer, wrap, stop-when-full, read port),
``ib_trace_regs.sv`` (the registers and both ports), ``ib_trace.sv`` (the unit); file list
``rtl/trace.f``. The debug unit passes its offsets ``0x100``-``0x13C`` to the unit
(``trc_*`` ports of ``ib_dbg_regs``) and drives the trigger configuration twice: to the core
with the kinds of trace chains cleared, to the trace unit unchanged (``ib_dbg_trig_regs``).
``ib_dbg_sub`` (in ``ib_complex``) instances ``u_trace`` on the free-running clock with the debug
reset.

* Input stage: the two records and the debug status are registered; the trace triggers use
  sixteen ``ib_dbg_trig_cmp`` comparators (four triggers, PC and data address, two slots) and
  the address filters eight magnitude compares. It mirrors ``OPEN`` and ``CURPRIV`` of the
  stream to find the passed records, keeps the map of the records that are not passed (up to 21
  bits between cycles) and ``LASTNEXT``; an entry carries that map and ``LASTNEXT``, the two
  records (valid when passed; class, branch bit, PC, next PC, privilege; a passed record whose
  bit went to the map is marked as having none), the trap fields of the one trap record a cycle
  can hold, and the events (overflow, close before the records and between them, halt, resume).
  A map pushed alone carries, as its record, the point after the record of its 22nd bit (its
  ``next_pc`` and privilege), where the packetizer writes a periodic SYNC when one is due.
* Input FIFO: ``ib_fifo`` of ``Cfg.TraceFifoEntries`` entries (flops).
* Packetizer: walks the items of the head entry in the order of the encoding rules (the
  entry's map first, as a BMAP); at most one packet per cycle, and the items after it that need
  no packet in the same cycle. Its own map holds only the bits of an entry's records that a
  later packet of the same entry flushes, so it is empty between entries. A packet
  queue of two packets (``ib_fifo``) decouples it from the buffer writer.
* Buffer: ``ib_ram_sp`` of ``Cfg.TraceBufBytes`` / 4 words of 32 bits (ftl one
  fakeram7_2048x39, channel one fakeram7_256x32); the read port's RAM read has priority over
  the packet write, so a packet write waits a cycle when a read is due.

What was run: ``make lint`` and ``make elab`` in both configurations; a unit-level bench of
``ib_trace`` outside the repository, driving synthetic records, showed SYNC, BMAP, JUMP, RET,
TRAP, HALT, RESUME, OVERFLOW and GAP packets as the rules above give them for the address and
privilege filters, start and stop trace triggers, a halt and resume, overflow of the input
FIFO, stop-when-full, circular wrap, and read-out through both register ports. That bench
checked by inspection, not against a decoder. The timing of the packetizer's walk (a chain of
seven item steps in one cycle) has not been synthesized. At the top level the trace tests of
:doc:`testplan` (*Instruction trace*) decode the buffer with a decoder written from this chapter
and compare it with the retirement stream under a filter model written from the section
*Filters and trace triggers*; they run in ``make test`` in both configurations.

In ``trace_filter`` the unit and the filter model agree on every record in all seven
configurations. Its end-of-run check requires the last window to reach the last record the
filter model traces, and allows for records lost in an overflow: in configuration 6 the chained
store-address stop fires on the store right after the program's overflow loop; when that store's
record is dropped (*Overflow*: a stop trigger still stops) the stream ends with OVERFLOW at the
store's PC and no GAP, and the check accepts such an ending (the records lost are the ones from
the OVERFLOW's PC on, retired within 64 cycles of it). With the branch map in the input stage the
store is traced in both configurations (GAP reason 1 in the last window).

Throughput of the encoder (this source), ``trace_tput`` (``make test-top-<cfg>-trace_tput``):
the call loop of ``trace_call`` (six ``addi``, a ``jal`` to a function returning with ``ret``, 200
times, code in the ITCM) at the reset settings (PERIOD 64, circular) writes 430 words in 1,281
cycles in ftl (0.336 words a cycle, peak 0.433 over 50 cycles; channel 431 words in 1,280
cycles), and ``trace_addi`` (20 ``addi`` and a ``bnez``, 200 times) at PERIOD 1 writes 67 words
in 2,496 cycles (0.027 words a cycle; channel 2,433 cycles): no OVERFLOW, ``TRSTATUS.OVF`` clear,
every record decoded and matched (channel's call loop wraps its buffer: its tail). On the source
before the input stage's map the test failed in both configurations (ftl: 437 OVERFLOW packets on
the call loop, 12 records lost on the PERIOD 1 loop). Every test of
``TB_TRACE_TESTS`` passed in both configurations; ``trace_ovf`` (PERIOD 1, back-to-back
indirect jumps, above one word per cycle) still overflows (369 OVERFLOW packets in its ftl run,
71 in the wrapped last window of channel). ``trace_ftl_ipc``'s bandwidth is unchanged (139 / 13
words).
