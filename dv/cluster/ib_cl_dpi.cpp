// ib_cl_dpi.cpp: DPI-C function of the cluster benches (tb_cluster, tb_cl_ls): turns the
// simulation's assertions on and returns 1 when they are on. tb_cluster runs with
// +verilator+noassert and calls it at the first clock edge in reset, so that no assertion judges
// the random state before the first reset edge.
#include "verilated.h"

extern "C" int ib_cl_assert_on() {
  Verilated::threadContextp()->assertOn(true);
  return Verilated::threadContextp()->assertOn() ? 1 : 0;
}
