// ib_cl_paths.svh: every hierarchical path from the cluster bench into ib_cluster, in one place.
// They are observation points only (the retirement ports of the cores, the interrupt request
// each pipeline sees, the debug-mode states, the snoop handshakes); no expected value is taken
// from inside the cluster.
`ifndef IB_CL_PATHS_SVH
`define IB_CL_PATHS_SVH

// The retirement port (ib_pkg::ib_retire_t [1:0]) of core c's pipeline.
`define IB_CL_RETIRE(c) u_dut.g_core[c].u_complex.u_cpu.u_core.retire_o

// The interrupt request (ib_pkg::ib_irq_t) at core c's pipeline.
`define IB_CL_CORE_IRQ(c) u_dut.g_core[c].u_complex.u_cpu.u_core.irq_i
// The debug-mode state of both cores, the snoop valid and ready of the L2 to each core.
`define IB_CL_HALTED u_dut.halted
`define IB_CL_SNP_VALID u_dut.snp_valid
`define IB_CL_SNP_READY u_dut.snp_ready

// The measurement monitor and the bus error checker (ib_cl_mon_if): core c's D-side coherent
// request and response (ib_cluster's l1_req_t and l1_rsp_t nets), the L2's snoop to the core
// and its answer, the D-side L1's miss pulse and read answer, the abstract-command answer.
`define IB_CL_DC_REQ_VALID(c) u_dut.dc_req_valid[c]
`define IB_CL_DC_REQ_READY(c) u_dut.dc_req_ready[c]
`define IB_CL_DC_REQ(c) u_dut.dc_req[c]
`define IB_CL_DC_RSP_VALID(c) u_dut.dc_rsp_valid[c]
`define IB_CL_DC_RSP(c) u_dut.dc_rsp[c]
`define IB_CL_SNP(c) u_dut.snp[c]
`define IB_CL_SRSP_VALID(c) u_dut.srsp_valid[c]
`define IB_CL_SRSP_READY(c) u_dut.srsp_ready[c]
`define IB_CL_SRSP(c) u_dut.srsp[c]
`define IB_CL_DC_MISS(c) u_dut.g_core[c].u_complex.u_cpu.u_dside.perf_miss_o
`define IB_CL_DC_RD_ANSWER(c) u_dut.g_core[c].u_complex.u_cpu.u_dside.rd_rsp_valid_o
// The abstract-command engine's answer (done) of core c (dbg_abs_rsp_o of ib_core_be).
`define IB_CL_ABS_DONE(c) u_dut.g_core[c].u_complex.u_cpu.u_core.u_be.dbg_abs_rsp_o.done

`endif
