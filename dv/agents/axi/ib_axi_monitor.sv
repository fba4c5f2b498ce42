// ib_axi_monitor: passive monitor of one AXI4 port. Assembles bursts from the channel
// handshakes: reads from AR and their R beats (per ID, in order), writes from AW, the W beats
// in order (W may lead AW) and the B response (per ID, in order). Completed bursts are appended
// to done_q (when keep is set) and counted; beat and cycle counters give throughput.
class ib_axi_monitor;

  ib_axi_vif vif;
  string name;
  bit keep = 1'b1;  // keep completed bursts in done_q
  ib_axi_txn done_q[$];  // completed bursts, in completion order
  int unsigned n_reads;
  int unsigned n_writes;
  longint unsigned n_rbeats;
  longint unsigned n_wbeats;
  longint unsigned first_wbeat_cycle;  // cycle of the first W beat since clear_stats()
  longint unsigned last_wbeat_cycle;
  longint unsigned cycle;
  event done_ev;  // a burst completed (done_q grew)

  // Reads in flight per ID; writes waiting for data, for their response (per ID); W beats that
  // arrived before their AW.
  local ib_axi_txn rd_q[16][$];
  local ib_axi_txn aw_q[$];
  local ib_axi_txn b_q[16][$];
  local bit [63:0] w_data_q[$];
  local bit [7:0] w_strb_q[$];
  local bit w_last_q[$];

  function new(string name, ib_axi_vif vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void clear_stats();
    n_rbeats          = 0;
    n_wbeats          = 0;
    first_wbeat_cycle = 0;
    last_wbeat_cycle  = 0;
  endfunction

  function void reset_state();
    for (int i = 0; i < 16; i++) begin
      rd_q[i].delete();
      b_q[i].delete();
    end
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
  endfunction

  // Write bursts whose address was accepted and whose response has not come yet.
  function void writes_in_flight(ref ib_axi_txn q[$]);
    foreach (aw_q[i]) q.push_back(aw_q[i]);
    for (int i = 0; i < 16; i++) foreach (b_q[i][j]) q.push_back(b_q[i][j]);
  endfunction

  // Number of bursts still in flight (address seen, not completed).
  function int unsigned in_flight();
    int unsigned n = aw_q.size();
    for (int i = 0; i < 16; i++) n += rd_q[i].size() + b_q[i].size();
    return n;
  endfunction

  local function void complete(ib_axi_txn t);
    t.t_done = cycle;
    if (t.is_write) n_writes++;
    else n_reads++;
    if (keep) begin
      done_q.push_back(t);
      ->done_ev;
    end
  endfunction

  // Moves buffered W beats into the oldest AW bursts.
  local function void attach_w();
    while (aw_q.size() != 0 && w_data_q.size() != 0) begin
      ib_axi_txn t = aw_q[0];
      bit        last = w_last_q.pop_front();
      t.data.push_back(w_data_q.pop_front());
      t.strb.push_back(w_strb_q.pop_front());
      if (last || t.data.size() == t.beats()) begin
        void'(aw_q.pop_front());
        b_q[t.id].push_back(t);
      end
    end
  endfunction

  task run();
    forever begin
      // Nothing in flight and no request: sleep until a valid or the reset changes.
      if (in_flight() == 0 && w_data_q.size() == 0 && vif.arvalid !== 1'b1 &&
          vif.awvalid !== 1'b1 && vif.wvalid !== 1'b1 && vif.rst_n === 1'b1) begin
        @(vif.arvalid or vif.awvalid or vif.wvalid or vif.rst_n);
      end
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        continue;
      end
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        ib_axi_txn t = new();
        t.is_write = 1'b0;
        t.id       = vif.arid;
        t.addr     = vif.araddr;
        t.len      = vif.arlen;
        t.size     = vif.arsize;
        t.burst    = vif.arburst;
        t.t_addr   = cycle;
        rd_q[t.id].push_back(t);
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        n_rbeats++;
        if (rd_q[vif.rid].size() != 0) begin
          ib_axi_txn t = rd_q[vif.rid][0];
          t.data.push_back(vif.rdata);
          t.resp.push_back(vif.rresp);
          if (vif.rlast === 1'b1 || t.data.size() >= t.beats()) begin
            void'(rd_q[vif.rid].pop_front());
            complete(t);
          end
        end
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        ib_axi_txn t = new();
        t.is_write = 1'b1;
        t.id       = vif.awid;
        t.addr     = vif.awaddr;
        t.len      = vif.awlen;
        t.size     = vif.awsize;
        t.burst    = vif.awburst;
        t.t_addr   = cycle;
        aw_q.push_back(t);
      end
      if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
        if (n_wbeats == 0) first_wbeat_cycle = cycle;
        last_wbeat_cycle = cycle;
        n_wbeats++;
        w_data_q.push_back(vif.wdata);
        w_strb_q.push_back(vif.wstrb);
        w_last_q.push_back(vif.wlast);
      end
      attach_w();
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        if (b_q[vif.bid].size() != 0) begin
          ib_axi_txn t = b_q[vif.bid].pop_front();
          t.resp.push_back(vif.bresp);
          complete(t);
        end
      end
    end
  endtask

endclass : ib_axi_monitor
