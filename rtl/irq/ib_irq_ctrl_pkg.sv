// ib_irq_ctrl_pkg: interrupt controller and machine timer definitions: priority width, stack depth,
// selection-tree group size and the register offsets of the LPAGE_IRQ and LPAGE_TIMER pages
// (register map chapter of the specification).
package ib_irq_ctrl_pkg;

  // Priority levels 0 .. 7; 0 never interrupts.
  localparam int unsigned IrqPrioBits = 3;
  localparam int unsigned IrqPrioLevels = 1 << IrqPrioBits;
  // Running-level stack: one entry per open trap entry, as deep as the number of levels.
  localparam int unsigned IrqStackDepth = IrqPrioLevels;
  // Sources per group of the first selection stage.
  localparam int unsigned IrqGroupSize = 8;
  // Source number width of ib_irq_t.ext_id.
  localparam int unsigned IrqIdBits = 7;

  // LPAGE_IRQ offsets (bitmaps: two words each, word w at offset + 4w)
  localparam logic [11:0] IRQ_STATUS = 12'h000;
  localparam logic [11:0] IRQ_PENDING = 12'h008;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] IRQ_ACK = 12'h018;
  localparam logic [11:0] IRQ_SET = 12'h020;
  localparam logic [11:0] IRQ_CLR = 12'h028;
  localparam logic [11:0] IRQ_PSET = 12'h030;
  localparam logic [11:0] IRQ_PCLR = 12'h038;
  localparam logic [11:0] IRQ_MODE = 12'h040;
  localparam logic [11:0] IRQ_VECTOR = 12'h048;
  localparam logic [11:0] IRQ_HIGHEST = 12'h04C;
  localparam logic [11:0] IRQ_MER = 12'h050;
  localparam logic [11:0] IRQ_LEVEL = 12'h054;
  localparam logic [11:0] IRQ_PRIO = 12'h080;  // eight words

  // Register fields
  localparam int unsigned IRQ_MER_ME_BIT = 0;
  localparam int unsigned IRQ_MER_HIE_BIT = 1;
  localparam int unsigned IRQ_VEC_PRIO_LSB = 8;  // VECTOR, HIGHEST: priority field
  localparam int unsigned IRQ_VEC_VALID_BIT = 31;
  localparam int unsigned IRQ_LEVEL_DEPTH_LSB = 8;
  localparam int unsigned IRQ_LEVEL_OVF_BIT = 16;
  localparam int unsigned IRQ_LEVEL_UNF_BIT = 17;
  localparam int unsigned IRQ_PRIO_FIELD = 4;  // bits per source in a PRIO word

  // LPAGE_TIMER offsets
  localparam logic [11:0] TMR_MTIME = 12'h000;
  localparam logic [11:0] TMR_MTIMEH = 12'h004;
  localparam logic [11:0] TMR_MTIMECMP = 12'h008;
  localparam logic [11:0] TMR_MTIMECMPH = 12'h00C;
  localparam logic [11:0] TMR_MSIP = 12'h010;
  localparam logic [11:0] TMR_PRESCALE = 12'h014;
  localparam int unsigned TmrPrescaleBits = 16;

  // mip bit numbers carried by irq_ack_cause_o of the core
  localparam logic [4:0] IRQ_ACK_CAUSE_EXT = 5'd11;

endpackage : ib_irq_ctrl_pkg
