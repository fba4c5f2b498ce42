// ib_ic_pmp_map: the PMP setting of the I-cache unit testbench and its reference. Entry 0 (locked,
// so it applies to M-mode too) is a 512-byte NAPOT window of AXI memory without execute
// permission, placed next to the lines of the address pool (7 way strides + 512 bytes into AXI
// memory, not 4 KiB-aligned, so a double grant's upper block and a next-line prefetch can fall
// into it); entry 1 (unlocked) grants read, write and execute everywhere; the others are off.
// A fetch block is executable exactly when it lies outside the window (PMP chapter: lowest
// matching entry decides; M-mode is checked only against locked entries).
class ib_ic_pmp_map;

  static function bit [31:0] win_base();
    return ib_pkg::IbCfgDefault.AxiMemBase +
        7 * (ib_pkg::IbCfgDefault.IcacheBytes / ib_pkg::IbCfgDefault.IcacheWays) + 512;
  endfunction

  static function bit in_window(bit [31:0] a);
    return a >= win_base() && a < win_base() + 512;
  endfunction

  static function ib_pmp_pkg::ib_pmp_entry_t entry(int i);
    ib_pmp_pkg::ib_pmp_entry_t        e;
    bit                        [31:0] b;
    b = win_base();
    e = '0;
    if (i == 0) begin
      e.lock = 1'b1;
      e.mode = ib_pmp_pkg::PMP_NAPOT;
      e.r    = 1'b1;
      e.addr = {2'b00, b[31:2]};
      e.care = 32'hffff_ff80;  // 512 bytes: word-address bits 6:0 not compared
    end else if (i == 1) begin
      e.mode = ib_pmp_pkg::PMP_NAPOT;
      e.r    = 1'b1;
      e.w    = 1'b1;
      e.x    = 1'b1;
      e.addr = 32'd0;
      e.care = 32'd0;  // every address
    end
    return e;
  endfunction

endclass : ib_ic_pmp_map
