// ib_cl_paths.svh: every hierarchical path from the cluster bench into ib_cluster, in one place.
// They are observation points only (the retirement ports of the cores); no expected value is
// taken from inside the cluster.
`ifndef IB_CL_PATHS_SVH
`define IB_CL_PATHS_SVH

// The retirement port (ib_pkg::ib_retire_t [1:0]) of core c's pipeline.
`define IB_CL_RETIRE(c) u_dut.g_core[c].u_complex.u_cpu.u_core.retire_o

`endif
