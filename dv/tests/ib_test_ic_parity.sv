// ib_test_ic_parity: program ic_parity (code in AXI memory): tag and data parity errors of the
// I-cache, flipped in its RAM models (ib_ic_bd_if, paths of the specification's I-cache
// chapter). At each phase marker k + 1 (k = 0 .. 3) the line of par<k> is looked up in the tag
// RAMs (it was just called twice) and one bit of its entry is inverted: par0 tag bit 0, par1
// the valid bit, par2 data bit 3 of its first word, par3 the parity bit of its second word; at
// marker 5 tag bit 0 of another way of par0's set (the specification checks the tags of every
// way), at marker 6 tag bit 0 of par0's way and of another way at once. The program goes on
// calling the function and the scoreboard checks every instruction (no instruction sees bad
// data); at the end it drains the log and counts the I-cache records (seven) with no overflow,
// every read compared with the fault-collector reference. The test checks, per flip, the first
// I-cache error event for that block and way after the flip (parity, corrected, the block's
// address, the flipped way, the tag or data flag), that the two events of marker 6 came in one
// cycle, a new read of the line on the instruction master when the flipped way held it, and no
// other I-cache event.
class ib_test_ic_parity extends ib_test_ic_base;

  typedef struct {
    bit [31:0]       blk;
    bit [31:0]       line;
    int              way;
    bit              is_tag;
    bit              other;   // a way other than the line's
    longint unsigned t;
  } flip_t;

  flip_t flips[$];

  function new(ib_tb_vifs vifs);
    super.new("ic_parity", "ic_parity", vifs);
  endfunction

  static function string entry_name(bit is_tag);
    if (is_tag) return "tag";
    return "data";
  endfunction

  function void on_marker(bit [31:0] m);
    virtual ib_ic_bd_if bd = vifs.ic_bd;
    int unsigned sets = env.cfg.IcacheBytes / (env.cfg.IcacheWays * env.cfg.CacheLineBytes);
    int unsigned k = (m >= 5) ? 0 : m - 1;
    bit [31:0] fn;
    flip_t f;
    int unsigned set;
    if (m < 1 || m > 6) return;
    fn       = sym($sformatf("par%0d", k));
    f.blk    = fn & ~32'h7;
    f.line   = fn & ~32'(env.cfg.CacheLineBytes - 1);
    f.is_tag = m <= 2 || m >= 5;
    f.other  = m == 5;
    f.t      = cycle();
    set      = (f.line / env.cfg.CacheLineBytes) % sets;
    f.way    = bd.find_way(set, f.line >> ($clog2(sets) + 5));
    if (f.way < 0) begin
      fail($sformatf("par%0d: line %h not in the cache when its bit was to be flipped", k, f.line));
      return;
    end
    if (f.other) f.way = (f.way + 1) % env.cfg.IcacheWays;
    if (m == 6) begin
      // Both ways in one lookup: the line's way and the next one.
      flip_t g = f;
      g.other = 1'b1;
      g.way   = (f.way + 1) % env.cfg.IcacheWays;
      bd.flip_tag(g.way, set, 0);
      flips.push_back(g);
    end
    case (m)
      2:       bd.flip_tag(f.way, set, bd.TagW);
      3:       bd.flip_data(f.way, set, 3);
      4:       bd.flip_data(f.way, set, 256 + 1);
      default: bd.flip_tag(f.way, set, 0);
    endcase
    note($sformatf(
         "par%0d: bit flipped in the %0s entry of way %0d, set %0d",
         k,
         entry_name(
             f.is_tag
         ),
         f.way,
         set
         ));
    flips.push_back(f);
  endfunction

  function void final_checks();
    ib_pkg::ib_err_event_t events  [$] = env.err_mon.ic_events;
    longint unsigned       ev_cycle[$] = env.err_mon.ic_cycles;
    longint unsigned       found_t [$];
    check(flips.size() == 7, $sformatf("%0d flips made, 7 expected", flips.size()));
    check(events.size() == flips.size(), $sformatf(
          "%0d I-cache error events for %0d flips", events.size(), flips.size()));
    foreach (flips[i]) begin
      int k = -1;
      foreach (events[j]) begin
        if (k < 0 && ev_cycle[j] >= flips[i].t && events[j].addr == flips[i].blk &&
            int'(events[j].syndrome[2:0]) == flips[i].way)
          k = j;
      end
      if (k < 0) begin
        fail($sformatf(
             "no parity event for the block %h, way %0d after its flip", flips[i].blk, flips[i].way
             ));
        continue;
      end
      found_t.push_back(ev_cycle[k]);
      check(
          events[k].src == ib_pkg::ESRC_ICACHE && events[k].kind == ib_pkg::EKIND_PARITY &&
            events[k].cls == ib_pkg::ECLS_CORRECTED,
          $sformatf("event for %h: %s", flips[i].blk, ib_err_event_monitor::sprint(events[k])));
      check(
          int'(events[k].syndrome[2:0]) == flips[i].way &&
            events[k].syndrome[3] == flips[i].is_tag && events[k].syndrome[4] == !flips[i].is_tag,
          $sformatf(
          "event for %h: syndrome %b, way %0d and a %0s error expected",
          flips[i].blk,
          events[k].syndrome,
          flips[i].way,
          entry_name(
              flips[i].is_tag
          )
          ));
      if (!flips[i].other) begin
        check(env.ifetch_mon.reads_in(flips[i].line, env.cfg.CacheLineBytes, flips[i].t, cycle()
              ) != 0, $sformatf("line %h not fetched again after the parity error", flips[i].line));
      end
    end
    // Marker 6: both ways' events in one cycle (one event port per way).
    if (found_t.size() == 7) begin
      check(found_t[5] == found_t[6], $sformatf(
            "marker 6: events of the two ways in cycles %0d and %0d, one cycle expected",
            found_t[5],
            found_t[6]
            ));
      note($sformatf("marker 6: both ways reported in cycle %0d", found_t[5]));
    end
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    run_ic();
  endtask

endclass : ib_test_ic_parity
