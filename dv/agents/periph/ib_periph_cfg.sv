// ib_periph_cfg: knobs of the peripheral-port register-file slave. A response comes lat_min..
// lat_max cycles after the request (1 = the next cycle, the nominal timing); late_pct of the
// accesses take late_min..late_max cycles instead; err_pct answer with error, and so does every
// access to [err_base, err_base + err_size). lat_q gives the latencies of the next requests in
// order (one entry used per request, before the random choice); a latency past the port's
// response timeout makes ib_top complete the access with an error and drop the late response.
class ib_periph_cfg;

  int unsigned num_regs = 256;  // registers, word-indexed by addr[9:2] (aliases above)
  int unsigned lat_min = 1;
  int unsigned lat_max = 1;
  int unsigned late_pct = 0;
  int unsigned late_min = 2;
  int unsigned late_max = 20;
  int unsigned err_pct = 0;
  bit [31:0] err_base = 32'h4f00_0000;
  bit [31:0] err_size = 32'h0100_0000;
  int unsigned lat_q[$];

endclass : ib_periph_cfg
