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

`endif
