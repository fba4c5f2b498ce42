// ib_l2_ref: the bench's reference: the newest value of every line (written by the agents'
// stores), the cycles at which the memory slave answered a line read with an error, the error
// count and the run's counters.
class ib_l2_ref;
  ib_l2_line lines[int unsigned];
  longint unsigned err_cyc[int unsigned];  // line -> last cycle of an R error on its read
  int unsigned errors;
  int unsigned max_errors = 20;
  longint unsigned cycle;
  // Counters of the run
  int unsigned n_stores;
  int unsigned n_snoops;
  int unsigned n_snoop_data;
  int unsigned n_ro_checked;
  int unsigned n_fill_checked;
  int unsigned n_err_rsp;

  function ib_l2_line get(int unsigned ln);
    if (!lines.exists(ln)) lines[ln] = new(ln);
    return lines[ln];
  endfunction

  function void store(int unsigned ln, logic [L2LineW-1:0] d);
    ib_l2_line l = get(ln);
    l.hist.push_back(d);
    n_stores++;
  endfunction

  function void err(string msg);
    errors++;
    $display("ERROR l2 [cycle %0d]: %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("FAIL l2: %0d errors, stopped", errors);
      $finish;
    end
  endfunction

  // A line read may end with an error only if the slave answered one of its reads with an error
  // since the request was issued.
  function bit err_allowed(int unsigned ln, longint unsigned since);
    return err_cyc.exists(ln) && err_cyc[ln] >= since;
  endfunction
endclass
