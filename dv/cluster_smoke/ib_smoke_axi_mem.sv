// ib_smoke_axi_mem: behavioral AXI4 memory slave of the cluster smoke bench, written from the
// AXI4 specification (AMBA AXI and ACE, chapters A3 and A4): INCR and WRAP bursts of the bus
// width, any IDs; reads and writes each served one burst at a time in the order of their
// address handshakes (a legal subset of the ordering rules). Addresses inside
// [Base, Base + Bytes) read and write the byte array (cleared, then loaded from the file of the
// plusarg +IMAGE=<vmem>: objcopy verilog format, addresses relative to Base); others answer
// DECERR. Exclusive accesses answer OKAY
// (no monitor). AWREADY, WREADY and ARREADY are high; RVALID and BVALID follow the queues.
module ib_smoke_axi_mem #(
    parameter int unsigned        Dw    = 64,
    parameter int unsigned        Iw    = 8,
    parameter int unsigned        Bytes = 128 * 1024,
    parameter logic        [31:0] Base  = 32'h8000_0000
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // Write address, data, response
    input  logic [  Iw-1:0] awid_i,
    input  logic [    31:0] awaddr_i,
    input  logic [     7:0] awlen_i,
    input  logic [     2:0] awsize_i,
    input  logic [     1:0] awburst_i,
    input  logic            awvalid_i,
    output logic            awready_o,
    input  logic [  Dw-1:0] wdata_i,
    input  logic [Dw/8-1:0] wstrb_i,
    input  logic            wlast_i,
    input  logic            wvalid_i,
    output logic            wready_o,
    output logic [  Iw-1:0] bid_o,
    output logic [     1:0] bresp_o,
    output logic            bvalid_o,
    input  logic            bready_i,
    // Read address, data
    input  logic [  Iw-1:0] arid_i,
    input  logic [    31:0] araddr_i,
    input  logic [     7:0] arlen_i,
    input  logic [     2:0] arsize_i,
    input  logic [     1:0] arburst_i,
    input  logic            arvalid_i,
    output logic            arready_o,
    output logic [  Iw-1:0] rid_o,
    output logic [  Dw-1:0] rdata_o,
    output logic [     1:0] rresp_o,
    output logic            rlast_o,
    output logic            rvalid_o,
    input  logic            rready_i
);

  localparam int unsigned Sw = Dw / 8;

  typedef struct {
    logic [Iw-1:0] id;
    logic [31:0]   addr;
    logic [7:0]    len;
    logic [2:0]    size;
    logic [1:0]    burst;
  } ax_t;

  typedef struct {
    logic [Iw-1:0] id;
    logic [1:0]    resp;
  } b_t;

  logic [ 7:0] mem    [Bytes];
  ax_t         ar_q   [    $];
  ax_t         aw_q   [    $];
  b_t          b_q    [    $];
  int          r_beat;
  logic [31:0] r_addr;
  int          w_beat;
  logic [31:0] w_addr;
  logic        w_err;

  initial begin
    string image;
    for (int unsigned i = 0; i < Bytes; i++) mem[i] = 8'h00;
    if ($value$plusargs("IMAGE=%s", image)) $readmemh(image, mem);
  end

  function automatic logic in_range(logic [31:0] a);
    return (a >= Base) && (a - Base < Bytes);
  endfunction

  // Address of the beat after the one at a (A3.4.1: INCR, WRAP; FIXED is not used here).
  function automatic logic [31:0] next_addr(ax_t ax, logic [31:0] a);
    logic [31:0] step;
    logic [31:0] bound;
    step = 32'd1 << ax.size;
    if (ax.burst == 2'b10) begin
      bound = step * (32'(ax.len) + 32'd1);
      return (a & ~(bound - 32'd1)) | ((a + step) & (bound - 32'd1));
    end
    return (a & ~(step - 32'd1)) + step;
  endfunction

  assign awready_o = 1'b1;
  assign arready_o = 1'b1;
  assign wready_o  = aw_q.size() != 0;

  // Read data of the head burst's current beat.
  always_comb begin
    rvalid_o = ar_q.size() != 0;
    rid_o    = '0;
    rdata_o  = '0;
    rresp_o  = 2'b00;
    rlast_o  = 1'b0;
    if (rvalid_o) begin
      rid_o   = ar_q[0].id;
      rlast_o = r_beat == int'(ar_q[0].len);
      if (in_range(r_addr)) begin
        for (int unsigned b = 0; b < Sw; b++) begin
          rdata_o[8*b+:8] = mem[((r_addr&~32'(Sw-1))-Base)+b];
        end
      end else begin
        rresp_o = 2'b11;
      end
    end
  end

  assign bvalid_o = b_q.size() != 0;
  assign bid_o    = bvalid_o ? b_q[0].id : '0;
  assign bresp_o  = bvalid_o ? b_q[0].resp : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_q.delete();
      aw_q.delete();
      b_q.delete();
      r_beat <= 0;
      w_beat <= 0;
      w_err  <= 1'b0;
    end else begin
      // Reads
      if (rvalid_o && rready_i) begin
        if (rlast_o) begin
          void'(ar_q.pop_front());
          r_beat <= 0;
          if (ar_q.size() != 0) r_addr <= ar_q[0].addr;
        end else begin
          r_beat <= r_beat + 1;
          r_addr <= next_addr(ar_q[0], r_addr);
        end
      end
      if (arvalid_i) begin
        if (ar_q.size() == 0) r_addr <= araddr_i;
        ar_q.push_back('{arid_i, araddr_i, arlen_i, arsize_i, arburst_i});
      end
      // Writes
      if (wvalid_i && wready_o) begin
        logic [31:0] a;
        a = (w_beat == 0) ? aw_q[0].addr : w_addr;
        if (in_range(a)) begin
          for (int unsigned b = 0; b < Sw; b++) begin
            if (wstrb_i[b]) mem[((a&~32'(Sw-1))-Base)+b] = wdata_i[8*b+:8];
          end
        end
        if (wlast_i) begin
          b_q.push_back('{aw_q[0].id, (w_err || !in_range(a)) ? 2'b11 : 2'b00});
          void'(aw_q.pop_front());
          w_beat <= 0;
          w_err  <= 1'b0;
        end else begin
          w_beat <= w_beat + 1;
          w_addr <= next_addr(aw_q[0], a);
          w_err  <= w_err || !in_range(a);
        end
      end
      if (awvalid_i) aw_q.push_back('{awid_i, awaddr_i, awlen_i, awsize_i, awburst_i});
      if (bvalid_o && bready_i) void'(b_q.pop_front());
    end
  end

endmodule : ib_smoke_axi_mem
