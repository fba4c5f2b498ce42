// ib_lsu_port: data-port requests of the load-store unit (ITCM, DTCM, D-cache, drain, device).
// Function: the EX read request on the port of the base region (TCM: whether or not EX advances;
//   a read granted while EX holds is kept by ib_lsu_ld and not repeated until the TCM reports a
//   write to its word or the port serves another access; D-cache: in the cycle EX advances), the
//   ME requests (read again, DTCM sequences), the port ownership that selects the address, the
//   grants of this cycle as the ME read path sees them, the store-buffer drain and device request
//   payloads. EX TCM reads pause while ME waits for the drain.
// Latency: requests combinational from the EX address, ME registers and the kept-read state
//   (registered, with the TCMs' registered stale flags); the grant inputs reach only registers:
//   the ITCM and D-cache grants the response and kept-read flags, the DTCM grant one flop.
// Handshakes: valid/gnt per port (TCM responses one cycle after a granted read); device
//   valid/ready is the sequencer's, the payload here is held from the ME register.
module ib_lsu_port
  import ib_pkg::*;
  import ib_lsu_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     tcm_req_t = ib_pkg::ib_tcm_req_t,
    parameter type     mem_rsp_t = ib_pkg::ib_mem_rsp_t,
    parameter type     dev_req_t = ib_pkg::ib_dev_req_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // EX: a load or LR without an earlier exception, its address, base region, usability
    input  logic                       ex_read_i,
    input  logic                       ex_lr_i,           // the EX read is an LR
    input  logic       [         31:0] ex_addr_i,
    input  logic       [         31:0] ex_req_addr_i,     // the same for the request addresses
    input  ib_region_e                 ex_base_region_i,
    // ex_read_i without the LR's ITCM term for each value of the base register's two low bits
    // (early), and those bits (late)
    input  logic       [          3:0] ex_rd_ok_i,
    input  logic       [          1:0] ex_base_lo_i,
    input  logic                       ex_base_itcm_i,    // base register in the ITCM (late)
    input  logic                       ex_base_dtcm_i,    // ... in the DTCM (late)
    input  logic                       ex_base_axim_i,    // ... in AXI memory (late)
    input  logic                       ex_rd_usable_i,
    input  logic                       ex_adv_i,
    input  logic                       flush_i,
    // ME register and state
    input  logic                       me_vld_i,          // the ME register holds a uop
    input  logic                       me_valid_i,        // ... that is still valid
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields the requests and the drain wait need are used here.
    input  ib_lsu_me_t                 me_i,              // the ME register
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       me_rd_need_i,      // ME reads again (ib_lsu_ld)
    input  logic                       ld_partial_i,      // the ME load partially overlaps
    input  logic                       dc_room_i,         // a D-cache read may be requested
    input  logic                       data_priv_user_i,  // data accesses in U-mode
    // Store buffer: status and drain head
    input  logic                       sb_full_i,
    input  logic                       sb_empty_i,
    input  logic                       sb_drain_valid_i,
    input  logic       [WordAddrW-1:0] sb_drain_addr_i,
    input  logic       [ IbTcmBeW-1:0] sb_drain_be_i,
    input  logic       [   IbTcmW-1:0] sb_drain_data_i,
    input  logic                       sb_leave_i,        // a drained entry leaves the buffer
    input  logic       [WordAddrW-1:0] sb_leave_addr_i,   // ... its word
    // DTCM sequence of ME (AMO, SC): request and port ownership
    input  logic                       seq_dtcm_valid_i,
    input  logic                       seq_dtcm_we_i,
    input  logic                       seq_dtcm_lock_i,
    input  logic       [ IbTcmBeW-1:0] seq_dtcm_be_i,
    input  logic       [   IbTcmW-1:0] seq_dtcm_wdata_i,
    input  logic                       seq_dtcm_own_i,
    // ITCM data port
    output logic                       itcm_valid_o,
    output tcm_req_t                   itcm_req_o,
    input  logic                       itcm_gnt_i,
    input  logic                       itcm_rsp_valid_i,
    input  logic                       itcm_stale_i,      // word of its last read written since
    // DTCM data port
    output logic                       dtcm_valid_o,
    output tcm_req_t                   dtcm_req_o,
    input  logic                       dtcm_gnt_i,
    input  logic                       dtcm_rsp_valid_i,
    input  logic                       dtcm_stale_i,      // word of its last read written since
    // D-cache data port
    output logic                       dc_valid_o,
    output tcm_req_t                   dc_req_o,
    input  logic                       dc_gnt_i,
    // Store-buffer drain port
    output logic                       drain_valid_o,
    output tcm_req_t                   drain_req_o,
    // Device request payload
    output dev_req_t                   dev_req_o,
    // Grants for the ME read path (ib_lsu_ld): a usable ITCM read granted in this cycle (data
    // in the next); the DTCM response of this cycle is the ME load's data (registered grant)
    output logic                       tcm_gnt_mine_o,
    output logic                       dtcm_want_o,
    output logic                       dc_gnt_o,          // any D-cache read
    output logic                       dc_gnt_mine_o,     // a usable D-cache read
    output logic                       dc_gnt_drop_o,     // an unusable D-cache read
    // ME waits for the store-buffer drain in this cycle (registered state)
    output logic                       me_drain_wait_o,
    // Kept EX read (ib_lsu_ld): the TCM response of this cycle is the held EX load's data
    // (registered), on the DTCM port (else ITCM); that answer found an ECC error (not kept);
    // the kept data is the ME load's data in this cycle (registered: the load left EX with it)
    output logic                       kept_cap_o,
    output logic                       kept_dtcm_o,
    input  logic                       kept_err_i,
    output logic                       kept_want_o,
    // The TCM read granted in the last cycle on the ITCM / DTCM data port was a held EX load's
    // (registered): dropped if it found an ECC error
    output logic                       itcm_rd_drop_o,
    output logic                       dtcm_rd_drop_o
);

  // The port logic has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------------------------
  // ME waits for the drain: a store with the buffer full, a load that partially overlaps an
  // entry, or a FENCE, FENCE.I, device access, AMO, SC or cache-block operation with the buffer
  // not empty (their sequences start only with the buffer empty). All registered state; ME
  // stalls in every case. A PMP denial, which completes at once, is not looked at: the uop traps
  // and the load in EX is flushed.
  // ---------------------------------------------------------------------------------------------
  logic me_drain_seq;
  logic me_drain_wait;

  assign me_drain_seq  = (me_i.kind == LSK_FENCE) || (me_i.kind == LSK_DEV)
                      || (me_i.kind == LSK_AMO) || (me_i.kind == LSK_SC) || (me_i.kind == LSK_DCOP);
  assign me_drain_wait = me_vld_i && (((me_i.kind == LSK_STORE) && sb_full_i)
                                      || ((me_i.kind == LSK_READ) && ld_partial_i)
                                      || (me_drain_seq && !sb_empty_i));
  assign me_drain_wait_o = me_drain_wait;

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  // ME owns a port while it reads again or runs a DTCM sequence (registered terms only: these
  // select the address multiplexers in front of the RAM address) and masks the EX request.
  logic me_own_itcm;
  logic me_own_dtcm;
  logic me_own_dc;
  logic me_rd_itcm;
  logic me_rd_dtcm;
  logic me_rd_dc;
  logic ex_go;
  logic ex_tcm_go;
  logic ex_itcm_req;
  logic ex_dtcm_req;
  logic ex_dc_req;
  logic kept_ok;  // the held EX load's kept read is current: no request (kept-read section)

  assign me_own_itcm = me_rd_need_i && (me_i.region == REGION_ITCM);
  assign me_own_dtcm = (me_rd_need_i && (me_i.region == REGION_DTCM)) || seq_dtcm_own_i
                    || (me_vld_i && (me_i.kind == LSK_AMO || me_i.kind == LSK_SC));
  assign me_own_dc = me_rd_need_i && (me_i.region == REGION_AXIMEM);

  assign me_rd_itcm = me_own_itcm && me_valid_i && !flush_i;
  assign me_rd_dtcm = me_rd_need_i && (me_i.region == REGION_DTCM) && me_valid_i && !flush_i;
  assign me_rd_dc = me_own_dc && me_valid_i && !flush_i && dc_room_i;

  // EX read on the port of the base region. A TCM read does not wait for ex_adv_i, which comes
  // late from the ME stall network and must not reach the TCM arbitration: a read granted while
  // EX holds is answered and kept, and the uop does not request again while the kept data is
  // current (a TCM read has no side effect). A D-cache read is requested only in the cycle the
  // uop moves to ME: the D-cache looks it up in the next cycle, while the uop is in ME, and a
  // miss starts a refill.
  assign ex_go = ex_read_i && !flush_i;
  assign ex_tcm_go = ex_go && !me_drain_wait && !kept_ok;
  assign ex_itcm_req = ex_tcm_go && (ex_base_region_i == REGION_ITCM) && !me_own_itcm;
  assign ex_dtcm_req = ex_tcm_go && (ex_base_region_i == REGION_DTCM) && !me_own_dtcm;
  assign ex_dc_req   = ex_go && ex_adv_i && (ex_base_region_i == REGION_AXIMEM) && !me_own_dc
                    && dc_room_i;

  // The request valids. The base register's window hit (ex_base_*_i: the forwarded base
  // register through a balanced compare, late) enables the EX read's term in the last gate
  // (ib_lsu_late_or, kept apart in synthesis), beside the valid without an EX read. The term is
  // a table of four early entries (registers, the uop and its offset; kept nets), one for each
  // value of the base register's two low bits (the misalignment), selected by those bits. For
  // the ITCM the entries exclude an LR (its ITCM base is an early exception); in the DTCM and AXI
  // memory windows ex_read_i is the selected ex_rd_ok_i. The D-cache valid takes the EX advance
  // (late from the stall network) the same way, behind the window hit.
  logic       itcm_me_valid;  // the ITCM valid without an EX read
  logic       dtcm_me_valid;  // the DTCM valid without an EX read
  (* keep *)logic [3:0] itcm_tbl;  // the ITCM valid's term per value of the two low bits
  (* keep *)logic [3:0] dtcm_tbl;  // ... the DTCM valid's
  (* keep *)logic [3:0] dc_tbl;  // ... the D-cache valid's (the window hit and advance apart)
  logic       ex_dc_term;  // the EX D-cache read without the EX advance

  assign itcm_me_valid = me_rd_itcm;
  assign dtcm_me_valid = me_rd_dtcm || seq_dtcm_valid_i;
  assign itcm_tbl = ex_rd_ok_i & {4{!flush_i && !ex_lr_i && !me_drain_wait && !kept_ok
                                     && !me_own_itcm}};
  assign dtcm_tbl = ex_rd_ok_i & {4{!flush_i && !me_drain_wait && !kept_ok && !me_own_dtcm}};
  assign dc_tbl = ex_rd_ok_i & {4{!flush_i && !me_own_dc && dc_room_i}};
  assign ex_dc_term = ex_base_axim_i && dc_tbl[ex_base_lo_i];

  ib_lsu_late_or u_itcm_valid_or (
      .sel_i (ex_base_itcm_i),
      .term_i(itcm_tbl[ex_base_lo_i]),
      .base_i(itcm_me_valid),
      .out_o (itcm_valid_o)
  );

  ib_lsu_late_or u_dtcm_valid_or (
      .sel_i (ex_base_dtcm_i),
      .term_i(dtcm_tbl[ex_base_lo_i]),
      .base_i(dtcm_me_valid),
      .out_o (dtcm_valid_o)
  );

  ib_lsu_late_or u_dc_valid_or (
      .sel_i (ex_adv_i),
      .term_i(ex_dc_term),
      .base_i(me_rd_dc),
      .out_o (dc_valid_o)
  );

  always_comb begin
    itcm_req_o      = '0;
    itcm_req_o.addr = me_own_itcm ? me_i.addr : ex_req_addr_i;
    itcm_req_o.user = data_priv_user_i;
  end

  always_comb begin
    dtcm_req_o       = '0;
    dtcm_req_o.addr  = me_own_dtcm ? me_i.addr : ex_req_addr_i;
    dtcm_req_o.we    = seq_dtcm_we_i;
    dtcm_req_o.be    = seq_dtcm_be_i;
    dtcm_req_o.wdata = seq_dtcm_wdata_i;
    dtcm_req_o.lock  = seq_dtcm_lock_i;
    dtcm_req_o.user  = data_priv_user_i;
  end

  always_comb begin
    dc_req_o      = '0;
    dc_req_o.addr = me_own_dc ? me_i.addr : ex_req_addr_i;
    dc_req_o.user = data_priv_user_i;
    // An LR: the D-cache makes its read exclusive when the address is not cacheable.
    dc_req_o.lock = me_own_dc ? (me_i.op == MEM_LR) : ex_lr_i;
  end

  always_comb begin
    drain_valid_o     = sb_drain_valid_i;
    drain_req_o       = '0;
    drain_req_o.addr  = {sb_drain_addr_i, WordLsb'(0)};
    drain_req_o.we    = 1'b1;
    drain_req_o.be    = sb_drain_be_i;
    drain_req_o.wdata = sb_drain_data_i;
  end

  // Device request payload from the ME register (held while ME stalls).
  always_comb begin
    dev_req_o       = '0;
    dev_req_o.addr  = me_i.addr;
    dev_req_o.we    = (me_i.op == MEM_STORE);
    dev_req_o.be    = me_i.lanes;
    dev_req_o.wdata = me_i.wdata;
    dev_req_o.user  = data_priv_user_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Grants. A TCM read is the ME load's data in the next cycle when it is usable: granted in EX
  // in the cycle EX advances, with the address in the base region and no exception; or granted
  // in ME. The DTCM grant comes last in the cycle (its bank arbitration takes the core's EX
  // request, behind the address add): it only sets one flop (dtcm_gnt_q), and every flag it
  // decides is held for both outcomes, computed from this cycle's requests, and selected by the
  // registered grant in the next cycle, the cycle in which the flag is used. The ITCM grant, at
  // an earlier point of its cycle, goes into the flags directly.
  // ---------------------------------------------------------------------------------------------
  logic dtcm_gnt_q;  // the DTCM granted the port's request of the last cycle
  logic ex_itcm_gnt;  // an EX ITCM read is granted in this cycle
  logic dtcm_mine_q;  // the DTCM request of the last cycle was a usable read

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dtcm_gnt_q  <= 1'b0;
      dtcm_mine_q <= 1'b0;
    end else begin
      dtcm_gnt_q  <= dtcm_gnt_i;
      dtcm_mine_q <= (ex_dtcm_req && ex_rd_usable_i && ex_adv_i) || me_rd_dtcm;
    end
  end

  assign ex_itcm_gnt = ex_itcm_req && itcm_gnt_i;
  assign tcm_gnt_mine_o = (ex_itcm_gnt && ex_rd_usable_i && ex_adv_i) || (me_rd_itcm && itcm_gnt_i);
  assign dtcm_want_o = dtcm_gnt_q && dtcm_mine_q;
  assign dc_gnt_o = (ex_dc_req || me_rd_dc) && dc_gnt_i;
  assign dc_gnt_mine_o = (ex_dc_req && dc_gnt_i && ex_rd_usable_i) || (me_rd_dc && dc_gnt_i);
  assign dc_gnt_drop_o = ex_dc_req && dc_gnt_i && !ex_rd_usable_i;

  // ---------------------------------------------------------------------------------------------
  // Kept EX reads: a TCM read granted in EX while EX holds is answered in the next cycle, and
  // ib_lsu_ld keeps that answer. It is the load's data when the load leaves EX, unless meanwhile
  // the TCM reports a write to the word (stale, registered in the TCM: a write granted in c is
  // seen in c+1, so the kept data is at most as old as the cycle the load leaves in) or the port
  // serves another access (an ME read or DTCM sequence, after which the TCM's stale flag
  // describes that access): then EX requests again. So an error-free word is read once per
  // hold, not once per cycle. A held read is reported to the TCM as dropped in the next cycle:
  // if it found an ECC error the TCM takes no action on it and the answer is not kept, so the
  // load reads again and the read it uses (granted in the cycle EX advances, or from ME)
  // reports and corrects the error once, however long the hold. A load that leaves EX, by
  // advancing or by a kill, drops the kept data.
  // ---------------------------------------------------------------------------------------------
  logic kept;  // a read of the EX load was granted while EX held; ib_lsu_ld keeps its answer
  logic kept_dtcm_q;  // ... on the DTCM port
  logic kept_cap;  // that read was granted in the last cycle: its answer is this cycle's
  logic kept_stale;  // the TCM of the kept read reports a write to its word
  logic kept_drain;  // a drained store-buffer entry of the kept word leaves the buffer now
  logic kept_end;  // the load leaves EX or is not there: nothing is kept
  logic kept_drop;  // the kept data is no longer current (without the DTCM grant)
  logic kept_itcm_other;  // the ITCM port of the kept read serves another access now
  logic kept_dtcm_other;  // the DTCM port of the kept read serves another access, if granted
  logic [WordAddrW-1:0] kept_word_q;  // word of the kept read (datapath, with the grant)
  // Per outcome of this cycle's DTCM grant (0: refused, 1: granted), selected by dtcm_gnt_q.
  logic [1:0] kept_q;
  logic kept_cap_q;  // the ITCM read of the held EX load was granted in the last cycle
  logic kept_cap_dtcm_q;  // the held EX load requested a DTCM read in the last cycle
  logic kept_use_q;  // the kept data is the ME load's data, unless the DTCM port served another
  logic kept_use_dtcm_q;  // ... access in the last cycle (the kept read's port was DTCM, requested)

  assign kept_stale      = kept_dtcm_q ? dtcm_stale_i : itcm_stale_i;
  assign kept            = dtcm_gnt_q ? kept_q[1] : kept_q[0];
  assign kept_cap        = kept_cap_q || (dtcm_gnt_q && kept_cap_dtcm_q);
  assign kept_ok         = kept && !kept_stale;
  assign kept_itcm_other = !kept_dtcm_q && (ex_itcm_req || itcm_me_valid) && itcm_gnt_i;
  assign kept_dtcm_other = kept_dtcm_q && (ex_dtcm_req || dtcm_me_valid);
  assign kept_drain      = sb_leave_i && (sb_leave_addr_i == kept_word_q);
  assign kept_end        = !ex_go || ex_adv_i;
  assign kept_drop       = kept_stale || kept_itcm_other || kept_err_i;

  // Kept flag next: cleared when the load leaves EX; set by a read granted to the held load (its
  // ITCM read, or with the grant its DTCM read); else held while current, the kept read's port
  // serving no other access (the DTCM port's other access: with the grant).
  logic [1:0] kept_d;
  logic       kept_cap_d;
  logic       kept_cap_dtcm_d;
  logic       kept_use_d;
  logic       kept_use_dtcm_d;

  always_comb begin
    kept_d[0] = !kept_end && (ex_itcm_gnt || (kept && !kept_drop));
    kept_d[1]       = !kept_end && (ex_itcm_gnt || ex_dtcm_req
                                    || (kept && !kept_drop && !kept_dtcm_other));
    kept_cap_d = ex_itcm_gnt && !ex_adv_i && ex_go;
    kept_cap_dtcm_d = ex_dtcm_req && !ex_adv_i && ex_go;
    kept_use_d      = kept_ok && !kept_err_i && !kept_itcm_other && !kept_drain && ex_go
                   && ex_adv_i && ex_rd_usable_i;
    kept_use_dtcm_d = kept_dtcm_other;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q          <= '0;
      kept_cap_q      <= 1'b0;
      kept_cap_dtcm_q <= 1'b0;
      kept_use_q      <= 1'b0;
      kept_use_dtcm_q <= 1'b0;
    end else begin
      kept_q          <= kept_d;
      kept_cap_q      <= kept_cap_d;
      kept_cap_dtcm_q <= kept_cap_dtcm_d;
      kept_use_q      <= kept_use_d;
      kept_use_dtcm_q <= kept_use_dtcm_d;
    end
  end

  // The word and port are taken in every cycle with a read in EX, not only with a granted one
  // (the grant comes late from the bank arbitration, the request after the region decode):
  // they matter only while kept, which a grant sets, and the held load's word and region do
  // not change.
  always_ff @(posedge clk_i) begin
    if (ex_go) begin
      kept_word_q <= ex_addr_i[31:WordLsb];
      kept_dtcm_q <= ex_base_region_i == REGION_DTCM;
    end
  end

  // The EX address serves the kept word only (the requests take ex_req_addr_i).
  logic unused_ex_addr_low;
  assign unused_ex_addr_low = ^ex_addr_i[WordLsb-1:0];

  assign kept_cap_o         = kept_cap;
  assign kept_dtcm_o        = kept_dtcm_q;
  // Not used when, in the cycle the load left EX, the port served another access (an AMO's
  // write) or a drained entry of the word left the store buffer (registered, the cycle after its
  // grant): that write may not be in the kept data, and the entry is no longer in the store
  // buffer when the load looks it up in ME; the load then reads again from ME. The port grants,
  // like kept_err_i (combinational from the TCM answer in the capture cycle), reach the kept
  // registers only, never the requests.
  assign kept_want_o        = kept_use_q && !(dtcm_gnt_q && kept_use_dtcm_q);
  assign itcm_rd_drop_o     = kept_cap && !kept_dtcm_q;
  assign dtcm_rd_drop_o     = kept_cap && kept_dtcm_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  logic itcm_rd_gnt_q;
  logic dtcm_rd_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_rd_gnt_q <= 1'b0;
      dtcm_rd_gnt_q <= 1'b0;
    end else begin
      itcm_rd_gnt_q <= itcm_valid_o && itcm_gnt_i && !itcm_req_o.we;
      dtcm_rd_gnt_q <= dtcm_valid_o && dtcm_gnt_i && !dtcm_req_o.we;
    end
  end

  // One requester per port and cycle.
  a_itcm_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ex_itcm_req && me_rd_itcm));
  a_dtcm_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {ex_dtcm_req, me_rd_dtcm, seq_dtcm_valid_i}
  ));
  // The valids equal their requests (the late gates' inputs are formed apart).
  a_valids :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (itcm_valid_o == (ex_itcm_req || me_rd_itcm))
    && (dtcm_valid_o == (ex_dtcm_req || dtcm_me_valid))
    && (dc_valid_o == (ex_dc_req || me_rd_dc)));
  a_dc_one_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ex_dc_req && me_rd_dc));
  // TCM responses come exactly one cycle after a granted read.
  a_itcm_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_rsp_valid_i == itcm_rd_gnt_q);
  a_dtcm_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtcm_rsp_valid_i == dtcm_rd_gnt_q);
  // A TCM read granted in EX while EX holds is not the ME load's data in the next cycle.
  logic ex_tcm_gnt;
  logic tcm_want_q_sva;  // the ITCM response flag (ib_lsu_ld's register)

  assign ex_tcm_gnt = ex_itcm_gnt || (ex_dtcm_req && dtcm_gnt_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tcm_want_q_sva <= 1'b0;
    else tcm_want_q_sva <= tcm_gnt_mine_o;
  end

  a_ex_tcm_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_tcm_gnt && !ex_adv_i && !(me_rd_itcm && itcm_gnt_i) && !(me_rd_dtcm && dtcm_gnt_i)
    |=> !(tcm_want_q_sva || dtcm_want_o));
  // A kept read belongs to the uop held in EX: its word does not change; no EX request while
  // the kept data is current; a kept read and a granted read are not both the ME load's data.
  a_kept_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kept && ex_read_i |-> ex_addr_i[31:WordLsb] == kept_word_q)
  else
    $error(
        "ib_lsu_port: EX load's word %h differs from its kept read's %h",
        ex_addr_i[31:WordLsb],
        kept_word_q
    );
  a_kept_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_ok |-> !ex_itcm_req && !ex_dtcm_req);
  a_kept_use_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(kept_want_o && (tcm_want_q_sva || dtcm_want_o)));
  // No EX TCM read while ME waits for the drain.
  a_ex_paused_no_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    me_drain_wait |-> !ex_itcm_req && !ex_dtcm_req);
  // While a DTCM sequence runs, only the sequencer uses the DTCM port.
  a_dtcm_seq_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dtcm_own_i |-> !ex_dtcm_req && !me_rd_dtcm);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_lsu_port
