// ib_dc_axi_checker: protocol checker of the data master (the AXI side of ib_dside), from the
// specification's AXI4 data master section: valid and payload held until ready, the IDs and
// their burst shapes (refill WRAP of one line from the critical beat, write-back INCR of one
// aligned line, uncached and device single transfers with their AxCACHE), one transaction per
// ID, W beats in AW order with WLAST on the last, the write-back's W beats without gaps, R
// always ready, no refill of a line that another refill or a write-back in flight holds, no
// write-back of a line that the other write-back line's ID still writes.
class ib_dc_axi_checker;
  virtual ib_axi_if vif;
  ib_dc_axi_slave slv;  // the slave: a refill it answers after the timeout has expired
  // Previous cycle
  bit ar_wait;
  bit aw_wait;
  bit w_wait;
  logic [72:0] ar_prev;
  logic [72:0] aw_prev;
  logic [72:0] w_prev;
  // Outstanding transactions
  bit rd_busy[16];
  logic [31:0] rd_line[16];
  bit wr_busy[16];
  logic [31:0] wr_line[16];
  int unsigned aw_len[$];  // AWs whose W burst has not ended, in order
  logic [3:0] aw_id[$];
  int unsigned w_cnt;  // beats of the current W burst
  int unsigned w_done[$];  // lengths of W bursts that ended before their AW
  bit wb_w_run;  // a write-back's W burst is under way
  int unsigned n_checks;

  function new(virtual ib_axi_if vif);
    this.vif = vif;
  endfunction

  function automatic void reset();
    ar_wait = 0;
    aw_wait = 0;
    w_wait  = 0;
    foreach (rd_busy[i]) rd_busy[i] = 0;
    foreach (wr_busy[i]) wr_busy[i] = 0;
    aw_len.delete();
    aw_id.delete();
    w_done.delete();
    w_cnt    = 0;
    wb_w_run = 0;
  endfunction

  function automatic logic [3:0] cache_of(logic [31:0] a);
    return a >= MemBase ? AxCacheNormalNc : AxCacheDevice;
  endfunction

  // The read of this ID is answered after the data master's timeout: it expired, its late beats
  // are dropped (quarantine), and its line may be refilled on another ID.
  function automatic bit late_id(int unsigned id);
    if (slv == null) return 0;
    foreach (slv.rd_q[k]) if (slv.rd_q[k].id == id && slv.rd_q[k].late) return 1;
    return 0;
  endfunction

  function automatic void fail(string what);
    tb_fail(Name, $sformatf("cycle %0d AXI: %s", vif.cycle, what));
  endfunction

  function automatic void check_ar();
    int unsigned full;
    full = $clog2(BusBytes);
    if (vif.arlock !== 1'b0 || vif.arqos !== 4'd0 || vif.arprot !== 3'b001) begin
      fail($sformatf("AR lock/qos/prot %0d/%0d/%0d", vif.arlock, vif.arqos, vif.arprot));
    end
    if (vif.arid < Mshrs) begin
      if (vif.arburst !== 2'b10 || vif.arlen !== 8'(Beats - 1) || vif.arsize !== 3'(full)
          || vif.arcache !== AxCacheWriteBack || vif.araddr[$clog2(
              BusBytes
          )-1:0] !== '0 || vif.araddr < MemBase) begin
        fail($sformatf(
             "refill AR id %0d addr %h burst %0d len %0d size %0d cache %b",
             vif.arid,
             vif.araddr,
             vif.arburst,
             vif.arlen,
             vif.arsize,
             vif.arcache
             ));
      end
      for (int i = 0; i < Mshrs; i++) begin
        if (rd_busy[i] && rd_line[i] == line_of(vif.araddr) && !late_id(i)) begin
          fail($sformatf(
               "refill AR id %0d of line %h that id %0d still fills",
               vif.arid,
               line_of(
                   vif.araddr
               ),
               i
               ));
        end
      end
      for (int i = 0; i < WbN; i++) begin
        if (wr_busy[wb_id(i)] && wr_line[wb_id(i)] == line_of(vif.araddr)) begin
          fail(
              $sformatf(
              "refill AR of line %h while its write-back (id %0d) waits for B", vif.araddr, wb_id(i)
              ));
        end
      end
    end else if (vif.arid == DcUcReadId) begin
      if (vif.arlen !== 8'd0 || vif.arsize > 3'd2 || vif.arcache !== cache_of(
              vif.araddr
          ) || (vif.araddr & ((1 << vif.arsize) - 1)) != 0) begin
        fail($sformatf(
             "uncached AR addr %h len %0d size %0d cache %b",
             vif.araddr,
             vif.arlen,
             vif.arsize,
             vif.arcache
             ));
      end
    end else begin
      fail($sformatf("AR with id %0d", vif.arid));
    end
    if (rd_busy[vif.arid]) fail($sformatf("second AR on id %0d", vif.arid));
    rd_busy[vif.arid] = 1'b1;
    rd_line[vif.arid] = line_of(vif.araddr);
  endfunction

  function automatic void check_aw();
    int unsigned full;
    full = $clog2(BusBytes);
    if (vif.awlock !== 1'b0 || vif.awqos !== 4'd0 || vif.awprot !== 3'b001) begin
      fail($sformatf("AW lock/qos/prot %0d/%0d/%0d", vif.awlock, vif.awqos, vif.awprot));
    end
    if (is_wb_id(vif.awid)) begin
      if (vif.awburst !== 2'b01 || vif.awlen !== 8'(Beats - 1) || vif.awsize !== 3'(full)
          || vif.awcache !== AxCacheWriteBack || vif.awaddr[DcOffW-1:0] !== '0
          || vif.awaddr < MemBase) begin
        fail($sformatf(
             "write-back AW addr %h burst %0d len %0d size %0d cache %b",
             vif.awaddr,
             vif.awburst,
             vif.awlen,
             vif.awsize,
             vif.awcache
             ));
      end
    end else if (vif.awid == DcUcWriteId) begin
      if (vif.awlen !== 8'd0 || vif.awsize > 3'd2 || vif.awcache !== cache_of(
              vif.awaddr
          ) || (vif.awaddr & ((1 << vif.awsize) - 1)) != 0) begin
        fail($sformatf(
             "uncached AW addr %h len %0d size %0d cache %b",
             vif.awaddr,
             vif.awlen,
             vif.awsize,
             vif.awcache
             ));
      end
    end else begin
      fail($sformatf("AW with id %0d", vif.awid));
    end
    if (wr_busy[vif.awid]) fail($sformatf("second AW on id %0d", vif.awid));
    // Two write-back lines never hold one line.
    for (int i = 0; i < WbN; i++) begin
      if (is_wb_id(
              vif.awid
          ) && wb_id(
              i
          ) != vif.awid && wr_busy[wb_id(
              i
          )] && wr_line[wb_id(
              i
          )] == line_of(
              vif.awaddr
          )) begin
        fail($sformatf("write-back AW of line %h that id %0d still writes", vif.awaddr, wb_id(i)));
      end
    end
    wr_busy[vif.awid] = 1'b1;
    wr_line[vif.awid] = line_of(vif.awaddr);
    if (w_done.size() != 0) begin
      if (w_done.pop_front() != vif.awlen + 1) fail("W burst length differs from AWLEN");
    end else begin
      aw_len.push_back(vif.awlen + 1);
      aw_id.push_back(vif.awid);
    end
  endfunction

  function automatic void check_w();
    w_cnt++;
    if (aw_id.size() != 0 && is_wb_id(
            aw_id[0]
        ) && vif.wstrb[BusBytes-1:0] != '1 && vif.wstrb[BusBytes-1:0] != '0) begin
      fail($sformatf("write-back W strobe %b", vif.wstrb));
    end
    if (aw_len.size() != 0 && (vif.wlast !== (w_cnt == aw_len[0]))) begin
      fail($sformatf("WLAST %0d on beat %0d of %0d", vif.wlast, w_cnt, aw_len[0]));
    end
    if (vif.wlast) begin
      if (aw_len.size() != 0) begin
        void'(aw_len.pop_front());
        void'(aw_id.pop_front());
      end else begin
        w_done.push_back(w_cnt);
      end
      w_cnt = 0;
    end
  endfunction

  // Once per cycle at the falling edge.
  function automatic void sample ();
    logic [72:0] ar_now;
    logic [72:0] aw_now;
    logic [72:0] w_now;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    n_checks++;
    ar_now = {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache, vif.arprot};
    aw_now = {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache, vif.awprot};
    w_now  = {vif.wdata, vif.wstrb, vif.wlast};
    if (ar_wait && (!vif.arvalid || ar_now !== ar_prev)) fail("AR dropped or changed before ready");
    if (aw_wait && (!vif.awvalid || aw_now !== aw_prev)) fail("AW dropped or changed before ready");
    if (w_wait && (!vif.wvalid || w_now !== w_prev)) fail("W dropped or changed before ready");
    if (wb_w_run && !vif.wvalid) fail("gap in the W beats of a write-back");
    if (vif.rready !== 1'b1) fail("RREADY low");
    ar_wait = vif.arvalid && !vif.arready;
    aw_wait = vif.awvalid && !vif.awready;
    w_wait  = vif.wvalid && !vif.wready;
    ar_prev = ar_now;
    aw_prev = aw_now;
    w_prev  = w_now;
    if (vif.arvalid && vif.arready) check_ar();
    if (vif.awvalid && vif.awready) check_aw();
    if (vif.wvalid && vif.wready) begin
      check_w();
    end
    wb_w_run = vif.wvalid && !(vif.wready && vif.wlast) && aw_id.size() != 0 &&
        is_wb_id(aw_id[0]) && w_cnt != 0;
    if (vif.rvalid && vif.rready && vif.rlast) rd_busy[vif.rid] = 1'b0;
    if (vif.bvalid && vif.bready) begin
      if (!wr_busy[vif.bid]) fail($sformatf("B on id %0d with no write", vif.bid));
      wr_busy[vif.bid] = 1'b0;
    end
  endfunction
endclass : ib_dc_axi_checker
