// ib_axi_sva: AXI4 protocol checker for one port, bound to ib_top (and to the agent self-test).
// Checks, after reset: no X on valid and ready signals, nor on a payload while its valid is high;
// valid held and payload stable until ready on every channel; burst rules on AW and AR (WRAP
// length 2/4/8/16 and aligned address, size within the bus, INCR inside one 4 KiB page, no
// reserved burst type); WLAST on exactly the last beat of each write burst (W may lead AW);
// RLAST on the last beat of each read burst, per ID; no R beat or B response without an
// outstanding request of that ID; B only after the last W beat of its burst; at most MaxReads
// outstanding reads. HasWrite = 0 for a read-only port (the write channels are not checked).
module ib_axi_sva #(
    parameter int unsigned DW       = 64,
    parameter int unsigned IW       = 4,
    parameter bit          HasWrite = 1'b1,
    parameter int unsigned MaxReads = 16,
    parameter string       Name     = "axi"
) (
    input logic            clk_i,
    input logic            rst_ni,
    // Write address
    input logic [  IW-1:0] awid,
    input logic [    31:0] awaddr,
    input logic [     7:0] awlen,
    input logic [     2:0] awsize,
    input logic [     1:0] awburst,
    input logic            awvalid,
    input logic            awready,
    // Write data
    input logic [  DW-1:0] wdata,
    input logic [DW/8-1:0] wstrb,
    input logic            wlast,
    input logic            wvalid,
    input logic            wready,
    // Write response
    input logic [  IW-1:0] bid,
    input logic [     1:0] bresp,
    input logic            bvalid,
    input logic            bready,
    // Read address
    input logic [  IW-1:0] arid,
    input logic [    31:0] araddr,
    input logic [     7:0] arlen,
    input logic [     2:0] arsize,
    input logic [     1:0] arburst,
    input logic            arvalid,
    input logic            arready,
    // Read data
    input logic [  IW-1:0] rid,
    input logic [  DW-1:0] rdata,
    input logic [     1:0] rresp,
    input logic            rlast,
    input logic            rvalid,
    input logic            rready
);

  localparam int unsigned NumIds = 1 << IW;
  localparam int unsigned BusSizeLog2 = $clog2(DW / 8);

  // ---------------------------------------------------------------------------------------------
  // Burst legality of an address channel request
  // ---------------------------------------------------------------------------------------------
  function automatic bit burst_ok(logic [31:0] addr, logic [7:0] len, logic [2:0] size,
                                  logic [1:0] burst);
    logic [12:0] last_byte;
    if (32'(size) > BusSizeLog2) return 1'b0;
    case (burst)
      ib_pkg::AXI_BURST_FIXED: return 1'b1;
      ib_pkg::AXI_BURST_INCR: begin
        // The whole burst stays inside the 4 KiB page of its first byte.
        last_byte = 13'(addr[11:0] & (12'hfff << size)) + 13'((32'(len) + 1) << size) - 13'd1;
        return last_byte < 13'h1000;
      end
      ib_pkg::AXI_BURST_WRAP: begin
        if (!(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15)) return 1'b0;
        return (addr & ((32'h1 << size) - 32'h1)) == 32'h0;
      end
      default:                 return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Read channels
  // ---------------------------------------------------------------------------------------------
  a_ar_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({arvalid, rready}))
  else $error("%s: X on arvalid or rready", Name);
  a_r_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rvalid, arready}))
  else $error("%s: X on rvalid or arready", Name);
  a_ar_payload_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("%s: X on the AR payload", Name);
  a_r_payload_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid |-> !$isunknown(
      {rid, rresp, rlast}
  ))
  else $error("%s: X on the R payload", Name);
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("%s: AR valid or payload changed before arready", Name);
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("%s: R valid or payload changed before rready", Name);
  a_ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> burst_ok(
      araddr, arlen, arsize, arburst
  ))
  else
    $error(
        "%s: illegal AR burst addr %h len %0d size %0d burst %0d",
        Name,
        araddr,
        arlen,
        arsize,
        arburst
    );

  // Outstanding read bursts per ID (lengths in request order) and beats of the current burst.
  logic        [7:0] rd_len_q       [NumIds] [$];
  int unsigned       rd_beat_q      [NumIds];
  int unsigned       rd_outstanding;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumIds; i++) begin
        rd_len_q[i].delete();
        rd_beat_q[i] = 0;
      end
      rd_outstanding = 0;
    end else begin
      if (rvalid && rready) begin
        if (rd_len_q[rid].size() == 0) begin
          $error("%s: R beat for ID %0d without an outstanding read", Name, rid);
        end else begin
          if (rlast != (rd_beat_q[rid] == 32'(rd_len_q[rid][0]))) begin
            $error("%s: RLAST %0b on beat %0d of a %0d-beat burst (ID %0d)", Name, rlast,
                   rd_beat_q[rid], 32'(rd_len_q[rid][0]) + 1, rid);
          end
          if (rlast || rd_beat_q[rid] == 32'(rd_len_q[rid][0])) begin
            void'(rd_len_q[rid].pop_front());
            rd_beat_q[rid] = 0;
            rd_outstanding = rd_outstanding - 1;
          end else begin
            rd_beat_q[rid] = rd_beat_q[rid] + 1;
          end
        end
      end
      if (arvalid && arready) begin
        rd_len_q[arid].push_back(arlen);
        rd_outstanding = rd_outstanding + 1;
        if (rd_outstanding > MaxReads) begin
          $error("%s: %0d outstanding reads, at most %0d allowed", Name, rd_outstanding, MaxReads);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write channels
  // ---------------------------------------------------------------------------------------------
  if (HasWrite) begin : g_write
    a_aw_valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({awvalid, wvalid, bready}))
    else $error("%s: X on awvalid, wvalid or bready", Name);
    a_b_valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({bvalid, awready, wready}))
    else $error("%s: X on bvalid, awready or wready", Name);
    a_aw_payload_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> !$isunknown(
        {awid, awaddr, awlen, awsize, awburst}
    ))
    else $error("%s: X on the AW payload", Name);
    a_w_payload_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid |-> !$isunknown({wstrb, wlast}))
    else $error("%s: X on the W payload", Name);
    a_b_payload_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid |-> !$isunknown({bid, bresp}))
    else $error("%s: X on the B payload", Name);
    a_aw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     awvalid && !awready
                     |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst}
    ))
    else $error("%s: AW valid or payload changed before awready", Name);
    a_w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb, wlast}
    ))
    else $error("%s: W valid or payload changed before wready", Name);
    a_b_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
        {bid, bresp}
    ))
    else $error("%s: B valid or payload changed before bready", Name);
    a_aw_burst :
    assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> burst_ok(
        awaddr, awlen, awsize, awburst
    ))
    else
      $error(
          "%s: illegal AW burst addr %h len %0d size %0d burst %0d",
          Name,
          awaddr,
          awlen,
          awsize,
          awburst
      );

    // Write bursts: AW lengths and IDs in order, W burst lengths as counted from WLAST, and the
    // bursts whose data is complete (waiting for B), per ID.
    logic        [   7:0] aw_len_q [     $];
    logic        [IW-1:0] aw_id_q  [     $];
    int unsigned          w_len_q  [     $];
    int unsigned          w_beat;
    int unsigned          b_pending[NumIds];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_len_q.delete();
        aw_id_q.delete();
        w_len_q.delete();
        w_beat = 0;
        for (int unsigned i = 0; i < NumIds; i++) begin
          b_pending[i] = 0;
        end
      end else begin
        if (bvalid && bready) begin
          if (b_pending[bid] == 0) begin
            $error("%s: B for ID %0d without a completed write burst", Name, bid);
          end else begin
            b_pending[bid] = b_pending[bid] - 1;
          end
        end
        if (awvalid && awready) begin
          aw_len_q.push_back(awlen);
          aw_id_q.push_back(awid);
        end
        if (wvalid && wready) begin
          if (w_beat > 255) begin
            $error("%s: write burst longer than 256 beats without WLAST", Name);
          end
          if (wlast) begin
            w_len_q.push_back(w_beat + 1);
            w_beat = 0;
          end else begin
            w_beat = w_beat + 1;
          end
        end
        // Match completed W bursts with their AW in order.
        while (aw_len_q.size() != 0 && w_len_q.size() != 0) begin
          if (w_len_q[0] != 32'(aw_len_q[0]) + 1) begin
            $error("%s: WLAST after %0d beats, AW (ID %0d) has %0d", Name, w_len_q[0], aw_id_q[0],
                   32'(aw_len_q[0]) + 1);
          end
          b_pending[aw_id_q[0]] = b_pending[aw_id_q[0]] + 1;
          void'(aw_len_q.pop_front());
          void'(aw_id_q.pop_front());
          void'(w_len_q.pop_front());
        end
        // WLAST missing: more beats than the oldest AW without data allows.
        if (aw_len_q.size() != 0 && w_beat > 32'(aw_len_q[0])) begin
          $error("%s: W beat %0d of a %0d-beat burst without WLAST", Name, w_beat,
                 32'(aw_len_q[0]) + 1);
        end
      end
    end
  end else begin : g_no_write
    logic unused_write;
    assign unused_write = ^{awid, awaddr, awlen, awsize, awburst, awvalid, awready, wdata, wstrb,
                            wlast, wvalid, wready, bid, bresp, bvalid, bready};
  end

endmodule : ib_axi_sva
