// ib_dcc_req: one request of the L1 on the coherent interface as the L2 agent holds it: the
// request's fields, the request-data beats received, the answer the L2 chose (grant, data beats
// in wrap order, status of each beat) and the cycles of its life.
class ib_dcc_req;
  ib_coh_pkg::coh_req_op_e op;
  logic [7:0] id;
  logic [31:0] addr;
  logic [7:0] len;
  logic [2:0] size;
  logic wrap;
  logic [3:0] cache;
  logic [63:0] wdata[$];
  logic [7:0] wstrb[$];
  // Answer
  bit started;  // the L2 serves it (its line's transaction in progress)
  bit answered;  // every response beat (or the completion) sent
  bit as_data;  // answered with data beats (reads; a CleanUnique that lost
                // its line)
  ib_coh_pkg::coh_grant_e grant;
  logic [63:0] rdata[$];
  ib_coh_pkg::coh_resp_e resp[$];
  bit failed;  // some beat or the completion carries an error
  bit timeout;  // its errors are progress timeouts (rsp_timeout)
  ib_coh_pkg::coh_resp_e comp_resp;  // status of a completion
  bit dir_late;  // came while the L1 had a snoop of its line not yet answered: its directory
                 // check waits for that answer
  int unsigned beat;  // response beats sent
  longint unsigned req_cycle;  // request handshake
  longint unsigned start_cycle;  // earliest start in the L2
  longint unsigned ready_cycle;  // earliest first response
  longint unsigned end_cycle;  // last response beat

  function automatic logic [31:0] line();
    return {addr[31:5], 5'b0};
  endfunction

  // Byte address of beat k (INCR, or WRAP over len + 1 beats).
  function automatic logic [31:0] beat_addr(int unsigned k);
    int unsigned        bytes;
    logic        [31:0] a;
    logic        [31:0] span;
    bytes = 1 << size;
    a     = (addr & ~(bytes - 1)) + k * bytes;
    if (wrap) begin
      span = (len + 1) * bytes;
      a    = (addr & ~(span - 1)) | (((addr & (span - 1)) + k * bytes) & (span - 1));
    end
    return a;
  endfunction

  function automatic string name();
    return $sformatf("%s id %0d at %h", op.name(), id, addr);
  endfunction
endclass : ib_dcc_req
