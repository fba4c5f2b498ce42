// ib_probe_if: signals the testbench observes inside ib_top or drives as static inputs.
// Observed (assigned by the top through the paths of ib_tb_paths.svh): the core's retirement
// port, its DTCM data port handshake, its interrupt input, the AXI slave port's TCM write
// notification, the core's fetch-port handshake, the error events of the I-cache and the AXI
// instruction master and the fault outputs. Driven by the test: hart id, boot address and fetch
// enable.
interface ib_probe_if (
    input logic clk,   // core clock
    input logic rst_n  // core reset
);

  // Error event ports per source, one per detector: the widths below are IbErrTcmDets (4),
  // IbErrIcDets (4) and IbErrAxiIDets (5) of ib_pkg
  initial begin
    if (ib_pkg::IbErrTcmDets != 4 || ib_pkg::IbErrIcDets != 4 || ib_pkg::IbErrAxiIDets != 5)
      $fatal(1, "ib_probe_if: event port widths differ from ib_pkg");
  end

  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Static inputs of ib_top (driven by the test)
  logic                  [31:0]             hart_id;
  logic                  [31:0]             boot_addr;
  logic                                     fetch_enable;
  // Core retirement port, slot 0 older
  ib_pkg::ib_retire_t    [ 1:0]             retire;
  // FP fields of the retirement port (ib_retire_t frd_we .. fflags, per slot) and the FP unit's
  // completion record (ib_fp_done_t): zero where the core has no FP interface (IB_TB_FP_IFACE
  // undefined: an ib_pkg without those fields)
  logic                  [ 1:0]             ret_frd_we;
  logic                  [ 1:0][ 4:0]       ret_frd;
  logic                  [ 1:0][31:0]       ret_frd_wdata;
  logic                  [ 1:0]             ret_fp_late;
  logic                  [ 1:0][ 3:0]       ret_fp_tag;
  logic                  [ 1:0][ 4:0]       ret_fflags;
  logic                                     fp_done_valid;
  logic                  [ 3:0]             fp_done_tag;
  logic                  [ 4:0]             fp_done_frd;
  logic                  [31:0]             fp_done_wdata;
  logic                  [ 4:0]             fp_done_fflags;
  // Core DTCM data port handshake (request valid, grant)
  logic                                     dtcm_valid;
  logic                                     dtcm_gnt;
  // ... its word address (the ME register's or the EX address, as the port selects it), and the
  // store-buffer drain granted by the DTCM with the drained store's address
  logic                  [31:0]             dtcm_addr;
  logic                                     dtcm_drain_gnt;
  logic                  [31:0]             drain_addr;
  // AXI slave port: a write beat reached a TCM word (the cycle after its grant), the byte
  // address of that 64-bit word, and the uncorrectable-merge flag of the beat
  logic                                     dma_wr_valid;
  logic                  [31:0]             dma_wr_addr;
  logic                                     dma_wr_err;
  // Interrupt request as the core sees it
  ib_pkg::ib_irq_t                          core_irq;
  // What the pipeline waits on: {core clock gated (WFI), fence drain, AMO, device access, divide}
  logic                  [ 4:0]             core_wait;
  // TCM error events (ITCM, DTCM; one port per bank and half), scrubber pass pulses and scrub
  // counters per TCM (index 0 ITCM, 1 DTCM; counters: words, corrected, uncorrectable, passes)
  logic                  [ 3:0]             itcm_err_valid;
  ib_pkg::ib_err_event_t [ 3:0]             itcm_err;
  logic                  [ 3:0]             dtcm_err_valid;
  ib_pkg::ib_err_event_t [ 3:0]             dtcm_err;
  logic                  [ 1:0]             scrub_pass;
  // Scrubber requests at their controllers (index 0 ITCM, 1 DTCM): valid, grant, bank
  logic                  [ 1:0]             scrub_valid;
  logic                  [ 1:0]             scrub_gnt;
  logic                  [ 1:0]             scrub_bank;
  logic                  [ 1:0][ 3:0][31:0] scrub_cnt;
  // Run-control debug: halt request, resume request, core halted
  logic                                     dbg_halt_req;
  logic                                     dbg_resume_req;
  logic                                     dbg_halted;
  logic                                     dbg_abs_busy;  // ABSSTATUS.BUSY
  // Debug cover points: DSTATUS.CAUSE; an abstract command started in the core's engine (its
  // kind, ib_dbg_abs_pkg::ib_abs_kind_e, and memory size) and ABSSTATUS.ERR; per WB slot: a
  // trigger stopped the instruction this cycle (exception or halt), the halt action, and a fired
  // trigger of kind LOAD (STORE) stopped a load (store; an AMO is both)
  logic                  [ 2:0]             dbg_cause;
  logic                                     dbg_abs_start;
  logic                  [ 2:0]             dbg_abs_kind;
  logic                  [ 1:0]             dbg_abs_size;
  logic                  [ 2:0]             dbg_abs_err;
  logic                  [ 1:0]             dbg_trig_stop;
  logic                  [ 1:0]             dbg_trig_halt;
  logic                  [ 1:0]             dbg_trig_load;
  logic                  [ 1:0]             dbg_trig_store;
  // Fault outputs
  logic                                     fault;
  logic                                     safe_state;
  logic                                     reset_req;
  // Core fetch port (to the ITCM and the I-cache): request, its block address, grant, response
  logic                                     imem_valid;
  logic                  [31:0]             imem_addr;
  logic                                     imem_gnt;
  logic                                     imem_rvalid;
  // Error events of the I-cache (parity, one port per way) and of the AXI instruction master
  // (bus error on port 0, timeout of ID i on port 1 + i)
  logic                  [ 3:0]             ic_err_valid;
  ib_pkg::ib_err_event_t [ 3:0]             ic_err;
  logic                  [ 4:0]             im_err_valid;
  ib_pkg::ib_err_event_t [ 4:0]             im_err;

endinterface : ib_probe_if
