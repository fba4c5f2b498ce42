// ib_ifetch_region_monitor: every read address of the AXI instruction master must lie in a line
// (Cfg.CacheLineBytes, 32 bytes) that the program image occupies, or in the line after such a
// line. Written from the I-cache chapter: a line fill reads the line of a fetch request (a WRAP
// burst from the line's first beat or from the requested block), an uncached fetch reads the
// requested 64-bit block, and the one read the I-cache makes of its own is the next-line
// prefetch (line X + 1 of a demand line X; a request that meets X + 1 while it fills makes
// X + 2 the candidate, which is the next line of X + 1). Fetch requests follow the program and
// its predictions (BTB targets and return addresses that the program's own control transfers
// wrote), so every request lies in the image unless a prediction reads state that nothing has
// written. allow(lo, hi) adds a range the program may fetch from besides the image.
// For an image entirely in the TCMs no AXI instruction read is allowed at all. A wrong path
// that runs sequentially past the end of an image region into AXI memory is allowed one line.
// A monitor made disarmed (armed = 0) checks nothing until arm() gives it an image.
class ib_ifetch_region_monitor;

  localparam int unsigned LineBytes = 32;
  localparam int unsigned MaxLogged = 8;

  ib_axi_pkg::ib_axi_vif vif;
  bit armed;  // reads are checked (and counted)
  bit failed;
  string fail_msg;
  int unsigned n_reads;  // address handshakes seen
  int unsigned n_bad;  // of those outside the allowed lines

  local bit allowed[bit [26:0]];  // line index (address / 32)

  function new(ib_axi_pkg::ib_axi_vif vif, bit armed = 1'b1);
    this.vif   = vif;
    this.armed = armed;
  endfunction

  // Checks from now on against this image alone (the lines of an earlier one are dropped).
  function void arm(ib_mem_image img);
    allowed.delete();
    use_image(img);
    armed = 1'b1;
  endfunction

  function void disarm();
    armed = 1'b0;
  endfunction

  local function void add_line(bit [31:0] a);
    bit [26:0] l = a[31:5];
    allowed[l]       = 1'b1;
    allowed[l+27'd1] = 1'b1;
  endfunction

  // Every line the image occupies (its bytes), each with the next line.
  function void use_image(ib_mem_image img);
    bit [26:0] last = '1;
    bit        any = 1'b0;
    foreach (img.bytes[a]) begin
      bit [31:0] aa = 32'(a);
      if (any && aa[31:5] == last) continue;
      add_line(aa);
      last = aa[31:5];
      any  = 1'b1;
    end
  endfunction

  // A further range [lo, hi) the program may fetch from.
  function void allow(bit [31:0] lo, bit [31:0] hi);
    for (bit [32:0] a = {1'b0, lo[31:5], 5'd0}; a < {1'b0, hi}; a += LineBytes) add_line(a[31:0]);
  endfunction

  local function void on_ar();
    bit    [31:0] a = vif.araddr;
    string        msg;
    n_reads++;
    if (allowed.exists(a[31:5])) return;
    n_bad++;
    msg = $sformatf(
        "instruction master read at %h (ID %0d, ARLEN %0d, cycle %0d): %s",
        a,
        vif.arid,
        vif.arlen,
        vif.cycle,
        "not in a line the program image occupies nor the next one"
    );
    // The first MaxLogged reads outside are logged; the first is the failure message.
    if (n_bad <= MaxLogged) $display("[%0d] ifetch_region: error: %s", vif.cycle, msg);
    if (!failed) begin
      failed   = 1'b1;
      fail_msg = msg;
    end
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      if (armed && vif.arvalid === 1'b1 && vif.arready === 1'b1) on_ar();
    end
  endtask

endclass : ib_ifetch_region_monitor
