// ib_dc_st_agent: the store-buffer drain as the bench drives it: committed byte, halfword and
// word stores (naturally aligned, 64-bit word address with byte enables) to read-write lines,
// in order, valid and payload held until the grant. A granted store enters the reference.
class ib_dc_st_agent;
  virtual ib_dc_lsu_if vif;
  ib_dc_cfg            cfg;
  ib_dc_ref            refm;
  ib_tcm_req_t         q     [$];  // committed stores not yet granted
  int unsigned         n_st;
  bit                  gnt_s;

  function new(virtual ib_dc_lsu_if vif, ib_dc_cfg cfg, ib_dc_ref refm);
    this.vif  = vif;
    this.cfg  = cfg;
    this.refm = refm;
  endfunction

  function automatic void reset();
    q.delete();
    vif.st_valid = 1'b0;
  endfunction

  function automatic bit idle();
    return q.size() == 0;
  endfunction

  // A store of size bytes (1, 2 or 4) of data at a.
  function automatic void push(logic [31:0] a, int unsigned size, logic [31:0] data);
    ib_tcm_req_t       r;
    logic        [7:0] be;
    be      = 8'((1 << size) - 1) << a[2:0];
    r.addr  = {a[31:3], 3'b000};
    r.we    = 1'b1;
    r.be    = be;
    r.wdata = {data, data} << (8 * (a[1:0]));
    if (size == 4) r.wdata = {data, data};
    if (size == 2) r.wdata = {2{data[15:0], data[15:0]}};
    if (size == 1) r.wdata = {8{data[7:0]}};
    r.lock = 1'b0;
    r.user = 1'b0;
    q.push_back(r);
  endfunction

  function automatic void random_store();
    logic        [31:0] a;
    int unsigned        size;
    size = 1 << $urandom_range(2);
    a    = cfg.rw_line() + $urandom_range(31);
    a    = a & ~(size - 1);
    push(a, size, $urandom());
  endfunction

  function automatic void sample ();
    gnt_s = vif.st_valid && vif.st_gnt;
    if (!vif.rst_n) return;
    if (gnt_s) begin
      trace(q[0].addr, vif.cycle, $sformatf("store granted be %b data %h", q[0].be, q[0].wdata));
      refm.write64(q[0].addr, q[0].be, q[0].wdata);
      void'(q.pop_front());
      n_st++;
    end
  endfunction

  function automatic void drive();
    if (!vif.rst_n) begin
      reset();
      return;
    end
    if (cfg.st_en && q.size() < 8 && $urandom_range(99) < cfg.st_pct) random_store();
    vif.st_valid = q.size() != 0;
    if (q.size() != 0) vif.st_req = q[0];
  endfunction
endclass : ib_dc_st_agent
