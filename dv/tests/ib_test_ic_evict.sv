// ib_test_ic_evict: program ic_evict (code in AXI memory): capacity and conflict evictions. The
// test counts the line reads on the instruction master between the program's phase markers and
// checks the bounds that follow from the cache's geometry alone (Cfg.IcacheBytes,
// Cfg.IcacheWays, 32-byte lines), whatever the replacement order:
//  - second pass of a straight-line block of B lines with a cache of C lines: at least B - C
//    reads of the block's lines (at most C lines are held when it starts);
//  - calls of WAYS functions of one set, warm: no read of their lines;
//  - 16 rounds of WAYS + 1 functions of one set: at least 16 reads of their lines (one of them
//    is not held when a round starts);
//  - after FENCE.I (ways invalid, pseudo-LRU bits zero), WAYS fills of the set, then misses of
//    A and B and A again: the second A reads nothing (a pseudo-LRU tree points away from the way
//    used last, the fill of A, so the miss of B does not evict A).
class ib_test_ic_evict extends ib_test_ic_base;

  longint unsigned at_marker[int unsigned];  // cycle each marker was seen

  function new(ib_tb_vifs vifs);
    super.new("ic_evict", "ic_evict", vifs);
    max_cycles = 3_000_000;
  endfunction

  function void on_marker(bit [31:0] m);
    at_marker[m] = cycle();
  endfunction

  // Reads of the lines [lo, lo + size) between markers from and to.
  local function int unsigned reads(bit [31:0] lo, bit [31:0] size, int unsigned from,
                                    int unsigned to);
    if (!at_marker.exists(from) || !at_marker.exists(to)) begin
      fail($sformatf("phase markers %0d..%0d not seen", from, to));
      return 0;
    end
    return env.ifetch_mon.reads_in(lo, size, at_marker[from], at_marker[to]);
  endfunction

  // Reads of the lines of the functions conf0 .. conf<n-1> between markers from and to.
  local function int unsigned conf_reads(int unsigned n, int unsigned from, int unsigned to);
    int unsigned r = 0;
    for (int unsigned k = 0; k < n; k++) begin
      r += reads(
          sym(
              $sformatf("conf%0d", k)
          ) & ~32'(env.cfg.CacheLineBytes - 1),
          env.cfg.CacheLineBytes,
          from,
          to
      );
    end
    return r;
  endfunction

  // After FENCE.I and the fills of every way: A (conf<WAYS>) and B (conf<WAYS+1>) miss, then A
  // must not be read again.
  local function void check_mru();
    int unsigned        ways = env.cfg.IcacheWays;
    bit          [31:0] la = sym($sformatf("conf%0d", ways));
    bit          [31:0] lb = sym($sformatf("conf%0d", ways + 1));
    int unsigned        nb = reads(lb, env.cfg.CacheLineBytes, 8, 9);
    int unsigned        na = reads(la, env.cfg.CacheLineBytes, 9, 10);
    note($sformatf("after an invalidate-all: B read %0d times, the second A %0d times", nb, na));
    check(nb != 0, "B did not miss after the invalidate-all: scenario not reached");
    check(na == 0, {
          "the line filled last (A) was the victim of the next miss (B): the ",
          "pseudo-LRU does not point away from it"
          });
  endfunction

  function void final_checks();
    int unsigned        line = env.cfg.CacheLineBytes;
    int unsigned        ways = env.cfg.IcacheWays;
    int unsigned        cache_lines = env.cfg.IcacheBytes / line;
    bit          [31:0] blk = sym("cap_block");
    int unsigned        blk_bytes = sym("cap_block_end") - blk;
    int unsigned        block_lines = blk_bytes / line;
    int unsigned        pass1 = reads(blk, blk_bytes, 1, 2);
    int unsigned        pass2 = reads(blk, blk_bytes, 2, 3);
    int unsigned        warm = conf_reads(ways, 4, 5);
    int unsigned        conflict = conf_reads(ways + 1, 6, 7);
    note($sformatf(
         "capacity: block %0d lines, cache %0d lines: %0d and %0d line reads in the two passes",
         block_lines,
         cache_lines,
         pass1,
         pass2
         ));
    note($sformatf(
         "one set of %0d ways: %0d reads of %0d warm lines, %0d reads of %0d lines in 16 rounds",
         ways,
         warm,
         ways,
         conflict,
         ways + 1
         ));
    check(pass1 >= block_lines, $sformatf(
          "first pass: %0d line reads for %0d lines", pass1, block_lines));
    check(pass2 >= block_lines - cache_lines, $sformatf(
          "second pass: %0d line reads, at least %0d expected", pass2, block_lines - cache_lines));
    check(warm == 0, $sformatf("%0d reads of the %0d warm lines of one set", warm, ways));
    check_mru();
    check(conflict >= 16, $sformatf(
          "%0d reads in 16 rounds over %0d lines of one set", conflict, ways + 1));
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    run_ic();
  endtask

endclass : ib_test_ic_evict
