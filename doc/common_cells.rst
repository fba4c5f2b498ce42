Common cells
============

The common cells in ``rtl/common`` are the only place where the design touches the technology
(RAM macros, clock-gate cell) or crosses a clock or reset domain. Every other unit uses them
instead of writing its own RAM, synchronizer or clock gate. Each cell carries its assertions at the
end of its module (``ifndef SYNTHESIS``); clocked cells use concurrent SVA, purely combinational
cells (no clock to sample) use deferred immediate assertions (``assert final``).

File lists:

* ``rtl/common.f``: simulation; includes the behavioral models of the RAM macros in
  ``rtl/common/tech``.
* ``rtl/common_syn.f``: synthesis; without the macro models. The macros and the ICG cell are
  liberty cells of the platform: read them as black boxes (``read_liberty -lib``) before the file
  list.

Both lists hold paths relative to the repository root (``-f`` from there). The packages
``ib_tech_pkg`` (macro shapes and selection functions) and ``ib_secded_pkg`` (Hsiao matrix) come
first.

The common cells take no ``Cfg`` parameter, except ``ib_axi_id_timeout`` (below): they do not
depend on the configuration, only on their own size parameters, which are checked at
elaboration.

RAM wrappers and macro mapping
------------------------------

ib_ram_sp
~~~~~~~~~

One-port synchronous RAM, ``#(Depth, Width)``. Ports ``clk_i``, ``req_i``, ``we_i``,
``addr_i[$clog2(Depth)-1:0]``, ``wdata_i[Width-1:0]``, ``rdata_o[Width-1:0]``.

* A read request (``req_i`` and not ``we_i``) in cycle *n* gives the word on ``rdata_o`` in cycle
  *n+1*; ``rdata_o`` then holds until the next read request.
* A write request writes the whole word (no write mask). After a write, ``rdata_o`` is undefined
  until the next read (the macro models scramble it; the flop version holds the old value).
* ``addr_i`` must be below ``Depth`` (asserted). ``Depth`` >= 2. Contents are undefined after
  power-up; nothing in the wrappers is reset.

ib_ram_1r1w
~~~~~~~~~~~

One-read-one-write synchronous RAM, ``#(Depth, Width)``, one clock. Write port ``we_i``,
``waddr_i``, ``wdata_i``; read port ``re_i``, ``raddr_i``, ``rdata_o``.

* Read latency one cycle; ``rdata_o`` holds until the next ``re_i``.
* A read and a write of the same word in the same cycle return the old word (read before write),
  for flops and macros alike.

Mapping rules
~~~~~~~~~~~~~

``ib_tech_pkg`` decides at elaboration:

* ``Depth * Width <= 4096`` bits: a flop array (``always_ff``), registered read. Yosys infers a
  memory of at most 4,096 bits, which the flow maps to flops.
* Larger: the array is tiled onto copies of one macro shape, ``Rows = ceil(Depth / MacroDepth)``
  deep and ``Cols = ceil(Width / MacroWidth)`` wide. The low address bits address the macro, the
  high bits select the row (chip enable of that row only; the row of the last read is registered
  and selects the output). Width is padded with zeros to ``Cols * MacroWidth``.
* The shape is the one with the lowest estimated placed area: ``tiles x ((x + 4 um) x (y + 4 um)
  + 100 um^2)``, with ``x`` and ``y`` the macro size from its LEF view, 2 um halo on each side
  (``MACRO_PLACE_HALO = 2 2``) and a fixed cost per instance for its pins and routing (which keeps
  the number of small macros down). Ties go to fewer tiles.
* One-port candidates: fakeram7_2048x39, fakeram7_256x32, fakeram7_256x34, fakeram7_128x64,
  fakeram7_64x21, fakeram7_64x25, fakeram7_64x28, fakeram7_256x256, fakeram7_64x256,
  fakeram_256x128, fakeram_256x64, fakeram_32x46, fakeram_512x8, fakeram_64x20, fakeram_64x22
  (pins ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``; no write mask).
* One-read-one-write candidates: fakeregfile_128x64, fakeregfile_32x46, fakeregfile_64x64 (pins
  ``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``,
  ``wdata_in``, ``wmask_in``; both clocks tied to ``clk_i``, mask tied to all ones). Every size
  can be tiled onto these, so a large ``ib_ram_1r1w`` never falls back to flops.

The row decode and the read-data row select are written once and used by both wrappers:
``ib_ram_row_dec #(Depth, MacroDepth)`` splits an address into the word inside a macro and the
row of macros and enables that row only (combinational; ``ib_ram_1r1w`` has one per port);
``ib_ram_row_mux #(Rows, Width, PadW)`` registers the row of the last read and selects that
row's macro outputs, dropping the padding columns. The generate structure of the wrappers
(``g_macro.g_row[r].g_col[c].g_m.u_macro``) is unchanged by them.

Results of the rule for the arrays the design is expected to use:

=========================  =======  ===================================================
array                      wrapper  mapping
=========================  =======  ===================================================
8192 x 39 (TCM half, ftl)  sp       4 x fakeram7_2048x39 (4 rows)
512 x 39 (TCM, channel)    sp       2 x fakeram_256x64 (2 rows, 25 bits unused)
1024 x 64                  sp       4 x fakeram_256x64 (4 rows)
4096 x 39                  sp       2 x fakeram7_2048x39 (2 rows)
256 x 21 (tag way)         sp       1 x fakeram7_256x32
128 x 21, 64 x 64          sp       flops
256 x 64                   1r1w     2 x fakeregfile_128x64 (2 rows)
1024 x 2, 32 x 46          1r1w     flops
=========================  =======  ===================================================

Macro models and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The platform ships no usable simulation model of the macros, so ``rtl/common/tech`` holds one
behavioral model per macro, in a file and module named exactly as the macro, with its pins. The
three register-file models share one body, ``rtl/common/tech/ib_fakeregfile_body.svh``,
included after each model's port list and its ``Words`` and ``Bits`` (``rtl/common.f`` adds
``rtl/common/tech`` to the include path). A
model is synchronous with latency one, holds ``rd_out`` while ``ce_in`` is low, scrambles
``rd_out`` after a write and does not initialize its array (random under Verilator's
``--x-initial unique``). Synthesis leaves the models out and sees the macros as black boxes.

Every array (flop version and models) is called ``mem``; a test injects a bit error by writing it
hierarchically:

* flops: ``<ram>.g_flop.mem[addr]``
* macros: ``<ram>.g_macro.g_row[r].g_col[c].g_m.u_macro.mem[addr % MacroDepth]`` with
  ``r = addr / MacroDepth``; column ``c`` holds data bits ``[c*MacroWidth +: MacroWidth]``.

ib_clock_gate
-------------

Ports ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``. ``clk_o`` is ``clk_i`` gated by
``en_i | test_en_i`` latched while ``clk_i`` is low (glitch-free, no latency). Synthesis
(``SYNTHESIS`` defined): an ``ICGx1_ASAP7_75t_R`` cell (``CLK``, ``ENA``, ``SE``, ``GCLK``).
Simulation: a behavioral latch and AND gate. Note: the ASAP7 platform lists ``ICG*`` in its
``DONT_USE_CELLS``; a flow that uses this cell must take it off that list.

SECDED (39,32): ib_secded_enc, ib_secded_dec
--------------------------------------------

Hsiao code: 32 data bits in code bits [31:0], 7 check bits in [38:32]. Combinational, no latency.

Parity-check matrix ``H`` (7 x 39): column *j* is the syndrome caused by a flip of code bit *j*.

* Check bit *k* (code bit 32 + *k*): the unit vector with bit *k* set (weight 1).
* Data bit *j*: ``HsiaoDataCol[j]`` in ``ib_secded_pkg``, weight 3. The 32 columns are the 7-bit
  values of weight 3 in ascending order, except ``7'h07``, ``7'h38`` and ``7'h43``:

  ====  =====  ====  =====  ====  =====  ====  =====
  bit   col    bit   col    bit   col    bit   col
  ====  =====  ====  =====  ====  =====  ====  =====
  0     0x0b   8     0x1c   16    0x32   24    0x52
  1     0x0d   9     0x23   17    0x34   25    0x54
  2     0x0e   10    0x25   18    0x45   26    0x58
  3     0x13   11    0x26   19    0x46   27    0x61
  4     0x15   12    0x29   20    0x49   28    0x62
  5     0x16   13    0x2a   21    0x4a   29    0x64
  6     0x19   14    0x2c   22    0x4c   30    0x68
  7     0x1a   15    0x31   23    0x51   31    0x70
  ====  =====  ====  =====  ====  =====  ====  =====

* Row weights over the data bits are 13, 13, 14, 14, 14, 14, 14 (rows 0 to 6): each check bit is
  an XOR of 13 or 14 data bits. The table is written by hand (no generator).

Encoder ``ib_secded_enc``: ``data_i[31:0] -> code_o[38:0]``, check bit *k* = XOR of the data bits
whose column has bit *k* set.

Decoder ``ib_secded_dec``: ``code_i[38:0] -> data_o[31:0], syndrome_o[6:0], single_err_o,
double_err_o``. Syndrome = received check bits XOR check bits of the received data.

==========================================  ==============  ===========  ===========
syndrome                                    ``data_o``      single_err   double_err
==========================================  ==============  ===========  ===========
zero                                        received        0            0
equal to data column *j*                    bit *j* fixed   1            0
weight 1 (check bit flipped)                received        1            0
even weight, non-zero (two flips)           received        0            1
odd weight matching no column (>= 3 flips)  received        0            1
==========================================  ==============  ===========  ===========

ib_parity
---------

``#(Width)``: ``parity_o = ^data_i``, the even-parity bit (``{parity_o, data_i}`` has an even
number of ones). Combinational.

ib_late_mux
-----------

``out_o = sel_i ? d1_i : d0_i`` for a select that arrives late in the cycle, its two data inputs
formed by the caller from early terms. The module carries the ``keep_hierarchy`` attribute:
synthesis maps it as a module of its own, so the select stays the last gate (logic optimization
does not know when a port arrives and would merge the select into the data cones). Used for the
LSU's ME stall, selected by the D-cache's answer valid (chapter "Load-store unit", *Stall
conditions*), for the LSU's ITCM and DTCM request valids, selected by the EX read's port (the
EX advance and the forwarded base register's region), and for its device request valid, selected
by the flush.
Combinational.

ib_fifo
-------

``#(Depth, type T, bit FallThrough = 0)``; ports ``clk_i``, ``rst_ni``, ``flush_i``,
``push_valid_i``, ``push_ready_o``, ``push_data_i``, ``pop_valid_o``, ``pop_ready_i``,
``pop_data_o``, ``count_o[$clog2(Depth+1)-1:0]``.

* Flop storage, any ``Depth`` >= 1; pointers wrap by comparison with ``Depth - 1``.
* ``push_ready_o`` = not full; it does not depend on ``pop_ready_i`` (a full FIFO does not take a
  push in the cycle it is popped).
* ``FallThrough = 0``: an entry is poppable from the cycle after its push; all outputs are
  registered. ``FallThrough = 1``: an empty FIFO passes ``push_data_i`` to ``pop_data_o`` in the
  same cycle and does not store it if it is popped at once.
* A presented entry stays, unchanged, until popped. ``flush_i`` empties the FIFO and drops a push
  of the same cycle.
* Assertions: count within ``Depth``, no write when full, no read when empty, count consistent
  with the pointers and with the handshakes, output stable until popped.

ib_spill_reg
------------

``#(type T)``; ports ``clk_i``, ``rst_ni``, ``flush_i``, ``in_valid_i``, ``in_ready_o``,
``in_data_i``, ``out_valid_o``, ``out_ready_i``, ``out_data_o``. A two-entry register slice: the
output register and a spill register that takes the transfer accepted while the output stalls.
``in_ready_o`` (spill register empty) and ``out_valid_o`` come from flops, so the slice cuts both
the forward and the ready path. Latency one cycle, one transfer per cycle. ``flush_i`` drops both
entries.

Arbiters: ib_arb_rr, ib_arb_prio
--------------------------------

``ib_arb_prio #(N)``: fixed priority, requester 0 highest; ``gnt_o`` is the lowest set bit of
``req_i`` (combinational, a prefix-OR chain).

``ib_arb_rr #(N)``: round robin; ports ``clk_i``, ``rst_ni``, ``req_i``, ``gnt_o``,
``advance_i``. ``gnt_o`` is combinational from ``req_i`` and a pointer, held as a thermometer mask
of the requesters at or above it: the lowest requester at or above the pointer wins, else the
lowest requester overall. ``advance_i`` (grant used) moves the pointer past the granted requester.
With ``advance_i`` on every used grant, a requester that keeps requesting waits at most N - 1
grants to others. Assertions: one-hot grant, grant only with a request, some grant whenever there
is a request.

ib_lzc
------

``#(Width, bit Trailing = 0)``: ``in_i -> cnt_o[$clog2(Width):0], empty_o``. Counts leading
zeros (from bit ``Width-1`` down) or trailing zeros (from bit 0 up); ``cnt_o = Width`` and
``empty_o = 1`` for a zero input. A binary tree of ``$clog2(Width)`` levels; each node keeps a
found flag and the index of the first one bit of its half. Combinational.

Synchronizers
-------------

ib_sync
~~~~~~~

``#(Stages = 2, ResetValue = 0, Width = 1)``: ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``. A chain of
``Stages`` flops per bit, reset to ``ResetValue``. Latency ``Stages`` to ``Stages + 1`` cycles.
Bits are synchronized independently: only for levels, toggles or Gray codes.

ib_rst_sync
~~~~~~~~~~~

``clk_i``, ``rst_ni``, ``test_mode_i``, ``rst_no``. Asynchronous assertion (``rst_no`` falls with
``rst_ni``), synchronous release after two rising edges of ``clk_i``. ``test_mode_i`` bypasses the
flops (``rst_no = rst_ni``) for scan test.

ib_cdc_pulse
~~~~~~~~~~~~

``src_clk_i``, ``src_rst_ni``, ``src_pulse_i``, ``dst_clk_i``, ``dst_rst_ni``, ``dst_pulse_o``.
Each source pulse flips a toggle flop; the level crosses through ``ib_sync`` and each change of
the synchronized level gives a one-cycle destination pulse, 2 to 3 destination cycles later.
Minimum spacing of source pulses: 2 destination clock periods plus 1 source clock period; closer
pulses are merged or lost (no handshake back). Both resets are asserted together.

ib_cdc_handshake
~~~~~~~~~~~~~~~~

``#(type T)``; ``src_clk_i``, ``src_rst_ni``, ``src_valid_i``, ``src_ready_o``, ``src_data_i``,
``dst_clk_i``, ``dst_rst_ni``, ``dst_valid_o``, ``dst_ready_i``, ``dst_data_o``. Four-phase
request/acknowledge:

1. Idle (``src_ready_o`` high): a source transfer captures ``src_data_i`` in a source register and
   raises the request.
2. The synchronized request makes the destination capture the source register (stable while the
   request is up) and raise ``dst_valid_o``.
3. The destination transfer raises the acknowledge; the synchronized acknowledge drops the
   request.
4. The synchronized low request drops the acknowledge; the synchronized low acknowledge makes the
   source ready again.

One transfer per full handshake (about two synchronizer round trips). The data path from the
source register to the destination register is a multi-cycle path: constrain it with a maximum
delay of one destination clock period. Both resets are asserted together.

ib_axi_id_timeout
-----------------

Per-ID progress timeout of one AXI master's outstanding transactions on one response channel (R
for reads; B for writes, where the AW/W handshakes count as progress too). It is the one common
cell that takes the configuration: ``#(ib_cfg_t Cfg, IdW = Cfg.AxiIdWidth, IdsUsed = 2**IdW)``
(it imports ``ib_pkg``, so the packages are read before ``rtl/common.f``). IDs at or above
``IdsUsed`` are never started (asserted) and carry no counter, so a master that issues only a few
IDs pays only for those. Each ID has at most one transaction outstanding.

==========================  ====================================================================
port                        meaning
==========================  ====================================================================
``start_valid_i``,          address handshake of a transaction with this ID (the ID is neither
``start_id_i``              outstanding nor quarantined: asserted)
``progress_valid_i``,       a handshake that counts as progress for the ID (R beat; W beat or B)
``progress_id_i``
``done_valid_i``,           the transaction's last handshake (R with RLAST, or B); may coincide
``done_id_i``               with a progress handshake of the same beat
``limit_i[31:0]``           cycles without progress before expiry; 0 disables expiry (registered:
                            a change takes effect one cycle later)
``force_i``                 injection pulse: the next transaction started (in this cycle or
                            later) expires in its first cycle without progress
``expire_o[2**IdW-1:0]``    one-cycle pulse: the ID expired this cycle
``quarantine_o[...]``       expired, its late transaction has not had its last handshake yet
``busy_o[...]``             outstanding: started, not done, not expired
==========================  ====================================================================

Timing. The counter of an ID restarts at zero on the start and on every progress or last
handshake, and counts each following cycle without one (saturating). In the ``limit_i``-th cycle
without a handshake for the ID, ``expire_o`` pulses: with the start in cycle *s* and no beat,
expiry is in cycle *s + limit*. A handshake for the ID in the cycle its counter expires wins: it
is a normal response and no expiry is raised. ``expire_o`` is combinational from the registered
counters and the current cycle's handshakes; ``busy_o`` and ``quarantine_o`` are registered
(``busy_o`` falls and ``quarantine_o`` rises in the cycle after the expiry).

The master's duties at expiry: complete the transaction to its requester with an error (as
SLVERR) in the cycle of ``expire_o`` or later, raise an error event (``EKIND_TIMEOUT``, with the
transaction's address), issue no new transaction with a quarantined ID, and drop the late beats of
a quarantined ID (quarantine clears with the late transaction's last handshake, which the master
still reports on ``done_valid_i``). Handshakes of an ID that is neither outstanding nor
quarantined are ignored by the cell; the master decides what to do with such a beat.

Assertions: start only of a free, issued ID; no expiry of an ID that is not outstanding or in the
cycle of its handshake; outstanding and quarantined exclusive; an expired ID is quarantined in the
next cycle; known control inputs.

Verification
------------

``dv/common/common.mk`` provides three targets (run from the repository root):

* ``lint-common``: Verilator ``-Wall`` and slang on ``ib_common_lint_top``, which instantiates
  every cell in the configurations the design uses.
* ``test-common``: self-checking Verilator tests (assertions on, random initial state, seeds 1
  and 2), each ending with ``PASS <name>``:

  - ``tb_secded``: an independent model of the code built from the definition above (it checks
    the Hsiao properties of its matrix and computes syndromes as matrix products); every single
    flip of 39 bits and random double flips for 2,000 random and corner words, all double flips
    for six words, triple flips never reported clean;
  - ``tb_fifo``: eight depth and fall-through configurations against a queue model with changing
    rates, flushes and asynchronous resets in traffic;
  - ``tb_arb``: all request vectors of ``ib_arb_prio`` and a round-robin model for
    ``ib_arb_rr`` with a fairness bound, N = 1, 2, 3, 5, 8;
  - ``tb_ram``: both wrappers against an associative-array model in flop and macro
    configurations (4096 x 39, 1024 x 64, 512 x 39, 3000 x 39, 256 x 21, 128 x 100; 1r1w
    256 x 64, 64 x 100, 100 x 50), read hold, read-during-write, the mapping, and bit errors
    injected through the documented paths;
  - ``tb_cdc``: ``ib_cdc_pulse``, ``ib_cdc_handshake`` and ``ib_sync`` between unrelated,
    jittered clocks in three frequency ratios with a reset in traffic; ``ib_rst_sync``;
  - ``tb_misc``: ``ib_lzc`` and ``ib_parity`` (exhaustive up to 16 bits), ``ib_spill_reg``
    (queue model, full throughput), ``ib_clock_gate`` (behavioral model).
* ``formal``: SymbiYosys (``abc pdr``, unbounded) on ``dv/formal/ib_fifo.sby`` (depths 1, 3, 4,
  registered and fall-through: no overflow, no underflow, count consistent with the handshakes
  and ``push_ready_o``) and ``dv/formal/ib_arb.sby`` (N = 1, 3, 4, 5: one-hot grant, grant only
  with a request, a grant for any request, fixed-priority order, round-robin fairness). The same
  properties are concurrent SVA in the cells (deferred assertions in ``ib_arb_prio``).
  ``dv/formal/ib_secded.sby`` proves the SECDED pair (every single-bit error of any word
  corrected, every double-bit error detected, no false error) and
  ``dv/formal/ib_axi_id_timeout.sby`` the timeout cell (expiry, outstanding and quarantine state
  of two IDs against a reference, unbounded); their properties run again as concurrent SVA in
  ``tb_formal_sva`` (:doc:`verification`, *Formal proofs*). ``make formal`` also proves the debug
  trigger comparator (``dv/formal/ib_dbg_trig_cmp.sby``, :doc:`debug`), the interrupt selection
  tree and the store buffer.

All three targets passed when this was written. One-line planted faults, each applied to a copy
and run against its test, were caught in every cell except the behavioral-only paths listed
below (the tests by their own checks or by the cells' assertions, the proofs of ``ib_fifo`` and
``ib_arb_rr`` by a failing property). Not run: gate-level simulation of the cells, synthesis of
the cells alone, and the ``SYNTHESIS`` branch of ``ib_clock_gate`` in simulation.
