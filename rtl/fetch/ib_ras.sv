// ib_ras: return stack of Cfg.RasEntries return addresses (pc[31:1]) and a wrapping pointer to
// the next free entry (top = pointer - 1). Entries are flops without reset; the pointer is reset.
// Restore (commit redirect, EX mispredict, DE redirect, repair): the pointer and the top entry
// are set from a checkpoint (a wrong-path pop and push may have overwritten that entry), and
// then one push or pop of the restoring instruction is redone, in the same cycle, before the
// lookup. Entries below the top that the wrong path overwrote are not restored.
// Lookup: ptr_o and top_o reflect the restore of the cycle (the restored top and a value pushed
// by it are forwarded).
// Speculative push or pop (F1 grant) applies after the restore; pointer and entries are
// registered at the end of the cycle.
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

  logic [FeHwPcW-1:0] ent_q                                               [Entries];
  logic [   PtrW-1:0] ptr_q;
  logic [   PtrW-1:0] base;  // pointer after the restore's checkpoint
  logic [   PtrW-1:0] ptr_cur;  // pointer after the restore's push or pop
  logic [   PtrW-1:0] ptr_d;
  logic               rs_push;
  logic               rs_pop;

  assign rs_push = rs_valid_i && rs_push_i;
  assign rs_pop  = rs_valid_i && rs_pop_i && !rs_push_i;
  assign base    = rs_valid_i ? rs_ptr_i[PtrW-1:0] : ptr_q;

  always_comb begin
    ptr_cur = base;
    if (rs_push) begin
      ptr_cur = base + PtrW'(1);
    end else if (rs_pop) begin
      ptr_cur = base - PtrW'(1);
    end
  end

  // The top of a restore push is the value being written at base; without a push or pop the
  // top is the restored entry at base - 1.
  logic [PtrW-1:0] top_idx;

  assign top_idx = ptr_cur - PtrW'(1);

  always_comb begin
    if (rs_push) begin
      top_o = rs_push_addr_i;
    end else if (rs_valid_i && !rs_pop) begin
      top_o = rs_top_i;
    end else begin
      top_o = ent_q[top_idx];
    end
  end
  assign ptr_o = IbRasPtrW'(ptr_cur);

  always_comb begin
    ptr_d = ptr_cur;
    if (sp_push_i) begin
      ptr_d = ptr_cur + PtrW'(1);
    end else if (sp_pop_i) begin
      ptr_d = ptr_cur - PtrW'(1);
    end
  end

  // Entries: the restored top at base - 1, the restore push at base, the speculative push at
  // ptr_cur. The push of a restore goes to base and the speculative push then to base + 1, so
  // those two never meet (Entries >= 2); the speculative push may meet the restored top (after
  // a restore pop, or with two entries), and it is younger, so it is written last and wins.
  logic [PtrW-1:0] rs_top_idx;

  assign rs_top_idx = base - PtrW'(1);

  always_ff @(posedge clk_i) begin
    if (rs_valid_i) begin
      ent_q[rs_top_idx] <= rs_top_i;
    end
    if (rs_push) begin
      ent_q[base] <= rs_push_addr_i;
    end
    if (sp_push_i) begin
      ent_q[ptr_cur] <= sp_push_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else begin
      ptr_q <= ptr_d;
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
