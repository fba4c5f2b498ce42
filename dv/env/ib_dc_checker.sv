// ib_dc_checker: checks of the D-cache, the uncached and device paths and the AXI4 data master
// that the retirement records and the data-master port allow, from the D-cache specification:
//  - before each record is checked against the reference model (pre_check, called by the
//    scoreboard): a read of AXI memory gets the AXI memory model's word (ib_ref_set_backing32),
//    so that a byte whose dirty copy may have been dropped can be checked against both values; a
//    store to the AXI device region must match its AXI write (address, lanes, data); an access
//    fault is accepted (returns 1) only where the bus answered an error or no response for that
//    access (AXI device region: the burst of this access; AXI memory: an error or dropped read
//    of the line in the memory model's error log), or where a test expects it (expect_fault);
//  - after a cbo.clean or cbo.flush of AXI memory retires (post_check): the AXI memory model
//    holds the model's bytes of the block (the operation completes after its B response);
//  - every cycle (run): the data master's AR and AW requests by ID and region: refills (IDs 0,
//    1) are cacheable WRAP bursts of one line starting at any beat, write-backs (ID 4, and ID 6
//    for the second write-back line where the configuration has two) INCR bursts of one aligned
//    line, never two write-backs of one line in flight, uncached and device reads (ID 3) and
//    writes (ID 5) single transfers of one word or less; AxCACHE 1111 (refill, write-back),
//    0011 (AXI memory uncached), 0000 (device); AxPROT[2:1] zero; AxQOS zero; AxLOCK only on
//    the exclusive accesses (D-cache specification, "Exclusive accesses"): single INCR
//    transfers of an aligned word in AXI memory on ID 3 (reads and writes), AxCACHE 0011, an
//    exclusive write only after the exclusive read of its address answered EXOKAY and with no
//    other exclusive read between (AMBA AXI4 pairing rule); at most one transaction per ID; and
//    it counts the AXI-memory loads that retire while a refill of another line and a write-back
//    are both in flight (n_hit_under_evict).
//  - access faults of the exclusive accesses are accepted at the word of an exclusive read
//    answered OKAY (no monitor) or with an error, of an exclusive write answered with an error,
//    or after excl_limit + 1 exclusive writes of the word in a row answered OKAY (an AMO's
//    exhausted retry limit; failed SC.W of a loop count as well, which can only accept more).
class ib_dc_checker;

  ib_pkg::ib_cfg_t cfg;
  ib_axi_pkg::ib_axi_vif vif;
  ib_axi_pkg::ib_axi_monitor mon;  // data master monitor (completed bursts)
  ib_axi_mem_pkg::ib_axi_mem_driver mem_drv;  // data master memory model (error log)
  ib_axi_mem_pkg::ib_axi_mem mem;
  bit failed;
  string fail_msg;
  // Statistics
  longint unsigned n_backing;  // AXI-memory reads checked with the backing word
  longint unsigned n_dev_writes;  // AXI device stores matched
  longint unsigned n_bus_faults;  // access faults accepted from bus errors
  longint unsigned n_cbo_checked;  // cbo.clean/flush blocks compared
  // Cache-block operations that retired while, or right after, a write-back of their line was in
  // flight (the line was in the write-back buffer).
  longint unsigned n_cbo_wbb;
  // AXI-memory loads retired while a refill of another line and a write-back were both in
  // flight: hits under a miss with a dirty eviction on the bus.
  longint unsigned n_hit_under_evict;
  longint unsigned n_ar[16];  // read requests per ID
  longint unsigned n_aw[16];
  longint unsigned n_excl_rd;  // exclusive reads (ARLOCK)
  longint unsigned n_excl_rd_exokay;
  longint unsigned n_excl_wr;  // exclusive writes (AWLOCK)
  longint unsigned n_excl_wr_exokay;
  int unsigned excl_limit = 15;  // EXCL_RETRY.LIMIT as the test programmed it (reset 15)
  int unsigned excl_fault_ok[bit [31:0]];  // access faults acceptable per word (exclusives)
  int unsigned excl_fail_run[bit [31:0]];  // exclusive writes answered OKAY in a row per word
  local bit [31:0] excl_rd_addr;  // last exclusive read (pairing rule)
  local bit excl_rd_open;  // its R not yet received
  local bit excl_rd_held;  // answered EXOKAY, no other exclusive read since
  local bit [31:0] excl_wr_addr;

  // Access faults a test expects (ECC), by 32-byte block.
  int unsigned expected_faults[bit [31:0]];
  // Window (cycles) in which a logged bus error of the line makes an access fault acceptable.
  longint unsigned err_window = 20_000;

  local ib_axi_pkg::ib_axi_txn dev_wr_q[$];  // completed AXI device writes, oldest first
  // Debug halted (set by the environment): an AXI device write whose AW is taken while the core
  // is halted is an abstract command's (a program's device store is performed in ME before it
  // retires, so never in debug mode); it is not compared with a program store.
  virtual ib_probe_if probe;
  local bit halted_aw[longint unsigned];  // cycles of such AW handshakes
  local bit [31:0] cbo_block;
  local bit cbo_pending;
  local int unsigned rd_open[16];  // outstanding reads per ID
  local int unsigned wr_open[16];
  local bit [31:0] rd_line[16];  // line of the open read per ID
  local bit [31:0] wr_line[16];  // line of the open write per ID
  local longint unsigned cycle;
  local bit debug;  // +DC_DEBUG: print every data-master request, W beat and B
  local longint unsigned wb_addr_cycle[bit [31:0]];  // last write-back per line: AW cycle
  local longint unsigned wb_done_cycle[bit [31:0]];  // ... and its B

  localparam bit [31:0] CboMask = 32'hfff0_7fff;
  localparam bit [31:0] CboClean = 32'h0010_200f;  // cbo.clean (rs1), rs1 field masked
  localparam bit [31:0] CboFlush = 32'h0020_200f;

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(ib_pkg::ib_cfg_t cfg, ib_axi_pkg::ib_axi_vif vif,
               ib_axi_mem_pkg::ib_axi_mem_agent agent);
    this.cfg     = cfg;
    this.vif     = vif;
    this.mon     = agent.mon;
    this.mem_drv = agent.drv;
    this.mem     = agent.mem;
    debug        = $test$plusargs("DC_DEBUG");
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
      $display("[%0d] dc checker: %s", cycle, msg);
    end
  endfunction

  function void expect_fault(bit [31:0] addr);
    bit [31:0] blk = addr & ~32'h1f;
    if (!expected_faults.exists(blk)) expected_faults[blk] = 0;
    expected_faults[blk]++;
  endfunction

  local function ib_pkg::ib_region_e region(bit [31:0] a);
    return ib_pkg::ib_region(cfg, a);
  endfunction

  // AXI device writes move from the monitor into dev_wr_q; other completed bursts of the data
  // master are not kept (device reads stay for the scoreboard).
  local function void drain_monitor();
    for (int i = 0; i < mon.done_q.size();) begin
      ib_axi_pkg::ib_axi_txn t = mon.done_q[i];
      if (region(t.addr) == ib_pkg::REGION_AXIDEV && !t.is_write) begin
        i++;
      end else begin
        if (region(t.addr) == ib_pkg::REGION_AXIDEV) begin
          if (halted_aw.exists(t.t_addr)) halted_aw.delete(t.t_addr);
          else dev_wr_q.push_back(t);
        end
        if (t.is_write && region(t.addr) == ib_pkg::REGION_AXIMEM) begin
          wb_addr_cycle[t.addr&~32'h1f] = t.t_addr;
          wb_done_cycle[t.addr&~32'h1f] = t.t_done;
        end
        mon.done_q.delete(i);
      end
    end
  endfunction

  // A bus error or missing response logged by the memory model for a read touching the line of
  // addr (or a write, for a device store) within the error window.
  local function bit bus_error_at(bit [31:0] addr, bit is_write);
    bit              [31:0] blk = addr & ~32'h1f;
    longint unsigned        since = (cycle > err_window) ? cycle - err_window : 0;
    return mem_drv.errors_at(blk, 32, since, 32'(is_write)) != 0;
  endfunction

  // Called by the scoreboard before the record goes to the model; returns 1 when an access fault
  // of this record is to be accepted (bus error, missing response, expected fault).
  function bit pre_check(ib_pkg::ib_retire_t r);
    bit [31:0] a = r.mem_addr;
    cycle = vif.cycle;
    drain_monitor();
    cbo_pending = 1'b0;
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && region(a) == ib_pkg::REGION_AXIMEM) begin
      // Loads, LR and AMOs read AXI memory.
      bit reads = !r.mem_we || r.insn[6:0] == 7'h2f;
      if (reads) begin
        ib_ref_set_backing32_at(ref_inst, a & ~32'h3, mem.read32(a & ~32'h3));
        n_backing++;
      end
      if (!r.mem_we && wb_open() && refill_other(a)) n_hit_under_evict++;
    end
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we && region(
            a
        ) == ib_pkg::REGION_AXIDEV) begin
      check_dev_write(r);
    end
    if (r.kind == ib_pkg::RET_INSN && (r.insn & 32'hffc0_7fff) == 32'h0000_200f) begin
      // Any cache-block operation: did a write-back of its line overlap it?
      bit [31:0] blk = ib_ref_get_reg_at(ref_inst, 32'(r.insn[19:15])) & ~32'h1f;
      // The operation waits for the write-back's B when its line is in the write-back buffer.
      if (wb_done_cycle.exists(blk) && wb_done_cycle[blk] + 8 >= cycle) n_cbo_wbb++;
    end
    if (r.kind == ib_pkg::RET_INSN && ((r.insn & CboMask) == CboClean ||
                                       (r.insn & CboMask) == CboFlush)) begin
      cbo_block   = ib_ref_get_reg_at(ref_inst, 32'(r.insn[19:15])) & ~32'h1f;
      cbo_pending = region(cbo_block) == ib_pkg::REGION_AXIMEM;
    end
    if (r.kind == ib_pkg::RET_EXC && (r.cause == 32'd5 || r.cause == 32'd7) && excl_fault_due(
            r.tval
        )) begin
      excl_fault_ok[r.tval&~32'h3]--;
      n_bus_faults++;
      return 1'b1;
    end
    if (r.kind == ib_pkg::RET_EXC && (r.cause == 32'd5 || r.cause == 32'd7)) begin
      bit [31:0] blk = r.tval & ~32'h1f;
      if (expected_faults.exists(blk) && expected_faults[blk] != 0) begin
        expected_faults[blk]--;
        n_bus_faults++;
        return 1'b1;
      end
      if (region(r.tval) == ib_pkg::REGION_AXIDEV || region(r.tval) == ib_pkg::REGION_AXIMEM) begin
        // A device store faults on its B (AMOs to devices fault without a bus cycle), everything
        // else on a read. The faulting device access's burst leaves the queues.
        bit dev = region(r.tval) == ib_pkg::REGION_AXIDEV;
        bit wr = dev && r.cause == 32'd7;
        if (bus_error_at(r.tval, wr)) begin
          if (wr && dev_wr_q.size() != 0) void'(dev_wr_q.pop_front());
          if (dev && !wr) begin
            foreach (mon.done_q[i]) begin
              if (!mon.done_q[i].is_write && region(
                      mon.done_q[i].addr
                  ) == ib_pkg::REGION_AXIDEV) begin
                mon.done_q.delete(i);
                break;
              end
            end
          end
          n_bus_faults++;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A refill (ID 0 or 1) of a line other than addr's is in flight.
  local function bit refill_other(bit [31:0] addr);
    for (int unsigned id = 0; id < 2; id++) begin
      if (rd_open[id] != 0 && rd_line[id] != (addr & ~32'h1f)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // After the model's check: a cleaned or flushed block is in the AXI memory model.
  function void post_check();
    if (!cbo_pending) return;
    cbo_pending = 1'b0;
    // A write-back answered with an error left memory unchanged (imprecise, a fatal event).
    if (mem_drv.errors_at(cbo_block, 32, (cycle > err_window) ? cycle - err_window : 0, 1) != 0)
      return;
    n_cbo_checked++;
    for (int unsigned b = 0; b < 32; b++) begin
      bit [31:0] a = cbo_block + b;
      bit [ 7:0] exp = ib_ref_mem_read8_at(ref_inst, a);
      if (ib_ref_axi_unknown_at(ref_inst, a) == 0 && mem.read8(a) != exp) begin
        fail($sformatf(
             "after cbo.clean/flush of block %h: AXI memory byte %h holds %h, the model %h",
             cbo_block,
             a,
             mem.read8(
                 a
             ),
             exp
             ));
        return;
      end
    end
  endfunction

  local function void check_dev_write(ib_pkg::ib_retire_t r);
    ib_axi_pkg::ib_axi_txn        t;
    int unsigned                  sh;
    bit                    [ 7:0] strb;
    bit                    [31:0] data;
    if (dev_wr_q.size() == 0) begin
      fail($sformatf("pc %h: AXI device store at %h without an AXI write", r.pc, r.mem_addr));
      return;
    end
    t    = dev_wr_q.pop_front();
    sh   = (r.mem_addr & ~32'h3) % vif.bus_bytes;
    strb = 8'(t.strb[0] >> sh);
    data = 32'(t.data[0] >> (8 * sh));
    if ((t.addr & ~32'h3) != (r.mem_addr & ~32'h3) || strb[3:0] != r.mem_be ||
        t.resp[0] != ib_pkg::AXI_RESP_OKAY || t.beats() != 1 ||
        ((data ^ r.mem_wdata) & {{8{r.mem_be[3]}}, {8{r.mem_be[2]}}, {8{r.mem_be[1]}},
                                 {8{r.mem_be[0]}}}) != 0) begin
      fail($sformatf(
           "pc %h: retired AXI device store addr %h be %b wdata %h, the bus saw %s strb %h data %h resp %0d",
           r.pc,
           r.mem_addr,
           r.mem_be,
           r.mem_wdata,
           t.sprint(),
           t.strb[0],
           t.data[0],
           t.resp[0]
           ));
      return;
    end
    n_dev_writes++;
  endfunction

  // Request attributes of one AR or AW handshake.
  local function void check_req(bit is_write, bit [3:0] id, bit [31:0] addr, bit [7:0] len,
                                bit [2:0] size, bit [1:0] burst, bit lock, bit [3:0] cache,
                                bit [2:0] prot, bit [3:0] qos);
    ib_pkg::ib_region_e rg = region(addr);
    int unsigned line_beats = 32 / vif.bus_bytes;
    bit [2:0] bus_size = (vif.bus_bytes == 8) ? 3'd3 : 3'd2;
    string what = $sformatf(
        "%s id %0d addr %h len %0d size %0d burst %0d cache %b prot %b",
        is_write ? "AW" : "AR",
        id,
        addr,
        len,
        size,
        burst,
        cache,
        prot
    );
    string err = "";
    if (debug) $display("[%0d] dc checker: %s", cycle, what);
    if (lock) begin
      if (id != 3 || rg != ib_pkg::REGION_AXIMEM || len != 0 || size != 3'd2 ||
          burst != ib_pkg::AXI_BURST_INCR || (addr & 32'h3) != 0 || cache != 4'b0011 ||
          qos != 0 || prot[2:1] != 2'b00)
        err = "an exclusive access is an aligned word in AXI memory, ID 3, INCR, AxCACHE 0011";
      else if (is_write && !(excl_rd_held && !excl_rd_open && excl_rd_addr == addr))
        err = "an exclusive write without the EXOKAY exclusive read of its address before it";
      if (err == "" && ((is_write ? wr_open[id] : rd_open[id]) != 0))
        err = "a second transaction of one ID";
      if (err != "") fail($sformatf("data master %s: %s", what, err));
      return;
    end
    if (qos != 0 || prot[2:1] != 2'b00) err = "AxQOS or AxPROT[2:1] not zero";
    else if (!(rg inside {ib_pkg::REGION_AXIMEM, ib_pkg::REGION_AXIDEV}))
      err = "address outside the AXI regions";
    else if (!is_write && (id == 0 || (id == 1 && cfg.DcacheMshrs > 1))) begin
      if (rg != ib_pkg::REGION_AXIMEM || burst != ib_pkg::AXI_BURST_WRAP ||
          32'(len) + 1 != line_beats || size != bus_size || cache != 4'b1111 ||
          (addr & (vif.bus_bytes - 1)) != 0)
        err = "a refill is a cacheable WRAP burst of one line in AXI memory";
    end else if (is_write && is_wb_id(id)) begin
      if (rg != ib_pkg::REGION_AXIMEM || burst != ib_pkg::AXI_BURST_INCR ||
          32'(len) + 1 != line_beats || size != bus_size || cache != 4'b1111 ||
          (addr & 32'h1f) != 0)
        err = "a write-back is a cacheable INCR burst of one aligned line in AXI memory";
      for (int i = 0; i < 16; i++) begin
        if (err == "" && i != int'(id) && is_wb_id(
                4'(i)
            ) && wr_open[i] != 0 && wr_line[i] == (addr & ~32'h1f))
          err = "a write-back of a line whose other write-back waits for its B";
      end
    end else if ((!is_write && id == 3) || (is_write && id == 5)) begin
      if (len != 0 || size > 3'd2 || (addr & ((32'h1 << size) - 1)) != 0 ||
          cache != ((rg == ib_pkg::REGION_AXIDEV) ? 4'b0000 : 4'b0011))
        err = "an uncached or device access is one aligned transfer of a word or less, AxCACHE 0011 (memory) or 0000 (device)";
    end else begin
      err = "ID not used by the data master";
    end
    if (err == "" && ((is_write ? wr_open[id] : rd_open[id]) != 0))
      err = "a second transaction of one ID";
    if (err != "") fail($sformatf("data master %s: %s", what, err));
  endfunction

  local function bit excl_fault_due(bit [31:0] addr);
    bit [31:0] w = addr & ~32'h3;
    return excl_fault_ok.exists(w) && excl_fault_ok[w] != 0;
  endfunction

  local function void excl_fault(bit [31:0] addr);
    bit [31:0] w = addr & ~32'h3;
    if (!excl_fault_ok.exists(w)) excl_fault_ok[w] = 0;
    excl_fault_ok[w]++;
  endfunction

  // Write IDs of the write-back lines: 4, and 6 with two lines.
  local function bit is_wb_id(bit [3:0] id);
    return id == 4 || (id == 6 && ib_dcache_pkg::dc_wb_lines(cfg) > 1);
  endfunction

  local function bit wb_open();
    return wr_open[4] != 0 || wr_open[6] != 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        rd_open = '{default: 0};
        wr_open = '{default: 0};
        dev_wr_q.delete();
        halted_aw.delete();
        continue;
      end
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
        check_req(1'b0, vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock,
                  vif.arcache, vif.arprot, vif.arqos);
        rd_open[vif.arid]++;
        rd_line[vif.arid] = vif.araddr & ~32'h1f;
        n_ar[vif.arid]++;
      end
      if (vif.arvalid === 1'b1 && vif.arready === 1'b1 && vif.arlock === 1'b1) begin
        excl_rd_addr = vif.araddr;
        excl_rd_open = 1'b1;
        excl_rd_held = 1'b0;
        n_excl_rd++;
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 && vif.rid == 3 &&
          excl_rd_open) begin
        excl_rd_open = 1'b0;
        excl_rd_held = vif.rresp == ib_pkg::AXI_RESP_EXOKAY;
        if (excl_rd_held) n_excl_rd_exokay++;
        else excl_fault(excl_rd_addr);  // no monitor (OKAY) or an error
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1 && vif.awlock === 1'b1) begin
        excl_wr_addr = vif.awaddr;
        n_excl_wr++;
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && vif.bid == 3 && wr_open[3] != 0) begin
        bit [31:0] w = excl_wr_addr & ~32'h3;
        if (vif.bresp == ib_pkg::AXI_RESP_EXOKAY) begin
          n_excl_wr_exokay++;
          excl_fail_run[w] = 0;
        end else if (vif.bresp == ib_pkg::AXI_RESP_OKAY) begin
          if (!excl_fail_run.exists(w)) excl_fail_run[w] = 0;
          excl_fail_run[w]++;
          if (excl_fail_run[w] >= excl_limit + 1) begin
            excl_fail_run[w] = 0;
            excl_fault(w);
          end
        end else begin
          excl_fault(w);
        end
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 && rd_open[vif.rid] != 0)
        rd_open[vif.rid]--;
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        check_req(1'b1, vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock,
                  vif.awcache, vif.awprot, vif.awqos);
        if (vif.awlock === 1'b1) excl_rd_held = 1'b0;  // the next one needs its own read
        wr_open[vif.awid]++;
        wr_line[vif.awid] = vif.awaddr & ~32'h1f;
        n_aw[vif.awid]++;
        if (probe != null && probe.dbg_halted === 1'b1) halted_aw[cycle] = 1'b1;
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1 && wr_open[vif.bid] != 0) wr_open[vif.bid]--;
      if (debug && vif.wvalid === 1'b1 && vif.wready === 1'b1)
        $display(
            "[%0d] dc checker: W data %h strb %h last %b", cycle, vif.wdata, vif.wstrb, vif.wlast
        );
      if (debug && vif.bvalid === 1'b1 && vif.bready === 1'b1)
        $display("[%0d] dc checker: B id %0d resp %0d", cycle, vif.bid, vif.bresp);
    end
  endtask

  function string summary();
    return $sformatf(
        "AR per ID 0/1/3: %0d/%0d/%0d, AW per ID 4/6/5: %0d/%0d/%0d; %0d AXI-memory reads with backing, %0d device stores, %0d bus faults, %0d cleaned blocks compared, %0d cache-block operations met a write-back of their line, %0d loads retired under a refill and a write-back",
        n_ar[0],
        n_ar[1],
        n_ar[3],
        n_aw[4],
        n_aw[6],
        n_aw[5],
        n_backing,
        n_dev_writes,
        n_bus_faults,
        n_cbo_checked,
        n_cbo_wbb,
        n_hit_under_evict
    );
  endfunction

endclass : ib_dc_checker
