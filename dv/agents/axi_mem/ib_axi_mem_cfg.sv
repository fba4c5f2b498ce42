// ib_axi_mem_cfg: knobs of the AXI memory-model slave. Percentages are per cycle (ready, gaps,
// stalls) or per burst (errors, dropped responses). Error windows answer every burst that touches
// them with the given response; error rules answer the next bursts that touch a window (once or
// a given number of times, optionally only on one beat); drop rules leave the next bursts that
// touch a window unanswered, or answer them late.
class ib_axi_mem_cfg;

  int unsigned        ar_ready_pct     = 70;  // arready high in a cycle with room for a read
  int unsigned        aw_ready_pct     = 70;
  int unsigned        w_ready_pct      = 80;
  int unsigned        max_reads        = 4;  // outstanding read bursts accepted
  int unsigned        max_writes       = 4;
  int unsigned        lat_min          = 1;  // cycles from address handshake to the first R beat
  int unsigned        lat_max          = 12;
  int unsigned        b_lat_min        = 1;  // cycles from the last W beat to B
  int unsigned        b_lat_max        = 8;
  int unsigned        r_gap_pct        = 15;  // idle cycle between two beats of a burst
  bit                 reorder          = 1'b1;  // answer different IDs out of order
  int unsigned        slverr_pct       = 0;
  int unsigned        decerr_pct       = 0;
  int unsigned        drop_pct         = 0;  // never answer the burst (missing response)
  // Stalls: in a cycle without a stall, one starts with stall_pct percent and lasts 1 to
  // stall_max cycles; during it every ready is low and no R or B beat is presented.
  int unsigned        stall_pct        = 0;
  int unsigned        stall_max        = 20;
  // Error windows: [base, base + size) answers resp (err_dir: 0 reads, 1 writes, 2 both)
  bit          [31:0] err_base    [$];
  bit          [31:0] err_size    [$];
  bit          [ 1:0] err_resp    [$];
  int unsigned        err_dir     [$];

  // Error and drop rules, consumed by the bursts they hit (first matching rule first).
  typedef struct {
    bit          is_write;
    bit [31:0]   base;
    bit [31:0]   size;
    bit [1:0]    resp;      // error rules: SLVERR or DECERR
    int          beat;      // error rules: -1 every beat, else only this beat (reads)
    int unsigned count;     // bursts left
    bit          drop;      // drop rule
    int unsigned late;      // drop rules: 0 never answered, else answered this many cycles late
  } rule_t;
  rule_t              rules         [$];

  // Error windows per beat: a window answers its response only on the beats whose address lies
  // in it (the other beats of the burst answer OKAY), decided when the beat is sent.
  bit                 err_per_beat       = 1'b0;
  // Beats answered with an error carry random data instead of the memory's bytes.
  bit                 err_junk           = 1'b0;
  // Read latencies by address: the next read burst whose start address lies in
  // [lat_base[i], lat_base[i] + 32) takes lat_cycles[i] as its latency instead of
  // a random one (the entry is used once). With a free R channel its first beat handshakes
  // latency + 1 cycles after the address (rready high).
  bit          [31:0] lat_base      [$];
  int unsigned        lat_cycles    [$];
  // Read data taken from the memory at the address handshake (a write to the memory while the
  // read is outstanding is not seen by it), instead of when each beat is sent.
  bit                 data_at_ar         = 1'b0;

  // Exclusive accesses (AxLOCK, AMBA AXI4 "Exclusive accesses"): with excl_en the slave has a
  // monitor per ID in its memory (ib_axi_mem); a legal exclusive read (1 to 16 beats, a power of
  // two; a power-of-two number of bytes up to 128, aligned to it) answered without error sets
  // it and answers EXOKAY; an exclusive write succeeds (EXOKAY, written) only while its ID's
  // monitor holds its address, size and length, else OKAY and nothing written. excl_fail_pct:
  // exclusive writes that fail at random although the monitor holds (another master's write
  // the model does not show). Without excl_en an exclusive access is a normal one answered OKAY
  // (a slave without exclusive support). peer: another master that may write the word of an
  // exclusive read when it is accepted (ib_axi_mem_peer).
  bit                 excl_en            = 1'b0;
  int unsigned        excl_fail_pct      = 0;
  // A window without exclusive support (as a slave without a monitor): an exclusive read there
  // is answered OKAY and sets nothing (size 0: none).
  bit          [31:0] excl_none_base     = '0;
  bit          [31:0] excl_none_size     = '0;

  // Full-speed slave: always ready, no latency beyond one cycle, no gaps, no errors.
  function void set_zero_wait();
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    lat_min      = 1;
    lat_max      = 1;
    b_lat_min    = 1;
    b_lat_max    = 1;
    r_gap_pct    = 0;
    slverr_pct   = 0;
    decerr_pct   = 0;
    drop_pct     = 0;
    stall_pct    = 0;
  endfunction

  // Fixed read latency lat (address handshake to first R beat), no gaps, always ready.
  function void set_fixed_latency(int unsigned lat);
    set_zero_wait();
    lat_min = lat;
    lat_max = lat;
  endfunction

  function void add_err_window(bit [31:0] base, bit [31:0] size, bit [1:0] resp,
                               int unsigned dir = 2);
    err_base.push_back(base);
    err_size.push_back(size);
    err_resp.push_back(resp);
    err_dir.push_back(dir);
  endfunction

  function void clear_err_windows();
    err_base.delete();
    err_size.delete();
    err_resp.delete();
    err_dir.delete();
  endfunction

  // The next `count` bursts of that direction touching [base, base + size) answer resp (on every
  // beat, or on read beat `beat` only).
  function void add_err_rule(bit is_write, bit [31:0] base, bit [31:0] size, bit [1:0] resp,
                             int unsigned count = 1, int beat = -1);
    rule_t r;
    r.is_write = is_write;
    r.base     = base;
    r.size     = size;
    r.resp     = resp;
    r.beat     = beat;
    r.count    = count;
    r.drop     = 1'b0;
    r.late     = 0;
    rules.push_back(r);
  endfunction

  // The next `count` bursts of that direction touching [base, base + size) are not answered
  // (late = 0) or answered `late` cycles after they would have been.
  function void add_drop_rule(bit is_write, bit [31:0] base, bit [31:0] size,
                              int unsigned count = 1, int unsigned late = 0);
    rule_t r;
    r.is_write = is_write;
    r.base     = base;
    r.size     = size;
    r.resp     = 2'b00;
    r.beat     = -1;
    r.count    = count;
    r.drop     = 1'b1;
    r.late     = late;
    rules.push_back(r);
  endfunction

  // Rules not yet consumed.
  function int unsigned rules_left();
    int unsigned n = 0;
    foreach (rules[i]) n += rules[i].count;
    return n;
  endfunction

  function void add_addr_latency(bit [31:0] base, int unsigned cycles);
    lat_base.push_back(base);
    lat_cycles.push_back(cycles);
  endfunction

endclass : ib_axi_mem_cfg
