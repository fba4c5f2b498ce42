// ib_l2_pkg: geometry, AXI IDs, control, error-injection and event-counter types of the shared
// L2 (doc/l2.rst). Two banks by line address bit 5; each set holds Ways entries of tag, line
// state and directory (presence per core, unique) under SECDED (39,32), and Ways lines of eight
// SECDED (39,32) data words. Constants, types and pure functions only: no logic, no latency.
package ib_l2_pkg;

  import ib_pkg::*;

  // Cores of the cluster and banks of the L2.
  localparam int unsigned L2Cores = 2;
  localparam int unsigned L2Banks = 2;
  localparam int unsigned L2BankW = 1;

  // Line geometry: 32 bytes, eight 32-bit words, each a SECDED (39,32) code word in the data
  // array; a line is one data-array word of 8 x 39 bits.
  localparam int unsigned L2LineBytes = 32;
  localparam int unsigned L2OffW = 5;
  localparam int unsigned L2Words = 8;
  localparam int unsigned L2CodeW = 39;
  localparam int unsigned L2LineW = L2Words * 32;  // line data bits
  localparam int unsigned L2LineCodeW = L2Words * L2CodeW;  // line code bits in the array

  // Interface widths. Requester IDs: the L1's AXI ID (4 bits) below a bit that names the cache of
  // the core (1: I-cache), set by the cluster where it joins the two caches of a core onto one
  // port. Snoop IDs: the bank and the transaction-table entry. AXI master IDs: 8 bits.
  localparam int unsigned L2ReqIdW = 5;
  localparam int unsigned L2TtabEntries = 8;  // transaction-table entries per bank
  localparam int unsigned L2TtabW = 3;
  localparam int unsigned L2SnpIdW = L2BankW + L2TtabW;
  localparam int unsigned L2AxiIdW = 8;

  // AXI IDs of the L2 master (one transaction outstanding per ID):
  //   L2AxiIdMshr + m      line read of MSHR m (m < L2Mshrs), WRAP burst, critical word first
  //   L2AxiIdWbb + w       line write of write-back buffer entry w (w < L2WbbEntries), INCR
  //   L2AxiIdNs + c        NoSnoop accesses of core c, reads on AR and writes on AW (one of
  //                        each at a time per core, in its order): an exclusive write carries
  //                        the ID of its exclusive read (AMBA AXI4, exclusive accesses)
  localparam int unsigned L2WbbEntries = 4;
  localparam logic [L2AxiIdW-1:0] L2AxiIdMshr = 8'd0;
  localparam logic [L2AxiIdW-1:0] L2AxiIdWbb = 8'd8;
  localparam logic [L2AxiIdW-1:0] L2AxiIdNs = 8'd12;
  localparam int unsigned L2AxiIdsUsed = 14;  // IDs 0 .. 13 are issued

  function automatic int unsigned l2_sets(ib_cfg_t cfg);  // sets per bank
    return cfg.L2Bytes / (cfg.L2Ways * L2LineBytes * L2Banks);
  endfunction

  function automatic int unsigned l2_index_w(ib_cfg_t cfg);
    return $clog2(l2_sets(cfg));
  endfunction

  function automatic int unsigned l2_tag_w(ib_cfg_t cfg);
    return 32 - L2OffW - L2BankW - l2_index_w(cfg);
  endfunction

  // Maintenance operations of the control port (by address: the line holding ctl_addr_i; whole:
  // every line of the L2). Each acts on the L1 copies first so that inclusion holds.
  typedef enum logic [1:0] {
    L2OP_INVAL = 2'd0,  // drop the line everywhere, dirty data lost (L1 copies invalidated)
    L2OP_CLEAN = 2'd1,  // write dirty data (L1 Modified copy first) to memory, keep the line
    L2OP_FLUSH = 2'd2   // clean, then drop the line everywhere
  } l2_op_e;

  // Error injection from the cluster register block. An armed target applies to its next write
  // and answers with a one-cycle done pulse, which disarms it (as ib_inject_t).
  typedef struct packed {
    logic                  data_arm;     // flip flip_mask over the next data word written
    logic                  tag_arm;      // flip flip_mask over the next tag/directory word written
    logic [IbEccWordW-1:0] flip_mask;    // bits of the 39-bit code word inverted (check: 38:32)
    logic                  axi_timeout;  // pulse: the next AXI transaction of the L2 expires
  } l2_inject_t;

  typedef struct packed {
    logic data_done;
    logic tag_done;
  } l2_inject_ack_t;

  // Error detectors, one event port each (several can fire in one cycle): per bank the tag and
  // directory read and the data read; on the AXI master a read bus error, a write bus error and
  // the timeouts of reads and of writes (expiries of several IDs in one cycle are reported one
  // per cycle, none lost).
  localparam int unsigned L2ErrTag0 = 0;  // bank 0 tag/directory (bank 1: L2ErrTag0 + 1)
  localparam int unsigned L2ErrData0 = 2;  // bank 0 data (bank 1: L2ErrData0 + 1)
  localparam int unsigned L2ErrAxiRd = 4;  // R with SLVERR or DECERR
  localparam int unsigned L2ErrAxiWr = 5;  // B with SLVERR or DECERR
  localparam int unsigned L2ErrRdTimeout = 6;
  localparam int unsigned L2ErrWrTimeout = 7;
  localparam int unsigned L2ErrDets = 8;
  // Syndrome field of a tag/directory event: bits 6:4 zero, bits 2:0 the way; data events carry
  // the SECDED syndrome of the first failing word, AXI events the AXI ID in bits 3:0.

  // Event-counter pulses (the cluster register block counts them). Per bank fields count one
  // event per bank and cycle, so both bits of a field can be set in one cycle.
  typedef struct packed {
    logic [L2Banks-1:0] lookup;      // a lookup pass of a core's transaction
    logic [L2Banks-1:0] hit;         // ... answered from the L2
    logic [L2Banks-1:0] miss;        // ... that allocated an MSHR
    logic [L2Banks-1:0] snoop;       // a snoop was sent (to either core)
    logic [L2Banks-1:0] back_inval;  // a victim held by an L1 was back-invalidated
    logic [L2Banks-1:0] victim_wb;   // a dirty victim entered the write-back buffer
    logic [L2Banks-1:0] ecc_fix;     // a single-bit error was corrected (tag or data)
    logic               axi_rd;      // an AR handshake
    logic               axi_wr;      // an AW handshake
  } l2_perf_t;

  // Line state in the tag array (one per way): valid line, fill pending (the way is allocated
  // to an outstanding MSHR and is never a victim), dirty against memory, the directory.
  typedef struct packed {
    logic               valid;
    logic               pend;
    logic               dirty;
    logic               uniq;   // one core may hold the line Exclusive or Modified
    logic [L2Cores-1:0] pres;   // cores whose D-cache may hold the line
  } l2_state_t;

  // Requesters of a bank: the two cores and the control walker.
  localparam int unsigned L2SrcW = 2;
  localparam logic [L2SrcW-1:0] L2SrcCtl = 2'd2;

  // Request into a bank (port or control): a coherent operation, or a maintenance operation of
  // the control walker (src L2SrcCtl, mop); data: the line of a WriteBack, word i at [32i+:32].
  typedef struct packed {
    logic [L2SrcW-1:0]       src;
    ib_coh_pkg::coh_req_op_e op;
    l2_op_e                  mop;
    logic [L2ReqIdW-1:0]     id;
    logic [31:0]             addr;
    logic [L2LineW-1:0]      data;
  } l2_breq_t;

  // A response of a bank to a core: a line (beats from crit on, in wrap order) or a completion.
  typedef struct packed {
    ib_coh_pkg::coh_rsp_kind_e kind;
    logic [L2ReqIdW-1:0]       id;
    ib_coh_pkg::coh_resp_e     resp;
    ib_coh_pkg::coh_grant_e    grant;
    logic [2:0]                crit;   // first beat
    logic [L2LineW-1:0]        data;
  } l2_rsp_t;

  // One response beat toward a core (data in the low AxiDataWidth bits).
  typedef struct packed {
    ib_coh_pkg::coh_rsp_kind_e kind;
    logic [L2ReqIdW-1:0]       id;
    logic [63:0]               data;
    logic                      last;
    ib_coh_pkg::coh_resp_e     resp;
    ib_coh_pkg::coh_grant_e    grant;
  } l2_beat_t;

  // Snoop to send (transaction table to snoop unit) and a collected snoop answer.
  typedef struct packed {
    ib_coh_pkg::coh_snp_op_e op;
    logic [31:5]             line;
    logic [L2TtabW-1:0]      idx;
  } l2_snpq_t;

  typedef struct packed {
    logic [L2TtabW-1:0] idx;
    logic               was_present;
    logic               data_valid;
    logic [L2LineW-1:0] data;
  } l2_sans_t;

  // NoSnoop access of a core toward the AXI master, and a write beat of one.
  typedef struct packed {
    logic                write;
    logic                excl;
    logic [L2ReqIdW-1:0] id;
    logic [31:0]         addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic                wrap;
    logic [3:0]          cache;
    logic                user;
  } l2_nsreq_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } l2_nsw_t;

  // Fill of an MSHR delivered to its bank.
  typedef struct packed {
    logic [L2TtabW-1:0] idx;
    logic               err;
    logic [L2LineW-1:0] data;
  } l2_fill_t;

  // Transaction-table entry (doc/l2.rst, transaction table). States: free; waiting in its
  // line's queue; ready for a lookup pass; in the pipeline; snooping (snoops to send and
  // answers awaited); snoop answers complete (ready for their installation pass); waiting for
  // its MSHR's fill; waiting for the core's acknowledge.
  typedef enum logic [2:0] {
    TT_FREE  = 3'd0,
    TT_WAIT  = 3'd1,
    TT_READY = 3'd2,
    TT_PIPE  = 3'd3,
    TT_SNOOP = 3'd4,
    TT_SDONE = 3'd5,
    TT_MISS  = 3'd6,
    TT_ACK   = 3'd7
  } l2_tt_state_e;

  typedef struct packed {
    l2_tt_state_e            st;
    logic [L2SrcW-1:0]       src;
    ib_coh_pkg::coh_req_op_e op;
    l2_op_e                  mop;
    logic [L2ReqIdW-1:0]     id;
    logic [31:0]             addr;
    logic                    err;         // the fill failed: answer SLVERR
    logic [2:0]              way;         // way of the line (fill pending or hit)
    logic                    way_valid;
    logic                    vict_valid;  // evicting vict_line (locked) from vict_way
    logic [31:5]             vict_line;
    logic [2:0]              vict_way;
    ib_coh_pkg::coh_snp_op_e snp_op;
    logic [L2Cores-1:0]      snp_mask;    // cores snooped
    logic [L2Cores-1:0]      snp_send;    // snoops to send
    logic [L2Cores-1:0]      snp_wait;    // snoops sent, answer awaited
    logic [L2Cores-1:0]      snp_pres;    // answers: was present
    logic                    snp_data;    // an answer carried the line (in the line buffer)
    logic [2:0]              retry;       // cycles before a retried lookup
  } l2_tt_t;

  // Passes of the bank pipeline.
  typedef enum logic [2:0] {
    PK_LOOKUP  = 3'd0,  // a transaction's lookup (first, retried, after a fill or snoops)
    PK_SNPINST = 3'd1,  // install the snoop answers of an entry
    PK_FILL    = 3'd2,  // install an MSHR's fill
    PK_SCRUB   = 3'd3,  // write a corrected line back
    PK_TAGRD   = 3'd4   // read a set's row for the control walker
  } l2_pass_e;

  // Beats of a line and the beat index of a byte address.
  function automatic int unsigned l2_beats(ib_cfg_t cfg);
    return L2LineBytes / (cfg.AxiDataWidth / 8);
  endfunction

  function automatic logic [2:0] l2_beat_of(ib_cfg_t cfg, logic [4:0] off);
    return (cfg.AxiDataWidth == 64) ? {1'b0, off[4:3]} : off[4:2];
  endfunction

  // Beat b of a line (data in the low AxiDataWidth bits).
  function automatic logic [63:0] l2_line_beat(ib_cfg_t cfg, logic [L2LineW-1:0] line,
                                               logic [2:0] b);
    if (cfg.AxiDataWidth == 64) return line[64*b[1:0]+:64];
    return {32'b0, line[32*b+:32]};
  endfunction

endpackage : ib_l2_pkg
