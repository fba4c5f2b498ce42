// ib_tcm_requester: drives one requester port of a TCM (core A, core B, drain, scrubber) with
// random traffic. A request is held until granted. Reads go anywhere in the TCM (or a hot set of
// words, for bank conflicts), a share of them outside it (out_pct, the core data port's unused
// EX reads); writes only into the requester's write window. Core A can issue
// the AMO sequence of the contract: a locked read and, as its next access, a write of the same
// word. Requests stop while the reset is asserted.
class ib_tcm_requester;

  string name;
  virtual ib_tcm_port_if vif;
  virtual ib_tcm_err_if vrst;
  bit [31:0] base;
  int unsigned size_bytes;
  // Knobs
  int unsigned rate_pct;  // chance of a new request in a cycle
  int unsigned write_pct;  // share of writes
  int unsigned lock_pct;  // share of reads that are locked (AMO)
  int unsigned partial_pct;  // share of writes with partial byte enables
  int unsigned wr_lo;  // write window: byte offsets [wr_lo, wr_hi)
  int unsigned wr_hi;
  bit full_word_writes;  // writes always set all eight byte enables
  int unsigned out_pct;  // share of (unlocked) reads whose address lies outside the window
  // State
  bit amo_pending;
  bit [31:0] amo_addr;
  int unsigned hot[8];
  int unsigned issued;
  ib_pkg::ib_tcm_req_t directed[$];  // requests issued before any random one

  function new(string n, virtual ib_tcm_port_if v, virtual ib_tcm_err_if r, bit [31:0] b,
               int unsigned size);
    name             = n;
    vif              = v;
    vrst             = r;
    base             = b;
    size_bytes       = size;
    rate_pct         = 0;
    write_pct        = 0;
    lock_pct         = 0;
    partial_pct      = 50;
    wr_lo            = size / 2;
    wr_hi            = size;
    full_word_writes = 1'b0;
    out_pct          = 0;
    amo_pending      = 1'b0;
    issued           = 0;
    foreach (hot[i]) hot[i] = $urandom_range(size / 8 - 1);
  endfunction

  function bit [31:0] rand_read_addr();
    int unsigned w;
    w = ($urandom_range(2) == 0) ? hot[$urandom_range(7)] : $urandom_range(size_bytes / 8 - 1);
    return base + (w << 3) + $urandom_range(7);
  endfunction

  function bit [31:0] rand_write_addr();
    int unsigned w;
    int unsigned lo;
    int unsigned hi;
    lo = wr_lo / 8;
    hi = wr_hi / 8 - 1;
    w = ($urandom_range(2) == 0) ? lo + (hot[$urandom_range(7)] % (hi - lo + 1)) :
        $urandom_range(hi, lo);
    return base + (w << 3);
  endfunction

  // An address outside the window: one bit above the window's offset bits flipped (the core
  // data port's EX read of a load whose offset leaves the base register's TCM).
  function bit [31:0] out_addr(bit [31:0] a);
    return a ^ (32'd1 << $urandom_range(31, $clog2(size_bytes)));
  endfunction

  function bit [7:0] rand_be();
    if (full_word_writes || $urandom_range(99) >= partial_pct) return 8'hff;
    case ($urandom_range(
        5
    ))
      0:       return 8'h01 << $urandom_range(7);  // byte
      1:       return 8'h03 << (2 * $urandom_range(3));  // halfword
      2:       return ($urandom_range(1) != 0) ? 8'h0f : 8'hf0;  // full half only
      3:       return 8'h00;  // writes nothing
      default: return 8'($urandom());
    endcase
  endfunction

  task next_request();
    ib_pkg::ib_tcm_req_t r;
    r.addr  = '0;
    r.we    = 1'b0;
    r.be    = '0;
    r.wdata = {$urandom(), $urandom()};
    r.lock  = 1'b0;
    if (directed.size() > 0 && !amo_pending) begin
      r = directed.pop_front();
      if (r.lock && !r.we) begin
        amo_pending = 1'b1;
        amo_addr    = r.addr;
      end
    end else if (amo_pending) begin
      // Second half of an AMO: write the locked word.
      r.addr      = amo_addr;
      r.we        = 1'b1;
      r.be        = rand_be();
      amo_pending = 1'b0;
    end else if ($urandom_range(99) < rate_pct) begin
      if ($urandom_range(99) < write_pct) begin
        r.addr = rand_write_addr();
        r.we   = 1'b1;
        r.be   = rand_be();
      end else begin
        r.addr = rand_read_addr();
        if ($urandom_range(99) < out_pct) begin
          r.addr = out_addr(r.addr);
        end else if ($urandom_range(99) < lock_pct) begin
          // The AMO word must be writable by this requester.
          r.addr      = rand_write_addr();
          r.lock      = 1'b1;
          amo_pending = 1'b1;
          amo_addr    = r.addr;
        end
      end
    end else begin
      vif.valid = 1'b0;
      return;
    end
    vif.req   = r;
    vif.valid = 1'b1;
    issued++;
  endtask

  task run();
    vif.valid = 1'b0;
    vif.req   = '0;
    forever begin
      bit granted;
      @(negedge vif.clk);
      granted = vif.valid && vif.gnt;
      @(posedge vif.clk);
      #1;
      if (!vrst.rst_n) begin
        vif.valid   = 1'b0;
        amo_pending = 1'b0;
        continue;
      end
      if (!vif.valid || granted) next_request();
    end
  endtask

endclass : ib_tcm_requester
