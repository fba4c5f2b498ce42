// ib_cl_core_chk: the retirement checker of one core of the cluster. Every retirement record of
// the core (slot 0, then slot 1, sampled at the falling clock edge) goes to the core's own
// reference-model instance (ib_ref_select(core), as the split-lock bench's second complex).
// The model cannot know the other core's stores, so a record that reads AXI memory (a load, LR,
// or an AMO's read part) first writes the bytes the core read into the model's memory: the
// model then checks everything else of the record (address, lanes, the register result, an
// AMO's stored value from the value read, control flow), and the coherence checker decides
// whether the value read was allowed. Each accepted record that accesses AXI memory goes to the
// coherence checker. A load from a device region (the cluster page of the core-local block, the
// peripheral port, the AXI device region) gives the model the value the core read, unchecked.
// A store to the program's tohost word ends the core's program (exit code
// value >> 1); stores to tb_result are kept as the program's result words. With irq_obs set (the
// extended tests), the interrupt request the core's pipeline sees goes to the model each cycle
// before that cycle's records (ib_ref_set_irq), so that the model accepts the takes. A test
// whose core has data of its own (priv_size non-zero: [priv_base, priv_base + priv_size) is
// accessed by this core only) has the model check the values read there against its own
// memory; those accesses do not go to the coherence checker.
class ib_cl_core_chk;

  int unsigned             core;
  ib_pkg::ib_cfg_t         cfg;
  virtual ib_cl_if         vif;
  ib_cl_coh_checker        coh;
  bit               [31:0] tohost;
  bit               [31:0] result_base;
  bit               [31:0] result                                                         [64];
  bit                      done;
  bit               [31:0] exit_val;
  longint unsigned         t_done;
  longint unsigned         n_ret;  // records checked
  longint unsigned         n_axi;  // of them, to AXI memory (not the private data)
  longint unsigned         n_priv;  // of them, to the private data
  bit               [31:0] last_pc;  // pc of the last record checked
  longint unsigned         last_cyc;  // and its cycle
  bit                      failed;
  string                   fail_msg;
  bit                      trace;  // +CL_TRACE: print each access passed to the checker
  bit                      irq_obs;  // report vif.core_irq[core] to the model every cycle
  bit               [31:0] priv_base;  // private data (none while priv_size is 0)
  bit               [31:0] priv_size;

  function new(int unsigned core, ib_pkg::ib_cfg_t cfg, virtual ib_cl_if vif,
               ib_cl_coh_checker coh);
    this.core = core;
    this.cfg  = cfg;
    this.vif  = vif;
    this.coh  = coh;
    trace     = $test$plusargs("CL_TRACE");
  endfunction

  // Model instance of this core: configuration, reset to boot with hart ID hart, image bytes.
  function void model_load(int cfg_id, bit [31:0] boot, bit [31:0] hart, ib_mem_image img);
    void'(ib_ref_dpi_pkg::ib_ref_select(core));
    ib_ref_dpi_pkg::ib_ref_init(cfg_id);
`ifndef IB_TB_FP_IFACE
    ib_ref_dpi_pkg::ib_ref_set_fpu(0);
`endif
    ib_ref_dpi_pkg::ib_ref_reset(boot, hart);
    ib_ref_dpi_pkg::ib_ref_set_irq(0, 0, 0);
    foreach (img.bytes[a]) ib_ref_dpi_pkg::ib_ref_mem_write8(a, img.bytes[a]);
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
  endfunction

  local function bit in_axi_mem(bit [31:0] a);
    return ib_pkg::ib_region(cfg, a) == ib_pkg::REGION_AXIMEM;
  endfunction

  local function void fail(string msg);
    if (failed) return;
    failed   = 1'b1;
    fail_msg = $sformatf("core %0d: %s", core, msg);
    $display("[cl] cycle %0d %s", vif.cycle, fail_msg);
  endfunction

  // The record's kind of AXI-memory access for the coherence checker (-1: none).
  local function int coh_kind(ib_pkg::ib_retire_t r);
    bit [6:0] op = r.insn[6:0];
    bit [4:0] f5 = r.insn[31:27];
    if (!r.mem_valid || !in_axi_mem(r.mem_addr)) return -1;
    if (priv_size != 0 && r.mem_addr - priv_base < priv_size) return -1;
    if (r.insn[1:0] == 2'b11 && (op == 7'h0F || op == 7'h73)) return -1;  // CMO, SYSTEM
    if (r.insn[1:0] == 2'b11 && op == 7'h2F) begin
      if (f5 == 5'h02) return int'(ib_cl_coh_checker::EV_LR);
      if (f5 == 5'h03) return int'(ib_cl_coh_checker::EV_SC);
      return int'(ib_cl_coh_checker::EV_AMO);
    end
    return r.mem_we ? int'(ib_cl_coh_checker::EV_STORE) : int'(ib_cl_coh_checker::EV_LOAD);
  endfunction

  local function void check_record(ib_pkg::ib_retire_t r, int slot);
    int    res;
    int    kind = -1;
    string msg = "";
    bit    dev = 1'b0;
    if (r.kind == ib_pkg::RET_INSN) kind = coh_kind(r);
    // Device loads (the cluster page, the peripheral port, the AXI device region): the model
    // takes the value the core read; it is not checked.
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && !r.mem_we) begin
      dev = ib_pkg::ib_region(cfg, r.mem_addr) inside {ib_pkg::REGION_LOCAL, ib_pkg::REGION_PERIPH,
                                                       ib_pkg::REGION_AXIDEV};
    end
    void'(ib_ref_dpi_pkg::ib_ref_select(core));
    // The value read comes from the cluster: adopted by the model, judged by the coherence
    // checker.
    if (kind == int'(ib_cl_coh_checker::EV_LOAD) || kind == int'(ib_cl_coh_checker::EV_LR) ||
        kind == int'(ib_cl_coh_checker::EV_AMO)) begin
      for (int b = 0; b < 4; b++) begin
        if (r.mem_be[b]) begin
          ib_ref_dpi_pkg::ib_ref_mem_write8({r.mem_addr[31:2], 2'(b)}, r.mem_rdata[8*b+:8]);
        end
      end
    end
`ifdef IB_TB_FP_IFACE
    ib_ref_dpi_pkg::ib_ref_set_fp_record(32'(r.frd_we), 32'(r.frd), r.frd_wdata, 32'(r.fp_late),
                                         32'(r.fp_tag), 32'(r.fflags));
`endif
    res = ib_ref_dpi_pkg::ib_ref_check(
        32'(r.kind),
        r.pc,
        r.insn,
        32'(r.priv),
        r.cause,
        r.tval,
        32'(r.nmi),
        32'(r.rd_we),
        32'(r.rd),
        r.rd_wdata,
        32'(r.mem_valid),
        32'(r.mem_we),
        r.mem_addr,
        32'(r.mem_be),
        r.mem_wdata,
        r.mem_rdata,
        r.next_pc,
        32'(dev),
        r.mem_rdata
    );
    if (res != 0) msg = ib_ref_dpi_pkg::ib_ref_last_error();
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
    n_ret++;
    last_pc  = r.pc;
    last_cyc = vif.cycle;
    if (res != 0) begin
      fail($sformatf("reference model mismatch, slot %0d: %s", slot, msg));
      return;
    end
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && priv_size != 0 &&
        r.mem_addr - priv_base < priv_size) begin
      n_priv++;
    end
    if (kind >= 0) begin
      n_axi++;
      if (trace) begin
        $display("[cl] cycle %0d core %0d pc %h %s %h be %b rdata %h wdata %h", vif.cycle, core,
                 r.pc, ib_cl_coh_checker::kind_e'(kind), r.mem_addr, r.mem_be, r.mem_rdata,
                 r.mem_wdata);
      end
      coh.put(core, ib_cl_coh_checker::kind_e'(kind), r.mem_addr, r.mem_be, r.mem_rdata,
              r.mem_wdata, vif.cycle, r.pc);
    end
    if (r.kind == ib_pkg::RET_INSN && r.mem_valid && r.mem_we) begin
      if (r.mem_addr == tohost) begin
        done     = 1'b1;
        exit_val = r.mem_wdata;
        t_done   = vif.cycle;
      end
      if (result_base != 0 && r.mem_addr >= result_base && r.mem_addr < result_base + 256) begin
        result[(r.mem_addr-result_base)>>2] = r.mem_wdata;
      end
    end
  endfunction

  // Checks the records of one cycle (called at the falling edge).
  function void sample ();
    ib_pkg::ib_retire_t r[2];
    if (vif.rst_n !== 1'b1 || failed || done) return;
    r = (core == 0) ? vif.ret0 : vif.ret1;
    if (irq_obs) begin
      ib_pkg::ib_irq_t q = vif.core_irq[core];
      void'(ib_ref_dpi_pkg::ib_ref_select(core));
      ib_ref_dpi_pkg::ib_ref_set_irq(
          {20'h0, q.meip === 1'b1, 3'b000, q.mtip === 1'b1, 3'b000, q.msip === 1'b1, 3'b000},
          32'(q.ext_id), 32'(q.nmi === 1'b1));
      void'(ib_ref_dpi_pkg::ib_ref_select(0));
    end
    for (int s = 0; s < 2; s++) begin
      if (r[s].kind == ib_pkg::RET_NONE) continue;
      check_record(r[s], s);
      if (failed || done) return;
    end
  endfunction

endclass : ib_cl_core_chk
