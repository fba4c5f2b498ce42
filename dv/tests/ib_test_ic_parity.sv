// ib_test_ic_parity: program ic_parity (code in AXI memory): tag and data parity errors of the
// I-cache, flipped in its RAM models (ib_icache_bd_if, paths of the specification's I-cache
// chapter). At each phase marker k + 1 the line of par<k> is looked up in the tag RAMs (it was
// just called twice) and one bit of its entry is inverted: par0 tag bit 0, par1 the valid bit,
// par2 data bit 3 of its first word, par3 the parity bit of its second word. The program goes on
// calling the function and the scoreboard checks every instruction (no instruction sees bad
// data). The test checks, per flip, one error event of the I-cache (parity, corrected, the
// block's address, the way, the tag or data flag) after the flip and a new read of the line on
// the instruction master (invalidated and fetched again), and no other I-cache event.
class ib_test_ic_parity extends ib_test_ic_base;

  typedef struct {
    bit [31:0]       blk;
    bit [31:0]       line;
    int              way;
    bit              is_tag;
    longint unsigned t;
  } flip_t;

  flip_t flips[$];
  ib_pkg::ib_err_event_t events[$];
  longint unsigned ev_cycle[$];

  function new(ib_tb_vifs vifs);
    super.new("ic_parity", "ic_parity", vifs);
  endfunction

  function void on_cycle();
    if (vifs.probe.ic_err_valid === 1'b1) begin
      events.push_back(vifs.probe.ic_err);
      ev_cycle.push_back(cycle());
    end
  endfunction

  function void on_marker(bit [31:0] m);
    virtual ib_icache_bd_if bd = vifs.ic_bd;
    int unsigned sets = env.cfg.IcacheBytes / (env.cfg.IcacheWays * env.cfg.CacheLineBytes);
    bit [31:0] fn;
    flip_t f;
    int unsigned set;
    if (m < 1 || m > 4) return;
    fn       = sym($sformatf("par%0d", m - 1));
    f.blk    = fn & ~32'h7;
    f.line   = fn & ~32'(env.cfg.CacheLineBytes - 1);
    f.is_tag = m <= 2;
    f.t      = cycle();
    set      = (f.line / env.cfg.CacheLineBytes) % sets;
    f.way    = bd.find_way(set, f.line >> ($clog2(sets) + 5));
    if (f.way < 0) begin
      fail($sformatf("par%0d: line %h not in the cache when its bit was to be flipped", m - 1,
                     f.line));
      return;
    end
    case (m)
      1: bd.flip_tag(f.way, set, 0);
      2: bd.flip_tag(f.way, set, bd.TagW);
      3: bd.flip_data(f.way, set, 3);
      default: bd.flip_data(f.way, set, 256 + 1);
    endcase
    note($sformatf("par%0d: bit flipped in the %s entry of way %0d, set %0d", m - 1,
                   f.is_tag ? "tag" : "data", f.way, set));
    flips.push_back(f);
  endfunction

  function void final_checks();
    check(flips.size() == 4, $sformatf("%0d flips made, 4 expected", flips.size()));
    check(events.size() == flips.size(), $sformatf("%0d I-cache error events for %0d flips",
                                                   events.size(), flips.size()));
    foreach (flips[i]) begin
      bit seen = 1'b0;
      foreach (events[j]) begin
        ib_pkg::ib_err_event_t e = events[j];
        if (ev_cycle[j] >= flips[i].t && e.addr == flips[i].blk) begin
          seen = 1'b1;
          check(e.src == ib_pkg::ESRC_ICACHE && e.kind == ib_pkg::EKIND_PARITY &&
                e.cls == ib_pkg::ECLS_CORRECTED, $sformatf(
                "event for %h: source %s kind %s class %s", e.addr, e.src.name(), e.kind.name(),
                e.cls.name()));
          check(int'(e.syndrome[2:0]) == flips[i].way && e.syndrome[3] == flips[i].is_tag &&
                e.syndrome[4] == !flips[i].is_tag, $sformatf(
                "event for %h: syndrome %b, way %0d and %s error expected", e.addr, e.syndrome,
                flips[i].way, flips[i].is_tag ? "tag" : "data"));
        end
      end
      check(seen, $sformatf("no parity event for the block %h after its flip", flips[i].blk));
      check(env.ifetch_mon.reads_in(flips[i].line, env.cfg.CacheLineBytes, flips[i].t, cycle())
            != 0, $sformatf("line %h not fetched again after the parity error", flips[i].line));
    end
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    run_ic();
  endtask

endclass : ib_test_ic_parity
