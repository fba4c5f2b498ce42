// The two-core cluster ib_cluster: the core complex's file list (packages, common cells, units,
// the complex and its shell), the shared L2 and the cluster's own modules. Paths are relative to
// the repository root (read with -f from there).
-f rtl/top.f
-f rtl/l2.f
rtl/cluster/ib_cluster_pkg.sv
rtl/cluster/ib_cluster_join.sv
rtl/cluster/ib_cluster_regs.sv
rtl/cluster/ib_cluster.sv
