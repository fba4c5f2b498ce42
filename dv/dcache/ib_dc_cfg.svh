// ib_dc_cfg: knobs of the D-cache bench, shared by all agents, and the address generator. The
// bench uses four sets and, per set, RwTags lines that are read and written (more lines than
// ways: evictions and write-backs) and RoTags lines that are only read (bus errors are injected
// on those only, so that a failed fill never drops a store the reference still expects).
class ib_dc_cfg;
  int unsigned rd_pct = 40;  // a read request in a cycle
  int unsigned st_pct = 25;  // a store joins the drain queue in a cycle
  int unsigned kill_pct = 8;  // a granted read's uop is flushed later
  int unsigned deny_pct = 4;  // a read is PMP-denied (only issued with no read outstanding)
  int unsigned ro_pct = 15;  // a read goes to a read-only line
  int unsigned rd_err_pct = 0;  // a read burst of a read-only line carries an error beat
  int unsigned rd_tmo_pct = 0;  // a read burst of a read-only line answers after the timeout
  int unsigned b_err_pct = 0;  // a B answers SLVERR or DECERR (data written)
  int unsigned lat_max = 12;  // slave latency of a transaction (cycles)
  int unsigned b_lat_min = 0;  // cycles added to the latency of a B
  int unsigned ready_pct = 70;  // AR/AW/W ready in a cycle
  int unsigned timeout_limit = 0;  // data master timeout (0: off)
  bit rd_en = 1;
  bit st_en = 1;
  bit dc_en = 1;
  int unsigned set_pool[4];

  function new();
    set_pool[0] = 0;
    set_pool[1] = 1;
    set_pool[2] = Sets / 2;
    set_pool[3] = Sets - 1;
  endfunction

  function automatic logic [31:0] line_addr(int unsigned tag, int unsigned set);
    return MemBase + (tag * Sets + set) * DcLineBytes;
  endfunction

  // A random line the bench reads and writes.
  function automatic logic [31:0] rw_line();
    return line_addr($urandom_range(RwTags - 1), set_pool[$urandom_range(3)]);
  endfunction

  // A random read-only line.
  function automatic logic [31:0] ro_line();
    return line_addr(RoTag0 + $urandom_range(RoTags - 1), set_pool[$urandom_range(3)]);
  endfunction

  function automatic bit is_ro(logic [31:0] a);
    int unsigned tag;
    tag = (a - MemBase) / (Sets * DcLineBytes);
    return a >= MemBase && tag >= RoTag0;
  endfunction
endclass : ib_dc_cfg
