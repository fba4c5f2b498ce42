// ib_lsu_pkg: encodings and lane functions private to the load-store unit.
// The ME action of a memory uop (decided in EX), the ME register's fields, the reservation granule
// and the functions that give the byte lanes of an access and the replicated store data.
// Types, constants and pure functions only: no logic, no latency, no handshakes.
package ib_lsu_pkg;

  import ib_pkg::*;
  import ib_isa_pkg::*;

  // What ME does with a memory uop; decided in EX from the operation, the region of the address
  // and the alignment. A uop with an exception is LSK_NONE (it passes ME at once).
  typedef enum logic [2:0] {
    LSK_NONE  = 3'd0,  // nothing to do in ME (exception, CBO, no operation)
    LSK_READ  = 3'd1,  // load or LR from ITCM, DTCM or cacheable AXI memory
    LSK_STORE = 3'd2,  // store through the store buffer
    LSK_DEV   = 3'd3,  // load or store to a device region (oldest, non-posted)
    LSK_AMO   = 3'd4,  // atomic read-modify-write on DTCM or in the D-cache
    LSK_SC    = 3'd5,  // store-conditional on DTCM or in the D-cache
    LSK_FENCE = 3'd6,  // FENCE, FENCE.I: wait until the store buffer is empty
    LSK_DCOP  = 3'd7   // cache-block operation on AXI memory (D-cache sequenced port)
  } ib_lsu_kind_e;

  // The ME register: the memory uop as ME uses it (loaded when EX advances).
  typedef struct packed {
    ib_lsu_kind_e  kind;          // ME action
    ib_mem_op_e    op;            // memory operation
    ib_mem_size_e  size;          // access size
    logic          mem_unsigned;  // zero-extended load
    ib_amo_op_e    amo_op;        // AMO operation
    logic [31:0]   addr;          // effective address
    logic [3:0]    lanes;         // byte lanes in the 32-bit word
    logic [31:0]   wdata;         // store data replicated over the word
    ib_region_e    region;        // region of the address
    logic          exc;           // exception found in EX
    ib_exc_cause_e cause;         // its cause (or the access-fault cause of the operation)
    logic          cbo_flush;     // a cbo.inval performed as a flush
  } ib_lsu_me_t;

  // LR/SC reservation granule: 32 bytes.
  localparam int unsigned ResvGranuleLog2 = 5;
  localparam int unsigned ResvTagW = 32 - ResvGranuleLog2;

  // Address fields of a 64-bit memory word: the word address is bits [31:WordLsb]; bit HalfBit
  // selects the 32-bit half.
  localparam int unsigned WordLsb = 3;
  localparam int unsigned WordAddrW = 32 - WordLsb;
  localparam int unsigned HalfBit = 2;

  // Byte lanes of an access in its 32-bit word.
  function automatic logic [3:0] ib_lsu_lanes(ib_mem_size_e size, logic [1:0] offset);
    logic [3:0] mask;
    unique case (size)
      SIZE_B:  mask = 4'b0001;
      SIZE_H:  mask = 4'b0011;
      default: mask = 4'b1111;
    endcase
    return mask << offset;
  endfunction

  // Store data replicated over the 32-bit word, so that every lane of the access holds its byte.
  function automatic logic [31:0] ib_lsu_replicate(ib_mem_size_e size, logic [31:0] data);
    unique case (size)
      SIZE_B:  return {4{data[7:0]}};
      SIZE_H:  return {2{data[15:0]}};
      default: return data;
    endcase
  endfunction

  // True when the access is not naturally aligned.
  function automatic logic ib_lsu_misaligned(ib_mem_size_e size, logic [1:0] offset);
    unique case (size)
      SIZE_B:  return 1'b0;
      SIZE_H:  return offset[0];
      default: return offset != 2'b00;
    endcase
  endfunction

  // Byte lanes of a 32-bit access in the 64-bit word (half = address bit 2).
  function automatic logic [7:0] ib_lsu_lanes64(logic half, logic [3:0] lanes);
    return half ? {lanes, 4'b0000} : {4'b0000, lanes};
  endfunction

  // Expand byte enables to a bit mask.
  function automatic logic [31:0] ib_lsu_bytemask(logic [3:0] lanes);
    logic [31:0] mask;
    for (int unsigned b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{lanes[b]}};
    end
    return mask;
  endfunction

endpackage : ib_lsu_pkg
