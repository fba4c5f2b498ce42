// ib_idu: decode and issue unit (DE and IS stages, two slots).
// Function: DE decodes the two instructions at the head of the instruction queue (RVC
//   expansion, full decode, exceptions) and detects a direct JAL that the BTB missed: it then
//   registers a redirect to the jump target, marks the JAL as predicted taken and does not take
//   the younger instruction presented with it. IS (ib_issue) holds two uops, applies the pairing
//   rules and the scoreboard, reads the register file and computes the forwarding selects.
// Handshakes: fetch -> DE: fe_valid_i offered, de_take_o taken (thermometer, subset of
//   fe_valid_i). IS -> EX: is_valid_o offered, taken when ex_ready_i. de_redirect_valid_o is
//   registered and high for one cycle. flush_i drops DE and IS contents and the pending redirect.
// Latency: an instruction taken from fetch in cycle t issues in cycle t+1 at the earliest; the
//   decode redirect is asserted in the cycle after its JAL is taken.
module ib_idu
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_fetch_pkg::RdFeN;
  import ib_fetch_pkg::ib_rdst_fe_t;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // From fetch (instruction queue head)
    input  logic            [1:0]       fe_valid_i,           // valid instructions, slot 0 older
    input  ib_finstr_t      [1:0]       fe_instr_i,           // instructions
    output logic            [1:0]       de_take_o,            // taken by decode this cycle
    // Decode redirect to fetch
    output logic                        de_redirect_valid_o,  // registered direct-JAL redirect
    output ib_de_redirect_t             de_redirect_o,        // target, RAS push
    // Copies of the registered redirect valid, one per fetch-side destination
    // (ib_fetch_pkg::Rdst*), not masked by flush_i: fetch gives the older redirects priority
    output ib_rdst_fe_t                 de_redirect_dst_o,
    // Pipeline control
    input  logic                        flush_i,              // commit or execute redirect
    input  logic                        single_issue_i,       // issue one instruction per cycle
    // Issue to EX
    output logic            [1:0]       is_valid_o,           // offered pair
    output ib_issue_t       [1:0]       is_o,                 // uops and operands
    input  logic                        ex_ready_i,           // EX takes the offered pair
    // Destination tags for the scoreboard and forwarding
    input  ib_dst_t         [1:0]       ex_dst_i,
    input  ib_dst_t         [1:0]       me_dst_i,
    input  ib_dst_t         [1:0]       wb_dst_i,
    // Register-file write from WB
    input  logic            [1:0]       rf_we_i,
    input  logic            [1:0][ 4:0] rf_waddr_i,
    input  logic            [1:0][31:0] rf_wdata_i,
    // Performance events
    output logic                        perf_dual_issue_o,
    output logic                        perf_issue_stall_o,
    output logic                        perf_issue_empty_o,
    output logic                        perf_load_use_o,
    // Execute triggers fired on the DE slots (ib_dbg_trig): the instruction does not execute
    input  ib_trig_vec_t    [1:0]       trig_fire_i,
    input  logic            [1:0]       trig_halt_i,          // their action is a halt
    // RV32F: mstatus.FS is Off, fcsr.frm (decode); IS slots held by the FP scoreboard and
    // pairing rules (ib_core_fp, from the IS register and registered state)
    input  logic                        fs_off_i,
    input  logic            [2:0]       frm_i,
    input  logic            [1:0]       fp_hold_i
);

  // The IS stage holds two instructions: the two-wide pipeline of every shipped configuration.
  if (Cfg.IqEntries < 2) begin : g_cfg_err
    $error("ib_idu: the instruction queue must present two instructions (IqEntries >= 2)");
  end

  // ---------------------------------------------------------------------------------------------
  // Decoders
  // ---------------------------------------------------------------------------------------------
  ib_uop_t    [1:0] dec_uop;
  ib_finstr_t [1:0] dec_in;

  // An instruction that fired an execute trigger is decoded as one that cannot execute, as for a
  // fetch error (no function unit, operands or destination); the mark below gives it the
  // trigger's exception instead.
  always_comb begin
    dec_in = fe_instr_i;
    for (int unsigned s = 0; s < 2; s++) begin
      dec_in[s].fetch_err = fe_instr_i[s].fetch_err || (trig_fire_i[s] != '0);
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_dec
    ib_decoder #(
        .Cfg(Cfg)
    ) u_decoder (
        .fe_instr_i(dec_in[s]),
        .fs_off_i  (fs_off_i),
        .frm_i     (frm_i),
        .uop_o     (dec_uop[s])
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Direct-JAL detection from the raw bits (in parallel with the decoders)
  // ---------------------------------------------------------------------------------------------
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [2:0] F3CJal = 3'b001;
  localparam logic [2:0] F3CJ = 3'b101;
  localparam logic [4:0] RegRa = 5'd1;  // link registers of the return-address-stack hints
  localparam logic [4:0] RegT0 = 5'd5;

  logic [1:0]       jal_redir;  // JAL the BTB missed: redirect from decode
  logic [1:0]       jal_link;  // JAL writes x1 or x5: return-stack push
  logic [1:0][31:0] jal_target;
  logic [1:0][31:0] jal_ret;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic        is_jal;
      logic [31:0] offset;
      logic [15:0] c;
      logic [31:0] w;
      c           = fe_instr_i[s].insn[15:0];
      w           = fe_instr_i[s].insn;
      is_jal      = 1'b0;
      offset      = '0;
      jal_link[s] = 1'b0;
      if (fe_instr_i[s].is_rvc) begin
        // C.J and C.JAL: offset[11|4|9:8|10|6|7|3:1|5] = insn[12|11|10:9|8|7|6|5:3|2]
        is_jal      = (c[1:0] == QuadC1) && ((c[15:13] == F3CJ) || (c[15:13] == F3CJal));
        offset      = {{21{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
        jal_link[s] = (c[15:13] == F3CJal);
      end else begin
        is_jal      = (w[6:0] == OPC_JAL);
        offset      = {{12{w[31]}}, w[19:12], w[20], w[30:21], 1'b0};
        jal_link[s] = (w[11:7] == RegRa) || (w[11:7] == RegT0);
      end
      jal_redir[s]  = fe_valid_i[s] && is_jal && !fe_instr_i[s].fetch_err
                   && !fe_instr_i[s].bp.pred_taken;
      jal_target[s] = fe_instr_i[s].pc + offset;
      jal_ret[s] = fe_instr_i[s].pc + (fe_instr_i[s].is_rvc ? 32'd2 : 32'd4);
    end
  end

  // A redirecting JAL enters IS as a correctly predicted jump. An execute trigger marks the
  // uop with its exception (mtval = the PC) before it enters IS: an excepting slot 0 issues
  // alone, so a marked instruction never has a memory uop paired behind it.
  ib_uop_t [1:0] de_uop;
  always_comb begin
    de_uop = dec_uop;
    for (int unsigned s = 0; s < 2; s++) begin
      if (jal_redir[s]) begin
        de_uop[s].bp.pred_taken  = 1'b1;
        de_uop[s].bp.pred_target = jal_target[s];
      end
      de_uop[s] =
          ib_dbg_trig_pkg::ib_trig_mark(de_uop[s], trig_fire_i[s], trig_halt_i[s], dec_uop[s].pc);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Offer to IS: nothing while the decode redirect is asserted (fetch presents the wrong path
  // until it has applied it); the instruction after a redirecting JAL in slot 0 is not taken.
  // ---------------------------------------------------------------------------------------------
  logic       de_redirect_q;
  logic [1:0] de_valid;
  assign de_valid[0] = fe_valid_i[0] && !de_redirect_q;
  assign de_valid[1] = fe_valid_i[1] && !jal_redir[0] && !de_redirect_q;

  ib_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_i           (flush_i),
      .single_issue_i    (single_issue_i),
      .de_valid_i        (de_valid),
      .de_uop_i          (de_uop),
      .de_take_o         (de_take_o),
      .is_valid_o        (is_valid_o),
      .is_o              (is_o),
      .ex_ready_i        (ex_ready_i),
      .ex_dst_i          (ex_dst_i),
      .me_dst_i          (me_dst_i),
      .wb_dst_i          (wb_dst_i),
      .rf_we_i           (rf_we_i),
      .rf_waddr_i        (rf_waddr_i),
      .rf_wdata_i        (rf_wdata_i),
      .perf_dual_issue_o (perf_dual_issue_o),
      .perf_issue_stall_o(perf_issue_stall_o),
      .perf_issue_empty_o(perf_issue_empty_o),
      .perf_load_use_o   (perf_load_use_o),
      .fp_hold_i         (fp_hold_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Registered decode redirect (ib_issue takes nothing in a flush cycle, so none is set then)
  // ---------------------------------------------------------------------------------------------
  logic            redir_set;
  logic            redir_slot;  // slot of the redirecting JAL (slot 0 first)
  ib_de_redirect_t redir_d;
  ib_de_redirect_t redir_q;

  // The slot is chosen without the take (which comes late, behind the EX advance): the
  // register loads only when redir_set, and then slot 0 is taken (the take is a thermometer),
  // so the JAL of slot 0, when it redirects, is the one taken.
  assign redir_slot = !jal_redir[0];
  assign redir_set  = (de_take_o[0] && jal_redir[0]) || (de_take_o[1] && jal_redir[1]);

  always_comb begin
    redir_d.pc       = jal_target[redir_slot];
    redir_d.is_call  = jal_link[redir_slot];
    redir_d.ret_addr = jal_ret[redir_slot];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      de_redirect_q <= 1'b0;
    end else begin
      de_redirect_q <= redir_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (redir_set) begin
      redir_q <= redir_d;
    end
  end

  // One copy of the redirect flop per destination: each drives one unit only. The keep
  // attribute stops synthesis from merging the copies back into one flop.
  logic [RdFeN-1:0] redirect_dst_q;

  for (genvar d = 0; d < RdFeN; d++) begin : g_redirect_dst
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        redirect_dst_q[d] <= 1'b0;
      end else begin
        redirect_dst_q[d] <= redir_set;
      end
    end
  end

  assign de_redirect_dst_o   = redirect_dst_q;
  assign de_redirect_valid_o = de_redirect_q && !flush_i;
  assign de_redirect_o       = redir_q;

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_fe_valid_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fe_valid_i != 2'b10)
  else $error("ib_idu: fe_valid_i not a thermometer code");
  a_take_within_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (de_take_o & ~fe_valid_i) == 2'b00)
  else $error("ib_idu: de_take_o outside fe_valid_i");
  a_take_thermo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_take_o != 2'b10)
  else $error("ib_idu: de_take_o not a thermometer code");
  a_redirect_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_redirect_q |=> !de_redirect_q)
  else $error("ib_idu: decode redirect longer than one cycle");
  a_redirect_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_dst_q == {RdFeN{de_redirect_q}})
  else $error("ib_idu: a copy of the decode redirect valid differs from it");
  a_no_take_in_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_redirect_q |-> de_take_o == 2'b00)
  else $error("ib_idu: instruction taken while the decode redirect is asserted");
  a_jal_drops_younger :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      de_take_o[0] && jal_redir[0] |-> !de_take_o[1])
  else $error("ib_idu: instruction after a redirecting JAL taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_idu
