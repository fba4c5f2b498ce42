// test_main.cpp: runs every group of reference-model unit tests; the last line is
// "N passed, N failed" and the exit code is non-zero on any failure.
#include <cstdio>

#include "ib_ref_test.h"

namespace ibtest {
Suite g_suite;
}  // namespace ibtest

int main() {
  using namespace ibtest;
  test_rv32i();
  test_m();
  test_bitmanip();
  test_rvc();
  test_csr();
  test_traps();
  test_mem();
  test_check();
  test_dcache();
  test_pmp();
  test_smepmp();
  test_excl();
  test_debug();
  test_trace();
  test_fp();
  test_fexec();
  std::printf("%d passed, %d failed\n", g_suite.passed, g_suite.failed);
  return (g_suite.failed == 0 && g_suite.passed > 0) ? 0 : 1;
}
