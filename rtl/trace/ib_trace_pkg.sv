// ib_trace_pkg: definitions of the instruction trace: packet kinds and fields, register offsets
// and fields, the entry of the encoder's input FIFO, the packet passed to the buffer writer, and
// the pure functions that classify a retired instruction and build packet words.
// Types and functions only: no logic, no latency, no handshakes.
package ib_trace_pkg;

  import ib_pkg::*;
  import ib_isa_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Buffer words and packets
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TrWordW = 32;
  localparam int unsigned TrStartBit = 31;  // 1: header word of a packet
  localparam int unsigned TrKindLsb = 27;  // header bits 30:27
  localparam int unsigned TrMaxWords = 4;  // longest packet
  localparam int unsigned TrLenW = 3;  // packet length 1 .. 4
  localparam int unsigned TrMapBits = 22;  // branch bits per BMAP
  localparam int unsigned TrMapCntW = 5;
  localparam int unsigned TrMapCntLsb = 22;  // BMAP header bits 26:22
  localparam int unsigned TrShortBits = 26;  // JUMP/RET short difference D[26:1]
  localparam int unsigned TrLongBit = 26;  // JUMP/RET header: long form
  localparam int unsigned TrPeriodicBit = 26;  // SYNC header: periodic
  localparam int unsigned TrNmiBit = 26;  // TRAP header
  localparam int unsigned TrIntrBit = 25;
  localparam int unsigned TrTval31Bit = 24;
  localparam int unsigned TrCauseW = 16;  // TRAP header bits 15:0
  localparam logic [7:0] TrFormatVersion = 8'd1;

  typedef enum logic [3:0] {
    TRK_SYNC   = 4'h1,
    TRK_BMAP   = 4'h2,
    TRK_JUMP   = 4'h3,
    TRK_RET    = 4'h4,
    TRK_TRAP   = 4'h5,
    TRK_PRIV   = 4'h6,
    TRK_HALT   = 4'h7,
    TRK_RESUME = 4'h8,
    TRK_OVF    = 4'h9,
    TRK_GAP    = 4'hA
  } ib_trace_kind_e;

  // GAP reasons
  typedef enum logic [2:0] {
    TRGAP_FILTER  = 3'd0,
    TRGAP_TRIGGER = 3'd1,
    TRGAP_FLUSH   = 3'd2,
    TRGAP_DISABLE = 3'd3,
    TRGAP_RESET   = 3'd4
  } ib_trace_gap_e;

  // One packet from the packetizer to the buffer writer: words [0 .. len - 1], word 0 first.
  typedef struct packed {
    logic [TrLenW-1:0]                  len;
    logic [TrMaxWords-1:0][TrWordW-1:0] w;
  } ib_trace_pkt_t;

  // ---------------------------------------------------------------------------------------------
  // Encoder input: one entry per cycle with a packet to write
  // ---------------------------------------------------------------------------------------------
  // Instruction classes of a retired instruction (doc: "Instruction classes")
  typedef enum logic [2:0] {
    TRC_OTHER  = 3'd0,  // sequential or forward direct jump: nothing reported
    TRC_BRANCH = 3'd1,  // conditional branch, or backward direct jump: one BMAP bit
    TRC_IJUMP  = 3'd2,  // JALR, C.JR, C.JALR: JUMP
    TRC_RET    = 3'd3,  // MRET, MNRET: RET
    TRC_TRAP   = 3'd4   // exception, interrupt or NMI record: TRAP
  } ib_trace_class_e;

  typedef struct packed {
    logic            valid;    // a traced record
    ib_trace_class_e cls;
    logic            taken;    // branch bit
    logic [31:1]     pc;
    logic [31:1]     next_pc;
    ib_priv_e        priv;
  } ib_trace_rec_t;

  typedef struct packed {
    logic [TrMapBits-1:0] map;           // branch bits of earlier records, written first (BMAP)
    logic [TrMapCntW-1:0] map_cnt;       // ... their number (0: none)
    logic [31:1]          lastnext;      // next_pc of the last traced record before the items
    logic                 ovf;           // overflow: alone in its entry (with map and lastnext)
    logic                 close;         // close the stream before everything else
    ib_trace_gap_e        close_reason;
    logic                 halt;          // the core entered debug mode (after the close)
    logic [2:0]           halt_cause;
    logic [31:1]          dpc;
    logic                 resume;        // the core left debug mode (after the halt)
    ib_trace_rec_t [1:0]  rec;           // slot 0 then slot 1 (after the events)
    logic                 close_mid;     // close after slot 0 (before slot 1)
    ib_trace_gap_e        mid_reason;
    logic                 nmi;           // trap of the TRC_TRAP record (at most one a cycle)
    logic                 intr;
    logic [TrCauseW-1:0]  cause;
    logic [31:0]          tval;
  } ib_trace_entry_t;

  // ---------------------------------------------------------------------------------------------
  // Registers (byte offsets in the block; APB at 0x100 + offset, core-local page at offset)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TrOffW = 6;  // byte offset bits 5:0 of the 16-word block
  localparam logic [TrOffW-1:0] TrOffCtrl = 6'h00;
  localparam logic [TrOffW-1:0] TrOffStatus = 6'h04;
  localparam logic [TrOffW-1:0] TrOffWptr = 6'h08;
  localparam logic [TrOffW-1:0] TrOffRaddr = 6'h0C;
  localparam logic [TrOffW-1:0] TrOffRdata = 6'h10;
  localparam logic [TrOffW-1:0] TrOffRdataInc = 6'h14;
  localparam logic [TrOffW-1:0] TrOffSync = 6'h18;
  localparam logic [TrOffW-1:0] TrOffInfo = 6'h1C;
  localparam logic [TrOffW-1:0] TrOffR0Lo = 6'h20;
  localparam logic [TrOffW-1:0] TrOffR0Hi = 6'h24;
  localparam logic [TrOffW-1:0] TrOffR1Lo = 6'h28;
  localparam logic [TrOffW-1:0] TrOffR1Hi = 6'h2C;

  // TRCTRL bits
  localparam int unsigned TrCtrlEn = 0;
  localparam int unsigned TrCtrlMode = 1;
  localparam int unsigned TrCtrlTrigStart = 2;
  localparam int unsigned TrCtrlPrivM = 3;
  localparam int unsigned TrCtrlPrivU = 4;
  localparam int unsigned TrCtrlR0ModeLsb = 5;
  localparam int unsigned TrCtrlR1ModeLsb = 7;
  localparam int unsigned TrCtrlFlush = 16;
  localparam int unsigned TrCtrlClear = 17;

  // TRSTATUS bits
  localparam int unsigned TrStsStarted = 0;
  localparam int unsigned TrStsWrap = 1;
  localparam int unsigned TrStsStopped = 2;
  localparam int unsigned TrStsOvf = 3;
  localparam int unsigned TrStsBusy = 4;
  localparam int unsigned TrStsOpen = 5;

  localparam logic [15:0] TrSyncPeriodReset = 16'd64;

  // Address range modes (TRCTRL.R0MODE, R1MODE)
  typedef enum logic [1:0] {
    TRR_OFF     = 2'd0,
    TRR_INCLUDE = 2'd1,
    TRR_EXCLUDE = 2'd2,
    TRR_RSVD    = 2'd3   // behaves as off
  } ib_trace_range_e;

  // Configuration from the registers to the encoder (levels)
  typedef struct packed {
    logic                  en;
    logic                  stop_when_full;
    logic                  trig_start;
    logic                  priv_m;
    logic                  priv_u;
    ib_trace_range_e [1:0] range_mode;
    logic [1:0][31:0]      range_lo;
    logic [1:0][31:0]      range_hi;
    logic [15:0]           sync_period;
  } ib_trace_cfg_t;

  // ---------------------------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------------------------
  localparam logic [31:0] InsnMret = 32'h3020_0073;
  localparam logic [31:0] InsnMnret = 32'h7020_0073;

  // Class of a retired instruction (RET_INSN) from its encoding.
  function automatic ib_trace_class_e ib_trace_classify(logic [31:0] insn);
    ib_trace_class_e c;
    c = TRC_OTHER;
    if (insn[1:0] == 2'b11) begin
      unique case (insn[6:0])
        7'b1100011: c = TRC_BRANCH;
        // JAL: backward (immediate sign set, or zero: a jump to itself) takes a bit
        7'b1101111: c = (insn[31] || (insn[30:12] == '0)) ? TRC_BRANCH : TRC_OTHER;
        7'b1100111: c = TRC_IJUMP;
        default: begin
          if ((insn == InsnMret) || (insn == InsnMnret)) c = TRC_RET;
        end
      endcase
    end else begin
      unique case ({
        insn[15:13], insn[1:0]
      })
        // C.BEQZ, C.BNEZ
        5'b110_01, 5'b111_01: c = TRC_BRANCH;
        // C.J, C.JAL (RV32): backward when the immediate's sign bit is set, or zero
        5'b101_01, 5'b001_01: c = (insn[12] || (insn[11:2] == '0)) ? TRC_BRANCH : TRC_OTHER;
        // C.JR, C.JALR: rs1 != 0, rs2 == 0 (rs1 == 0 with bit 12 is C.EBREAK)
        5'b100_10:            c = ((insn[11:7] != '0) && (insn[6:2] == '0)) ? TRC_IJUMP : TRC_OTHER;
        default:              c = TRC_OTHER;
      endcase
    end
    return c;
  endfunction

  function automatic logic [TrWordW-1:0] ib_trace_hdr(ib_trace_kind_e kind, logic [26:0] payload);
    logic [TrWordW-1:0] w;
    w               = '0;
    w[TrStartBit]   = 1'b1;
    w[TrKindLsb+:4] = kind;
    w[26:0]         = payload;
    return w;
  endfunction

  function automatic logic [TrWordW-1:0] ib_trace_cont(logic [30:0] payload);
    return {1'b0, payload};
  endfunction

  // Packet with a header and one address word.
  function automatic ib_trace_pkt_t ib_trace_pkt_addr(ib_trace_kind_e kind, logic [26:0] payload,
                                                      logic [31:1] addr);
    ib_trace_pkt_t p;
    p      = '0;
    p.len  = TrLenW'(2);
    p.w[0] = ib_trace_hdr(kind, payload);
    p.w[1] = ib_trace_cont(addr);
    return p;
  endfunction

  // BMAP of cnt pending bits.
  function automatic ib_trace_pkt_t ib_trace_pkt_bmap(logic [TrMapBits-1:0] map,
                                                      logic [TrMapCntW-1:0] cnt);
    ib_trace_pkt_t        p;
    logic          [26:0] pl;
    pl                         = '0;
    pl[TrMapBits-1:0]          = map;
    pl[TrMapCntLsb+:TrMapCntW] = cnt;
    p                          = '0;
    p.len                      = TrLenW'(1);
    p.w[0]                     = ib_trace_hdr(TRK_BMAP, pl);
    return p;
  endfunction

  // SYNC: periodic (in an open stream) or a restart, with the PC and privilege of the record.
  function automatic ib_trace_pkt_t ib_trace_pkt_sync(logic periodic, ib_priv_e priv,
                                                      logic [31:1] pc);
    logic [26:0] pl;
    pl                = '0;
    pl[TrPeriodicBit] = periodic;
    pl[1:0]           = priv;
    return ib_trace_pkt_addr(TRK_SYNC, pl, pc);
  endfunction

  // TRAP: cause, tval, the PC of the record and the handler address.
  function automatic ib_trace_pkt_t ib_trace_pkt_trap(logic nmi, logic intr,
                                                      logic [TrCauseW-1:0] cause, logic [31:0] tval,
                                                      logic [31:1] pc, logic [31:1] handler);
    ib_trace_pkt_t        p;
    logic          [26:0] pl;
    pl               = '0;
    pl[TrNmiBit]     = nmi;
    pl[TrIntrBit]    = intr;
    pl[TrTval31Bit]  = tval[31];
    pl[TrCauseW-1:0] = cause;
    p                = '0;
    p.len            = TrLenW'(4);
    p.w[0]           = ib_trace_hdr(TRK_TRAP, pl);
    p.w[1]           = ib_trace_cont(pc);
    p.w[2]           = ib_trace_cont(tval[30:0]);
    p.w[3]           = ib_trace_cont(handler);
    return p;
  endfunction

  // JUMP or RET: difference from LAST, short form when it fits in 26 signed halfword bits.
  function automatic ib_trace_pkt_t ib_trace_pkt_jump(ib_trace_kind_e kind, logic [31:1] target,
                                                      logic [31:1] last);
    ib_trace_pkt_t        p;
    logic          [30:0] d;  // D[31:1]
    logic                 fits;
    d    = target - last;
    fits = (d[30:TrShortBits-1] == '0) || (d[30:TrShortBits-1] == '1);
    p    = '0;
    if (fits) begin
      p.len  = TrLenW'(1);
      p.w[0] = ib_trace_hdr(kind, {1'b0, d[TrShortBits-1:0]});
    end else begin
      p.len  = TrLenW'(2);
      p.w[0] = ib_trace_hdr(kind, 27'(1) << TrLongBit);
      p.w[1] = ib_trace_cont(d);
    end
    return p;
  endfunction

endpackage : ib_trace_pkg
