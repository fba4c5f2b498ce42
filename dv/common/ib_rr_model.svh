// ib_rr_model: reference round-robin arbiter written from the cell's contract: the grant goes to
// the first requester at or after the pointer (wrapping), and a used grant moves the pointer to
// the requester after the granted one. The pointer starts at requester 0.
class ib_rr_model;

  int unsigned n;
  int unsigned ptr;

  function new(int unsigned num);
    n   = num;
    ptr = 0;
  endfunction

  function void reset();
    ptr = 0;
  endfunction

  // Expected one-hot grant for a request vector (bit i = requester i).
  function bit [63:0] grant(bit [63:0] req);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned i;
      i = (ptr + k) % n;
      if (req[i]) return 64'd1 << i;
    end
    return '0;
  endfunction

  function void advance(bit [63:0] req);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned i;
      i = (ptr + k) % n;
      if (req[i]) begin
        ptr = (i + 1) % n;
        return;
      end
    end
  endfunction

endclass : ib_rr_model
