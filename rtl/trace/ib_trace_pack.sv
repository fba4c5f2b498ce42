// ib_trace_pack: packetizer of the trace encoder.
// Function: takes the entries of the input FIFO and applies the encoding rules of the trace
//   chapter to their items in order (the entry's map, overflow, close, halt, resume, record 0,
//   close after record 0, record 1): BMAP of the input stage's map, SYNC, PRIV, TRAP, JUMP,
//   RET, HALT, RESUME, OVERFLOW and GAP packets, the branch bits of the entry's records (flushed
//   before the next packet of the entry), periodic sync. Items that need no packet are passed
//   in the same cycle; at most one packet is produced per cycle, and an entry is popped in the
//   cycle its last item is done. Every entry makes at least one packet.
// Latency: an entry whose last item makes the one packet of the cycle is popped in the cycle it
//   is at the FIFO head; each further packet costs one cycle.
// Handshakes: pop_valid_i/pop_ready_o (entries), pkt_valid_o/pkt_ready_i (packets). When a
//   packet is due and pkt_ready_i is low, nothing changes in that cycle.
module ib_trace_pack
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_trace_pkg::*;
#(
    parameter type entry_t = ib_trace_entry_t,
    parameter type pkt_t   = ib_trace_pkt_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,         // debug reset
    // Configuration
    input  logic   [15:0] sync_period_i,  // TRSYNC.PERIOD (0: no periodic sync)
    // Entries from the input FIFO
    input  logic          pop_valid_i,
    input  entry_t        pop_data_i,
    output logic          pop_ready_o,
    // Packets to the buffer writer
    output logic          pkt_valid_o,
    output pkt_t          pkt_o,
    input  logic          pkt_ready_i,
    // Status
    output logic          open_o,         // the stream is open (synchronized)
    output logic          busy_o,         // an entry is partly done
    output logic          ovf_o           // an OVERFLOW packet is written (one cycle)
);

  // Items of an entry, in order
  typedef enum logic [2:0] {
    IT_OVF    = 3'd0,
    IT_CLOSE  = 3'd1,
    IT_HALT   = 3'd2,
    IT_RESUME = 3'd3,
    IT_REC0   = 3'd4,
    IT_MID    = 3'd5,
    IT_REC1   = 3'd6,
    IT_DONE   = 3'd7
  } ib_item_e;

  // Encoder state
  logic                     open_q;
  logic     [TrMapBits-1:0] map_q;
  logic     [TrMapCntW-1:0] cnt_q;
  logic     [         31:1] last_q;
  ib_priv_e                 priv_q;
  logic     [         31:1] lastnext_q;
  logic     [         15:0] npkt_q;
  ib_item_e                 item_q;
  logic                     sub_q;  // record item: its SYNC or PRIV is done
  logic                     mid_q;  // the head entry is partly done (its map and LASTNEXT taken)

  logic                     open_d;
  logic     [TrMapBits-1:0] map_d;
  logic     [TrMapCntW-1:0] cnt_d;
  logic     [         31:1] last_d;
  ib_priv_e                 priv_d;
  logic     [         31:1] lastnext_d;
  logic     [         15:0] npkt_d;
  ib_item_e                 item_d;
  logic                     sub_d;
  logic                     emit;  // a packet is due this cycle
  logic     [         15:0] npkt_inc;  // npkt_q counted once (saturating)
  logic                     sync_now;  // periodic sync due before this cycle's packet counts
  logic                     sync_next;  // due after this cycle's packet counted (not a SYNC)
  pkt_t                     pkt;
  logic                     ovf_pkt;
  logic                     commit;

  // The function reads only the fields that decide whether a packet is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  // An item that needs no packet in the state st (after the packet of this cycle).
  function automatic logic item_silent(ib_item_e it, entry_t e, logic open, ib_priv_e priv,
                                       logic [TrMapCntW-1:0] cnt, logic syncreq);
    ib_trace_rec_t r;
    r = (it == IT_REC1) ? e.rec[1] : e.rec[0];
    unique case (it)
      IT_OVF:    return !e.ovf && (cnt == '0);
      IT_CLOSE:  return !(e.close && open);
      IT_HALT:   return !e.halt;
      IT_RESUME: return !e.resume;
      IT_MID:    return !(e.close_mid && open);
      IT_REC0, IT_REC1: begin
        return !r.valid || (open && !syncreq && (r.priv == priv)
                            && ((r.cls == TRC_OTHER)
                             || ((r.cls == TRC_BRANCH) && (cnt < TrMapCntW'(TrMapBits - 1)))));
      end
      default:   return 1'b1;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The periodic-sync condition of every item of the walk is one of three values, known before
  // the walk: npkt changes at most once per cycle (the one packet counted, or a SYNC that
  // restarts it), so the walk selects them instead of comparing its running count.
  assign npkt_inc  = (npkt_q == '1) ? npkt_q : npkt_q + 16'd1;
  assign sync_now  = (sync_period_i != '0) && (npkt_q >= sync_period_i);
  assign sync_next = (sync_period_i != '0) && (npkt_inc >= sync_period_i);

  // Walk the items from item_q on. The first item that needs a packet makes it (a BMAP flush
  // first when bits are pending and the packet is not a BMAP); the walk then goes on over the
  // items that need none and stops before the next one that does.
  always_comb begin
    logic          s;  // sub-step of the record item being walked
    logic          stop;
    logic          syncreq;
    logic          flush;  // this item's packet waits for a BMAP of the pending bits
    logic          done;  // the item is finished in this cycle
    logic          counted;  // the packet of this cycle is counted in npkt
    logic          synced;  // a SYNC of this cycle restarted npkt
    ib_trace_rec_t r;
    // An entry starts with the input stage's map of the records before it (the packetizer's own
    // map is empty between entries) and LASTNEXT.
    open_d     = open_q;
    map_d      = mid_q ? map_q : pop_data_i.map;
    cnt_d      = mid_q ? cnt_q : pop_data_i.map_cnt;
    last_d     = last_q;
    priv_d     = priv_q;
    lastnext_d = mid_q ? lastnext_q : pop_data_i.lastnext;
    npkt_d     = npkt_q;
    item_d     = IT_DONE;
    sub_d      = 1'b0;
    emit       = 1'b0;
    pkt        = '0;
    ovf_pkt    = 1'b0;
    stop       = 1'b0;
    counted    = 1'b0;
    synced     = 1'b0;
    for (int unsigned i = 0; i < 7; i++) begin
      s       = (i == int'(item_q)) ? sub_q : 1'b0;
      r       = (i == int'(IT_REC1)) ? pop_data_i.rec[1] : pop_data_i.rec[0];
      // npkt_d is npkt_q, npkt_inc after a counted packet, or zero after a SYNC (below the
      // nonzero period).
      syncreq = synced ? 1'b0 : (counted ? sync_next : sync_now);
      flush   = cnt_d != '0;
      done    = 1'b1;
      if (stop || (i < int'(item_q))) begin
        // before item_q: done in an earlier cycle; after a stop: left for the next cycle
      end else if (emit && !item_silent(
              ib_item_e'(i), pop_data_i, open_d, priv_d, cnt_d, syncreq
          )) begin
        stop   = 1'b1;
        item_d = ib_item_e'(i);
        sub_d  = 1'b0;
      end else begin
        unique case (ib_item_e'(i))
          IT_OVF: begin
            if (pop_data_i.ovf) begin
              emit = 1'b1;
              if (flush) begin
                pkt  = ib_trace_pkt_bmap(map_d, cnt_d);
                done = 1'b0;
              end else begin
                pkt     = ib_trace_pkt_addr(TRK_OVF, '0, lastnext_d);
                open_d  = 1'b0;
                ovf_pkt = 1'b1;
              end
            end else if (flush) begin
              // The entry's map is written before its items.
              emit  = 1'b1;
              pkt   = ib_trace_pkt_bmap(map_d, cnt_d);
              cnt_d = '0;
              map_d = '0;
            end
          end
          IT_CLOSE, IT_MID: begin
            if (((i == int'(IT_CLOSE)) ? pop_data_i.close : pop_data_i.close_mid) && open_d) begin
              emit = 1'b1;
              if (flush) begin
                pkt  = ib_trace_pkt_bmap(map_d, cnt_d);
                done = 1'b0;
              end else begin
                pkt = ib_trace_pkt_addr(
                  TRK_GAP,
                  27'((i == int'(IT_CLOSE)) ? pop_data_i.close_reason : pop_data_i.mid_reason),
                  lastnext_d
                );
                open_d = 1'b0;
              end
            end
          end
          IT_HALT: begin
            if (pop_data_i.halt) begin
              emit = 1'b1;
              if (flush) begin
                pkt  = ib_trace_pkt_bmap(map_d, cnt_d);
                done = 1'b0;
              end else begin
                pkt    = ib_trace_pkt_addr(TRK_HALT, 27'(pop_data_i.halt_cause), pop_data_i.dpc);
                open_d = 1'b0;
              end
            end
          end
          IT_RESUME: begin
            if (pop_data_i.resume) begin
              emit = 1'b1;
              if (flush) begin
                pkt  = ib_trace_pkt_bmap(map_d, cnt_d);
                done = 1'b0;
              end else begin
                pkt.len  = TrLenW'(1);
                pkt.w[0] = ib_trace_hdr(TRK_RESUME, '0);
              end
            end
          end
          default: begin  // IT_REC0, IT_REC1
            if (r.valid) begin
              // Step 1: SYNC or PRIV before the record
              if (!s && (!open_d || syncreq || (r.priv != priv_d))) begin
                emit = 1'b1;
                done = 1'b0;
                if (flush) begin
                  pkt = ib_trace_pkt_bmap(map_d, cnt_d);
                end else begin
                  if (!open_d || syncreq) begin
                    pkt    = ib_trace_pkt_sync(open_d, r.priv, r.pc);
                    npkt_d = '0;
                    synced = 1'b1;
                    open_d = 1'b1;
                    last_d = r.pc;
                  end else begin
                    pkt.len  = TrLenW'(1);
                    pkt.w[0] = ib_trace_hdr(TRK_PRIV, 27'(r.priv));
                  end
                  priv_d = r.priv;
                  s      = 1'b1;
                  // A record that needs no packet of its own is done in the same cycle.
                  if ((r.cls == TRC_OTHER)
                      || ((r.cls == TRC_BRANCH) && (cnt_d < TrMapCntW'(TrMapBits - 1)))) begin
                    if (r.cls == TRC_BRANCH) begin
                      map_d = map_d | (TrMapBits'(r.taken) << cnt_d);
                      cnt_d = cnt_d + TrMapCntW'(1);
                    end
                    done       = 1'b1;
                    lastnext_d = r.next_pc;
                  end
                end
              end else begin
                // Step 2: the record itself
                unique case (r.cls)
                  TRC_BRANCH: begin
                    map_d = map_d | (TrMapBits'(r.taken) << cnt_d);
                    cnt_d = cnt_d + TrMapCntW'(1);
                    if (cnt_d == TrMapCntW'(TrMapBits)) begin
                      emit  = 1'b1;
                      pkt   = ib_trace_pkt_bmap(map_d, cnt_d);
                      cnt_d = '0;
                      map_d = '0;
                    end
                  end
                  TRC_IJUMP, TRC_RET, TRC_TRAP: begin
                    emit = 1'b1;
                    if (flush) begin
                      pkt  = ib_trace_pkt_bmap(map_d, cnt_d);
                      done = 1'b0;
                      s    = 1'b1;
                    end else if (r.cls == TRC_TRAP) begin
                      pkt = ib_trace_pkt_trap(
                        pop_data_i.nmi,
                        pop_data_i.intr,
                        pop_data_i.cause,
                        pop_data_i.tval,
                        r.pc,
                        r.next_pc
                      );
                      last_d = r.next_pc;
                    end else begin
                      pkt = ib_trace_pkt_jump((r.cls == TRC_RET) ? TRK_RET : TRK_JUMP, r.next_pc,
                                              last_d);
                      last_d = r.next_pc;
                    end
                  end
                  default: ;
                endcase
                if (done) begin
                  priv_d     = r.priv;
                  lastnext_d = r.next_pc;
                end
              end
            end
          end
        endcase
        // A BMAP written for a flush clears the pending bits; every packet but SYNC counts.
        if (emit && !done && flush) begin
          cnt_d = '0;
          map_d = '0;
        end
        // The one packet of the cycle counts toward the periodic sync (SYNC restarts the count).
        if (emit && !counted) begin
          counted = 1'b1;
          if (pkt.w[0][TrKindLsb+:4] != TRK_SYNC) begin
            npkt_d = (npkt_d == '1) ? npkt_d : npkt_d + 16'd1;
          end
        end
        if (!done) begin
          stop   = 1'b1;
          item_d = ib_item_e'(i);
          sub_d  = s;
        end
      end
    end
  end

  assign pkt_valid_o = pop_valid_i && emit;
  assign pkt_o       = pkt;
  // The entry is done when the walk passed its last item, with or without a packet.
  assign pop_ready_o = pop_valid_i && (!emit || pkt_ready_i) && (item_d == IT_DONE);
  assign commit      = pop_valid_i && (!emit || pkt_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      map_q      <= '0;
      cnt_q      <= '0;
      last_q     <= '0;
      priv_q     <= PRIV_M;
      lastnext_q <= '0;
      npkt_q     <= '0;
      item_q     <= IT_OVF;
      sub_q      <= 1'b0;
      mid_q      <= 1'b0;
    end else if (commit) begin
      open_q     <= open_d;
      map_q      <= map_d;
      cnt_q      <= cnt_d;
      last_q     <= last_d;
      priv_q     <= priv_d;
      lastnext_q <= lastnext_d;
      npkt_q     <= npkt_d;
      item_q     <= (item_d == IT_DONE) ? IT_OVF : item_d;
      sub_q      <= (item_d == IT_DONE) ? 1'b0 : sub_d;
      mid_q      <= item_d != IT_DONE;
    end
  end

  assign open_o = open_q;
  assign busy_o = mid_q;
  assign ovf_o  = ovf_pkt && pkt_valid_o && pkt_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_map_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnt_q < TrMapCntW'(TrMapBits));
  a_pkt_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_o |-> (pkt_o.len >= TrLenW'(1)) && (pkt_o.len <= TrLenW'(TrMaxWords)));
  // A header word starts every packet; the other words are continuation words.
  a_pkt_hdr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_o |-> pkt_o.w[0][TrStartBit] && !pkt_o.w[1][TrStartBit]
                   && !pkt_o.w[2][TrStartBit] && !pkt_o.w[3][TrStartBit]);
  // Bits are pending only in an open stream.
  a_map_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cnt_q != '0) |-> open_q);
  // Every bit an entry brings or adds is written by the end of the entry: the input stage
  // passes a branch record only when a packet follows it in the entry.
  a_map_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_ready_o |-> (cnt_d == '0));
  a_map_between :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mid_q |-> (cnt_q == '0));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {pop_ready_o, pkt_valid_o, item_q, open_q, cnt_q}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_trace_pack
