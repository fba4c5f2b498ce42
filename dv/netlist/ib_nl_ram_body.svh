// ib_nl_ram_body.svh: the one behavioral body of the netlist tests' fakeram models
// (dv/netlist/fakeram*.sv), included inside the model's module after its port list and its
// localparams Words and Bits. Icarus only, under the testbench ib_nl_tb (the models
// count unknown controls into ib_nl_tb.n_ram_x while ib_nl_tb.xcheck_on is set).
// Latency 1, one port, no write mask, as the macro's liberty view: on a rising clk with ce_in
// high, we_in high writes wd_in to mem[addr_in], we_in low reads mem[addr_in] onto rd_out,
// which holds while ce_in is low. Pessimistic where the macro is undefined, so that an unknown
// does not vanish in the model: rd_out is unknown after a write; an unknown ce_in or we_in
// makes rd_out and the addressed word unknown (every word if addr_in is unknown too); a read of
// an unknown address returns unknown. The array starts unknown (no initialization).

logic [Bits-1:0] mem[Words];

always @(posedge clk) begin
  if (ce_in !== 1'b0) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {Bits{1'bx}} : mem[addr_in];
    end else begin
      // A write, or a request that may be one.
      rd_out <= {Bits{1'bx}};
      if (^addr_in === 1'bx) begin
        for (int w = 0; w < Words; w++) mem[w] <= {Bits{1'bx}};
      end else begin
        mem[addr_in] <= (ce_in === 1'b1 && we_in === 1'b1) ? wd_in : {Bits{1'bx}};
      end
    end
  end
end

// Unknown controls while the testbench checks: ce_in at every edge, we_in and addr_in with a
// request.
always @(posedge clk) begin
  if (ib_nl_tb.xcheck_on && (ce_in !== 1'b0 && ce_in !== 1'b1 ||
                             ce_in === 1'b1 && ^{we_in, addr_in} === 1'bx)) begin
    ib_nl_tb.n_ram_x = ib_nl_tb.n_ram_x + 1;
    if (ib_nl_tb.n_ram_x <= 10) begin
      $display("XCHECK %m: unknown control at %0t (cycle %0d): ce_in %b we_in %b addr_in %h",
               $time, ib_nl_tb.cycle, ce_in, we_in, addr_in);
    end
  end
end
