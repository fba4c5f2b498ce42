// ib_axi_mem_model: memory as the AXI master sees it, from the AXI4 specification's rules: a
// write's bytes are in place once its OKAY response has been received; a read may return old or
// new data for a byte while a write to it is outstanding (AW accepted, B not yet received), so
// such bytes are not checked. Only the bytes of the windows that no other requester writes are
// tracked; others are checked at the TCM ports by ib_tcm_ref.
class ib_axi_mem_model;

  bit          [ 7:0] val[bit                                         [31:0]];
  bit                 known[bit                                       [31:0]];
  int unsigned        pending[bit                                     [31:0]];
  int unsigned        epoch[bit                                       [31:0]];
  bit          [31:0] win_lo        [$];  // tracked windows [lo, hi)
  bit          [31:0] win_hi        [$];
  int unsigned        bytes_checked;

  function bit tracked(bit [31:0] a);
    foreach (win_lo[i]) if (a >= win_lo[i] && a < win_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  function void seed(bit [31:0] a, bit [7:0] v);
    if (!tracked(a)) return;
    val[a]   = v;
    known[a] = 1'b1;
  endfunction

  function void clear();
    known.delete();
    pending.delete();
  endfunction

  // Byte address of lane i of beat k.
  static function bit [31:0] lane_addr(ib_axi_burst t, int unsigned k, int unsigned i);
    return (t.beat_addr[k] / t.bus_bytes) * t.bus_bytes + i;
  endfunction

  // AW accepted: the burst's strobed bytes become uncertain.
  function void write_start(ib_axi_burst t);
    for (int unsigned k = 0; k <= t.len; k++) begin
      for (int unsigned i = t.lane_lo[k]; i <= t.lane_hi[k]; i++) begin
        bit [31:0] a;
        a = lane_addr(t, k, i);
        if (!tracked(a) || !t.strb[k][i]) continue;
        pending[a] = pending.exists(a) ? pending[a] + 1 : 1;
        epoch[a]   = epoch.exists(a) ? epoch[a] + 1 : 1;
      end
    end
  endfunction

  // B received: OKAY puts the data in place; SLVERR of a TCM burst leaves the bytes uncertain;
  // a burst that the decode rejected changes nothing.
  function void write_done(ib_axi_burst t, bit [1:0] resp);
    for (int unsigned k = 0; k <= t.len; k++) begin
      for (int unsigned i = t.lane_lo[k]; i <= t.lane_hi[k]; i++) begin
        bit [31:0] a;
        a = lane_addr(t, k, i);
        if (!tracked(a) || !t.strb[k][i]) continue;
        if (pending.exists(a) && pending[a] > 0) pending[a]--;
        if (t.decode_resp == ib_pkg::AXI_RESP_OKAY) begin
          if (resp == ib_pkg::AXI_RESP_OKAY) begin
            val[a]   = t.data[k][8*i+:8];
            known[a] = 1'b1;
          end else begin
            known[a] = 1'b0;
          end
        end
      end
    end
  endfunction

  function void read_start(ib_axi_burst t);
    t.epoch_at_start.delete();
    for (int unsigned k = 0; k <= t.len; k++) begin
      for (int unsigned i = t.lane_lo[k]; i <= t.lane_hi[k]; i++) begin
        bit [31:0] a;
        a = lane_addr(t, k, i);
        if (tracked(a)) t.epoch_at_start[a] = epoch.exists(a) ? epoch[a] : 0;
      end
    end
  endfunction

  // Returns an empty string when the beat's data agrees with every byte that is certain.
  function string check_beat(ib_axi_burst t, int unsigned k, bit [63:0] rdata);
    for (int unsigned i = t.lane_lo[k]; i <= t.lane_hi[k]; i++) begin
      bit [31:0] a;
      a = lane_addr(t, k, i);
      if (!tracked(a) || !known.exists(a) || !known[a]) continue;
      if (pending.exists(a) && pending[a] > 0) continue;
      if ((epoch.exists(a) ? epoch[a] : 0) != t.epoch_at_start[a]) continue;
      bytes_checked++;
      if (rdata[8*i+:8] !== val[a]) begin
        return $sformatf("byte %h read %h, last written %h", a, rdata[8*i+:8], val[a]);
      end
    end
    return "";
  endfunction

endclass : ib_axi_mem_model
