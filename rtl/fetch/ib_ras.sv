// ib_ras: return stack of Cfg.RasEntries return addresses (pc[31:1]) and a wrapping pointer to
// the next free entry (top = pointer - 1). Entries and pointer are reset; an entry no call has
// written holds the ITCM base, so a return predicted from it fetches a TCM block, never a bus
// address (the prediction is wrong and is repaired in EX).
// Restore (commit redirect, EX mispredict, DE redirect, repair): the pointer and the top entry
// are set from a checkpoint (a wrong-path pop and push may have overwritten that entry), and
// then one push or pop of the restoring instruction is redone, in the same cycle, before the
// lookup. Entries below the top that the wrong path overwrote are not restored.
// Lookup: ptr_o and top_o reflect the restore of the cycle (the restored top and a value pushed
// by it are forwarded) and the speculative push or pop of the last cycle.
// Speculative push or pop (F1 grant): registered as the pending operation and applied in the
// next cycle (pointer and entry written then, forwarded to that cycle's lookup), so the grant
// and the lookup's BTB result reach only the pending register. A restore drops the pending
// operation: it belongs to a block younger than the restoring instruction.
module ib_ras
  import ib_pkg::*;
  import ib_fetch_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Restore from a checkpoint
    input  logic                 rs_valid_i,
    input  logic [IbRasPtrW-1:0] rs_ptr_i,        // pointer before the restoring instruction
    input  logic [  FeHwPcW-1:0] rs_top_i,        // top entry (at rs_ptr_i - 1) before it
    input  logic                 rs_push_i,       // it is a call
    input  logic                 rs_pop_i,        // it is a return
    input  logic [  FeHwPcW-1:0] rs_push_addr_i,  // its return address
    // Speculative update (prediction of a granted fetch block)
    input  logic                 sp_push_i,
    input  logic                 sp_pop_i,
    input  logic [  FeHwPcW-1:0] sp_push_addr_i,
    // Lookup
    output logic [IbRasPtrW-1:0] ptr_o,           // pointer of this cycle (checkpoint)
    output logic [  FeHwPcW-1:0] top_o            // predicted return target
);

  localparam int unsigned Entries = Cfg.RasEntries;
  localparam int unsigned PtrW = $clog2(Entries);

  if (Entries < 2 || Entries > (1 << IbRasPtrW) || (Entries & (Entries - 1)) != 0)
  begin : g_entries_err
    $error("ib_ras: Cfg.RasEntries must be a power of two from 2 to 2**IbRasPtrW");
  end

  logic [FeHwPcW-1:0] ent_q[Entries];
  logic [PtrW-1:0] ptr_q;  // pointer without the pending operation
  logic [PtrW-1:0] base;  // pointer after the restore's checkpoint or the pending operation
  logic [PtrW-1:0] ptr_cur;  // pointer after the restore's push or pop
  logic rs_push;
  logic rs_pop;
  logic pd_push_q;  // pending speculative push (of the last cycle's grant)
  logic pd_pop_q;  // pending speculative pop
  logic [FeHwPcW-1:0] pd_addr_q;  // address of the pending push
  logic pd_push;  // the pending push is written in this cycle (no restore)

  assign rs_push = rs_valid_i && rs_push_i;
  assign rs_pop  = rs_valid_i && rs_pop_i && !rs_push_i;
  assign pd_push = pd_push_q && !rs_valid_i;

  always_comb begin
    if (rs_valid_i) begin
      base = rs_ptr_i[PtrW-1:0];
    end else if (pd_push_q) begin
      base = ptr_q + PtrW'(1);
    end else if (pd_pop_q) begin
      base = ptr_q - PtrW'(1);
    end else begin
      base = ptr_q;
    end
  end

  always_comb begin
    ptr_cur = base;
    if (rs_push) begin
      ptr_cur = base + PtrW'(1);
    end else if (rs_pop) begin
      ptr_cur = base - PtrW'(1);
    end
  end

  // The top of a restore push is the value being written at base; without a push or pop the
  // top is the restored entry at base - 1. Without a restore: the pending push's address, or
  // the entry below the pointer after the pending pop, or the entry below the pointer; each
  // index is formed from registers only.
  logic [PtrW-1:0] top_idx;  // ptr_cur - 1 after a restore pop
  logic [PtrW-1:0] top_q_idx;  // ptr_q - 1
  logic [PtrW-1:0] top_pop_idx;  // ptr_q - 2

  assign top_idx     = base - PtrW'(2);
  assign top_q_idx   = ptr_q - PtrW'(1);
  assign top_pop_idx = ptr_q - PtrW'(2);

  always_comb begin
    if (rs_push) begin
      top_o = rs_push_addr_i;
    end else if (rs_valid_i && !rs_pop) begin
      top_o = rs_top_i;
    end else if (rs_pop) begin
      top_o = ent_q[top_idx];
    end else if (pd_push_q) begin
      top_o = pd_addr_q;
    end else if (pd_pop_q) begin
      top_o = ent_q[top_pop_idx];
    end else begin
      top_o = ent_q[top_q_idx];
    end
  end
  assign ptr_o = IbRasPtrW'(ptr_cur);

  // Entries: the restored top at base - 1 and the restore push at base; without a restore the
  // pending push at ptr_q. The speculative operation of this cycle becomes the pending one.
  logic [PtrW-1:0] rs_top_idx;

  assign rs_top_idx = base - PtrW'(1);

  // Reset value of an entry: the ITCM base (halfword address).
  localparam logic [FeHwPcW-1:0] EntReset = Cfg.ItcmBase[31:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_q[e] <= EntReset;
      end
    end else begin
      if (rs_valid_i) begin
        ent_q[rs_top_idx] <= rs_top_i;
      end
      if (rs_push) begin
        ent_q[base] <= rs_push_addr_i;
      end
      if (pd_push) begin
        ent_q[ptr_q] <= pd_addr_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q     <= '0;
      pd_push_q <= 1'b0;
      pd_pop_q  <= 1'b0;
    end else begin
      ptr_q     <= ptr_cur;
      pd_push_q <= sp_push_i;
      pd_pop_q  <= sp_pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sp_push_i) begin
      pd_addr_q <= sp_push_addr_i;
    end
  end

  // Unused: checkpoint bits above the configured pointer width.
  logic unused_rs_ptr;
  assign unused_rs_ptr = ^rs_ptr_i;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_spec_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sp_push_i && sp_pop_i));
  a_rs_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_valid_i |-> (32'(rs_ptr_i) < Entries));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_ras
