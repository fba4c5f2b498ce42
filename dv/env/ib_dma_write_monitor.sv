// ib_dma_write_monitor: applies the AXI slave port's writes to the reference model when they reach
// the TCM, not at the B response, so that a core load racing a DMA write is checked against the
// memory contents of that cycle. The AW and W handshakes of the port give every beat's address,
// lanes, data and strobes, in AW order (W may lead AW); a burst whose beats do not all lie in one
// TCM (DECERR) has no TCM beats. ib_top's TCM write notification (probe dma_wr_valid: the cycle
// after the beat's grant, with the 64-bit word address) takes the oldest TCM beat that has its
// data; the addresses must agree, and the strobed bytes go to the model (ib_ref_dma_write8, which
// also clears a reservation on the granule). A beat whose merge found an uncorrectable word
// (probe dma_wr_err) leaves memory unchanged. When a B response arrives, every TCM beat of the
// oldest burst of its ID must have been notified. An exclusive write (AWLOCK) writes every beat
// or none (TCM chapter, exclusive accesses): while the oldest TCM beat is the first beat of an
// undecided exclusive burst, a notification at its word decides it written, one at another word
// decides it failed (its beats are dropped); its B must then be EXOKAY or OKAY accordingly (a
// burst still undecided at its B is decided by it: OKAY drops its beats, EXOKAY is an error).
// A failed exclusive write followed in the write path by another burst to the same word is
// taken as written and reported at its B: the tests with exclusive writes and this monitor keep
// one burst per word in flight. sample() is called once per core cycle by the reference-model
// scoreboard, before that cycle's retirement checks.
class ib_dma_write_monitor;

  typedef struct {
    bit [31:0] addr;   // beat address
    bit [7:0]  lanes;  // byte lanes of the beat on the bus
    bit [63:0] data;
    bit [7:0]  strb;
    int        burst;  // index of its burst in bursts
  } beat_t;

  typedef struct {
    bit [3:0]    id;
    bit          tcm;     // every beat lies in one TCM (OKAY expected)
    int unsigned beats;
    int unsigned n_data;  // W beats attached
    int unsigned n_done;  // TCM beats notified
    bit          excl;    // exclusive write (AWLOCK)
    int unsigned state;   // exclusive: 0 undecided, 1 written, 2 failed (beats dropped)
  } burst_t;

  ib_axi_pkg::ib_axi_vif axi;
  virtual ib_probe_if probe;
  ib_pkg::ib_cfg_t cfg;
  bit to_model = 1'b1;
  bit enable = 1'b1;  // cleared by a test whose exclusive writes race on one word
  bit failed;
  string fail_msg;
  longint unsigned n_beats;  // TCM beats applied
  longint unsigned n_err_beats;  // TCM beats that found an uncorrectable word

  local ib_axi_pkg::ib_axi_txn aw_txn[int];  // AW fields per burst (beat addresses and lanes)
  local burst_t bursts[int];
  local int n_bursts;
  local int data_burst;  // oldest burst still waiting for W beats
  local bit [63:0] w_data_q[$];
  local bit [7:0] w_strb_q[$];
  local beat_t tcm_q[$];  // TCM beats with data, not yet notified
  local int b_wait[16][$];  // bursts waiting for B, per ID

  int unsigned ref_inst = 0;  // reference-model instance (ib_env_pkg::ib_ref_enter)

  function new(ib_axi_pkg::ib_axi_vif axi, virtual ib_probe_if probe, ib_pkg::ib_cfg_t cfg);
    this.axi   = axi;
    this.probe = probe;
    this.cfg   = cfg;
  endfunction

  local function void fail(string msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
      $display("[%0d] dma write monitor: %s", probe.cycle, msg);
    end
  endfunction

  // A reset drops the bursts in flight.
  function void reset_state();
    aw_txn.delete();
    bursts.delete();
    n_bursts   = 0;
    data_burst = 0;
    w_data_q.delete();
    w_strb_q.delete();
    tcm_q.delete();
    for (int i = 0; i < 16; i++) b_wait[i].delete();
  endfunction

  local function void attach_w();
    while (w_data_q.size() != 0 && data_burst < n_bursts) begin
      burst_t b = bursts[data_burst];
      beat_t  bt;
      bt.addr  = aw_txn[data_burst].beat_addr(b.n_data);
      bt.lanes = aw_txn[data_burst].beat_lanes(b.n_data, axi.bus_bytes);
      bt.data  = w_data_q.pop_front();
      bt.strb  = w_strb_q.pop_front();
      bt.burst = data_burst;
      if (b.tcm && !(b.excl && b.state == 2)) tcm_q.push_back(bt);
      b.n_data++;
      bursts[data_burst] = b;
      if (b.n_data == b.beats) begin
        aw_txn.delete(data_burst);
        data_burst++;
      end
    end
  endfunction

  local function void apply(bit [31:0] word_addr, bit err);
    beat_t              bt;
    int unsigned        bus = axi.bus_bytes;
    bit          [31:0] base;
    // An undecided exclusive burst at the head: written if this is its first beat's word.
    while (tcm_q.size() != 0 && bursts[tcm_q[0].burst].excl &&
           bursts[tcm_q[0].burst].state == 0) begin
      burst_t b = bursts[tcm_q[0].burst];
      if ((tcm_q[0].addr & ~32'h7) == (word_addr & ~32'h7)) begin
        b.state                = 1;
        bursts[tcm_q[0].burst] = b;
      end else begin
        drop(tcm_q[0].burst);
      end
    end
    if (tcm_q.size() == 0) begin
      fail($sformatf("TCM write of word %h without a W beat of a TCM burst", word_addr));
      return;
    end
    bt = tcm_q.pop_front();
    if ((bt.addr & ~32'h7) != (word_addr & ~32'h7)) begin
      fail($sformatf("TCM write of word %h, the next W beat is at %h", word_addr, bt.addr));
      return;
    end
    begin
      burst_t b = bursts[bt.burst];
      b.n_done++;
      bursts[bt.burst] = b;
    end
    if (err) begin
      n_err_beats++;
      return;
    end
    n_beats++;
    if (!to_model) return;
    base = bt.addr & ~(32'(bus) - 1);
    for (int unsigned b = 0; b < bus; b++) begin
      if (bt.strb[b] && bt.lanes[b]) ib_ref_dma_write8_at(ref_inst, base + b, bt.data[8*b+:8]);
    end
  endfunction

  // A failed exclusive burst: its beats leave the TCM queue (and are not queued later).
  local function void drop(int k);
    burst_t b = bursts[k];
    b.state   = 2;
    bursts[k] = b;
    for (int i = tcm_q.size() - 1; i >= 0; i--) begin
      if (tcm_q[i].burst == k) tcm_q.delete(i);
    end
  endfunction

  local function void response(bit [3:0] id, bit [1:0] resp);
    int     k;
    burst_t b;
    if (b_wait[id].size() == 0) return;  // the DMA scoreboard reports a B without a burst
    k = b_wait[id].pop_front();
    b = bursts[k];
    if (b.tcm && b.excl) begin
      if (b.state == 0 && resp == ib_pkg::AXI_RESP_OKAY) begin
        drop(k);
        b = bursts[k];
      end
      if ((resp == ib_pkg::AXI_RESP_EXOKAY) != (b.state == 1)) begin
        fail($sformatf(
             "exclusive write of ID %0d: B %0d, but %0d of its %0d beats reached the TCM",
             id,
             resp,
             b.n_done,
             b.beats
             ));
      end
      if (b.state == 2) begin
        bursts.delete(k);
        return;
      end
    end
    if (b.tcm && b.n_done != b.beats) begin
      fail($sformatf(
           "B of ID %0d: %0d of the burst's %0d beats reached the TCM", id, b.n_done, b.beats));
    end
    bursts.delete(k);
  endfunction

  // One core cycle (called at the rising edge, with the other monitors' view of the signals).
  function void sample ();
    if (!enable) return;
    if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
      ib_axi_pkg::ib_axi_txn t = new();
      burst_t                b;
      t.is_write       = 1'b1;
      t.id             = axi.awid;
      t.addr           = axi.awaddr;
      t.len            = axi.awlen;
      t.size           = axi.awsize;
      t.burst          = axi.awburst;
      b.id             = t.id;
      b.tcm            = ib_dma_scoreboard::expected_resp(cfg, t) == ib_pkg::AXI_RESP_OKAY;
      b.beats          = t.beats();
      b.n_data         = 0;
      b.n_done         = 0;
      b.excl           = axi.awlock === 1'b1;
      b.state          = 0;
      aw_txn[n_bursts] = t;
      bursts[n_bursts] = b;
      b_wait[t.id].push_back(n_bursts);
      n_bursts++;
    end
    if (axi.wvalid === 1'b1 && axi.wready === 1'b1) begin
      w_data_q.push_back(axi.wdata);
      w_strb_q.push_back(axi.wstrb);
    end
    attach_w();
    if (probe.dma_wr_valid === 1'b1) apply(probe.dma_wr_addr, probe.dma_wr_err === 1'b1);
    if (axi.bvalid === 1'b1 && axi.bready === 1'b1) response(axi.bid, axi.bresp);
  endfunction

endclass : ib_dma_write_monitor
