// ib_fetch_pkg: structs passed between the modules of the front end (ib_fetch, ib_bpu,
// ib_realign). Widths are those of the largest shipped configuration; smaller configurations
// leave the upper bits of history, pointer and way fields zero.
// Constants and types only: no logic, no latency.
package ib_fetch_pkg;

  import ib_pkg::*;

  localparam int unsigned FeWayW = 3;  // BTB way index (up to eight ways)
  localparam int unsigned FeBlockW = 29;  // fetch block address, pc[31:3]
  localparam int unsigned FeHwPcW = 31;  // halfword address, pc[31:1]
  localparam int unsigned FeTgtEntries = 4;  // taken predictions held by the realignment buffer
  localparam int unsigned FeTakeCases = 3;  // instructions decode takes in a cycle: 0, 1 or 2
  // Fetch responses of a cycle: none, one segment, or the two segments of a double response
  localparam int unsigned FeRspCases = 3;
  localparam int unsigned FeRspNone = 0;
  localparam int unsigned FeRspOne = 1;
  localparam int unsigned FeRspTwo = 2;

  // Destinations of a registered redirect valid. Each producer registers one copy of its valid
  // per destination it drives (commit: all six; EX: the first four; decode and the realignment
  // buffer's repair: the first three), so that no single flop fans out across units.
  localparam int unsigned RdstFetch = 0;  // fetch: restart, next-pc selection, predictor
  localparam int unsigned RdstIc = 1;  // I-cache: abandon unanswered requests
  localparam int unsigned RdstItcm = 2;  // ITCM bank arbitration of the fetch port
  localparam int unsigned RdstDe = 3;  // decode and issue flush
  localparam int unsigned RdstEx = 4;  // EX and ME stage flush
  localparam int unsigned RdstLsu = 5;  // load-store unit flush
  localparam int unsigned RdFeN = 3;  // copies of a decode or repair redirect (fetch side)
  localparam int unsigned RdExN = 4;  // copies of an EX redirect
  localparam int unsigned RdCmN = 6;  // copies of a commit redirect
  typedef logic [RdCmN-1:0] ib_rdst_cm_t;  // commit redirect valid per destination
  typedef logic [RdExN-1:0] ib_rdst_ex_t;  // EX redirect valid per destination
  typedef logic [RdFeN-1:0] ib_rdst_fe_t;  // decode redirect or repair valid per destination

  // Segment of one fetch block: the halfwords start..last, with the prediction made for it in F1.
  typedef struct packed {
    logic [FeBlockW-1:0]  block;        // pc[31:3] of the block
    logic [1:0]           start;        // first halfword used
    logic [1:0]           last;         // last halfword used
    logic                 pred_valid;   // a BTB hit ends on halfword pred_off of the segment
    logic [1:0]           pred_off;     // last halfword of the predicted control transfer
    logic                 pred_taken;   // predicted taken (the segment ends at pred_off)
    logic [FeHwPcW-1:0]   pred_target;  // predicted target, pc[31:1]
    logic [FeWayW-1:0]    pred_way;     // BTB way of the hit
    logic [IbGhistW-1:0]  ghist;        // global history at the segment start
    logic [IbRasPtrW-1:0] ras_ptr;      // return-stack pointer at the segment start
    logic [FeHwPcW-1:0]   ras_top;      // return-stack top entry there
  } ib_fe_seg_t;

  // One halfword of the realignment buffer with the metadata of its segment. The target and way
  // of a taken prediction are held in the target FIFO of the buffer instead.
  typedef struct packed {
    logic [15:0]          data;
    logic [FeHwPcW-1:0]   pc;          // pc[31:1] of this halfword
    logic                 err;         // fetch error (bus, uncorrectable ECC)
    logic                 pred_end;    // the segment's BTB hit ends on this halfword
    logic                 pred_taken;
    logic [IbGhistW-1:0]  ghist;       // history before the prediction of an insn ending here
    logic [IbRasPtrW-1:0] ras_ptr;     // return-stack pointer before the segment's prediction
    logic [FeHwPcW-1:0]   ras_top;     // return-stack top entry then
  } ib_fe_hw_t;

  // Target and BTB way of a taken prediction held in the realignment buffer.
  typedef struct packed {
    logic [FeHwPcW-1:0] target;  // pc[31:1]
    logic [FeWayW-1:0]  way;
  } ib_fe_tgt_t;

  // Repair of an inconsistent prediction found at extraction.
  typedef struct packed {
    logic [FeHwPcW-1:0]   pc;       // restart pc[31:1]: the instruction's first halfword
    logic [FeHwPcW-1:0]   flag_pc;  // halfword that carried the prediction (BTB set)
    logic [FeWayW-1:0]    way;      // BTB way that made the prediction
    logic [IbGhistW-1:0]  ghist;    // checkpoint restored
    logic [IbRasPtrW-1:0] ras_ptr;
    logic [FeHwPcW-1:0]   ras_top;
  } ib_fe_repair_t;

endpackage : ib_fetch_pkg
