// ib_axi_mem_cfg: knobs of the AXI memory-model slave. Percentages are per cycle (ready, gaps)
// or per burst (errors, dropped responses). Error windows answer every burst that touches them
// with the given response.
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
  // Error windows: [base, base + size) answers resp
  bit          [31:0] err_base    [$];
  bit          [31:0] err_size    [$];
  bit          [ 1:0] err_resp    [$];

  // Error windows per beat: a window answers its response only on the beats whose address lies
  // in it (the other beats of the burst answer OKAY), decided when the beat is sent.
  bit                 err_per_beat     = 1'b0;
  // Beats answered with an error carry random data instead of the memory's bytes.
  bit                 err_junk         = 1'b0;
  // Read latencies by address: the next read burst whose start address lies in
  // [lat_base[i], lat_base[i] + 32) takes lat_cycles[i] as its latency instead of
  // a random one (the entry is used once). With a free R channel its first beat handshakes
  // latency + 1 cycles after the address (rready high).
  bit          [31:0] lat_base    [$];
  int unsigned        lat_cycles  [$];
  // Read data taken from the memory at the address handshake (a write to the memory while the
  // read is outstanding is not seen by it), instead of when each beat is sent.
  bit                 data_at_ar       = 1'b0;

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
  endfunction

  function void add_err_window(bit [31:0] base, bit [31:0] size, bit [1:0] resp);
    err_base.push_back(base);
    err_size.push_back(size);
    err_resp.push_back(resp);
  endfunction

  function void clear_err_windows();
    err_base.delete();
    err_size.delete();
    err_resp.delete();
  endfunction

  function void add_addr_latency(bit [31:0] base, int unsigned cycles);
    lat_base.push_back(base);
    lat_cycles.push_back(cycles);
  endfunction

endclass : ib_axi_mem_cfg
