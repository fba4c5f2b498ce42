// ib_dbg_trig: match logic of the four debug triggers inside ib_core.
// Function: two execute check points (the PCs of both DE slots) and one load/store check point
//   (the effective address of the memory uop in EX, base register + offset). Each check point
//   compares its address with every trigger (ib_dbg_trig_cmp), keeps the triggers whose kind
//   (EXEC; LOAD for a load, LR or AMO; STORE for a store, SC or AMO) and privilege enable fit,
//   combines chained triggers and gives the fired triggers and the action (halt when any fired
//   group ends in a trigger with ACTION 1). Nothing fires while the core is halted (abstract
//   commands never hit) or for a memory uop that already carries an exception (it makes no
//   access). No configuration fields (four triggers in every configuration).
// Latency: combinational. The caller registers the result with the instruction: the DE marks
//   enter the IS register, the EX marks the ME register, so the check that stops the
//   instruction later is a registered flag.
// Handshakes: none.
module ib_dbg_trig
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_dbg_trig_pkg::*;
(
    // Trigger configuration (register block) and core state
    input  ib_trig_cfg_t                        cfg_i,
    input  ib_priv_e                            priv_i,
    input  logic                                halted_i,
    // Execute check: PCs of the DE slots
    input  logic         [      1:0][     31:0] de_pc_i,
    output logic         [      1:0][TrigN-1:0] de_fire_o,
    output logic         [      1:0]            de_halt_o,
    // Load/store check: the memory uop in EX and its forwarded base register
    input  ib_mem_op_e                          ex_mem_op_i,
    input  logic                                ex_exc_i,     // it carries an exception already
    input  logic         [     31:0]            ex_rs1_i,
    input  logic         [     31:0]            ex_imm_i,
    output logic         [TrigN-1:0]            ex_fire_o,
    output logic                                ex_halt_o,
    output logic         [     31:0]            ex_addr_o     // effective address (mtval of a hit)
);

  // Enabled in the current privilege and not halted.
  logic [TrigN-1:0] en;

  for (genvar i = 0; i < TrigN; i++) begin : g_en
    assign en[i] = ((priv_i == PRIV_M) ? cfg_i[i].m : cfg_i[i].u) && !halted_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Execute check points
  // ---------------------------------------------------------------------------------------------
  for (genvar s = 0; s < 2; s++) begin : g_de
    logic [TrigN-1:0] addr_match;
    logic [TrigN-1:0] match;

    for (genvar i = 0; i < TrigN; i++) begin : g_cmp
      ib_dbg_trig_cmp u_cmp (
          .base_i  (de_pc_i[s]),
          .offset_i(32'd0),
          .sum_i   ({1'b0, de_pc_i[s]}),
          .taddr_i (cfg_i[i].addr),
          .match_i (cfg_i[i].match),
          .match_o (addr_match[i])
      );

      assign match[i] = addr_match[i] && cfg_i[i].exec && en[i];
    end

    assign de_fire_o[s] = ib_trig_fire(match, cfg_i);
    assign de_halt_o[s] = ib_trig_halt(de_fire_o[s], cfg_i);
  end

  // ---------------------------------------------------------------------------------------------
  // Load/store check point
  // ---------------------------------------------------------------------------------------------
  logic             is_load;
  logic             is_store;
  logic [TrigN-1:0] ex_addr_match;
  logic [     32:0] ex_sum;  // effective address and its carry
  logic [TrigN-1:0] ex_match;

  assign is_load  = !ex_exc_i && (ex_mem_op_i inside {MEM_LOAD, MEM_LR, MEM_AMO});
  assign is_store = !ex_exc_i && (ex_mem_op_i inside {MEM_STORE, MEM_SC, MEM_AMO});
  assign ex_sum   = {1'b0, ex_rs1_i} + {1'b0, ex_imm_i};

  for (genvar i = 0; i < TrigN; i++) begin : g_ex_cmp
    ib_dbg_trig_cmp u_cmp (
        .base_i  (ex_rs1_i),
        .offset_i(ex_imm_i),
        .sum_i   (ex_sum),
        .taddr_i (cfg_i[i].addr),
        .match_i (cfg_i[i].match),
        .match_o (ex_addr_match[i])
    );

    assign ex_match[i] = ex_addr_match[i] && en[i]
                      && ((cfg_i[i].load && is_load) || (cfg_i[i].store && is_store));
  end

  assign ex_fire_o = ib_trig_fire(ex_match, cfg_i);
  assign ex_halt_o = ib_trig_halt(ex_fire_o, cfg_i);
  assign ex_addr_o = ex_sum[31:0];

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({halted_i, cfg_i})) begin
      a_none_halted :
      assert (!halted_i || (de_fire_o == '0 && ex_fire_o == '0))
      else $error("ib_dbg_trig: a trigger fired while halted");
      a_halt_with_fire :
      assert (!(ex_halt_o || (|de_halt_o)) || (|{ex_fire_o, de_fire_o}))
      else $error("ib_dbg_trig: halt action without a fired trigger");
    end
  end
`endif

endmodule : ib_dbg_trig
