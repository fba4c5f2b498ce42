# cluster.mk: bench of the two-core cluster ib_cluster (dv/cluster, tb_cluster) under Verilator.
# Included by the top-level Makefile after dv/tb.mk (it uses TB_BUILD, TB_SW_DIR, the program
# rules of dv/sw.mk and the model's DPI sources).
#   make test-cluster              every cluster test, both configurations; prints PASS, FAIL or
#                                  KNOWN-FAIL per test and "N passed, M failed, K known failing"
#                                  (part of make test)
#   make test-cluster-ftl          one configuration (also test-cluster-channel)
#   make tb-cluster-ftl            build the simulator only (also tb-cluster-channel)
#   make test-cluster-ftl-<prog>   one test (programs of CL_TESTS), e.g. test-cluster-ftl-cl_mp
#                                  (CL_ARGS_<prog>, CL_ARGS_<cfg>_<prog>: the test's own run
#                                  arguments; CL_IMG_<cfg>_<prog>: its images, if not <prog>)
#   make test-cluster-ls           the bench's validation system (tb_cl_ls, below), both
#                                  configurations (also -ftl, -channel, -<cfg>-<prog>); not part
#                                  of make test
#   make test-cluster-coh          the coherence checker's self-test (part of make test)
# Each test runs one program of dv/tests/cases (cl_*, linked by ib_link_cluster.ld: code and
# shared data in AXI memory, tohost and bss in each core's DTCM) on both cores, with a fixed
# seed, +verilator+rand+reset+2 and a cycle limit; it passes when the run exits 0 and prints
# "PASS cl". The simulator is built without coverage instrumentation (two complexes and the L2).

CL_TESTS := cl_amo_cnt cl_lrsc_cnt cl_mp cl_sb cl_fshare cl_evict cl_l2flush
CL_CONFIGS := ftl channel

# Ordering of a store merged into a load miss's refill (run from the ITCMs, on memory whose
# first beat comes 2 to 24 cycles after the address, without gaps or stalls): store buffering
# with FENCE RW,RW, message passing with the flag written by amoswap.w.rl.
CL_TESTS += cl_sb_miss cl_mp_miss
CL_ARGS_cl_sb_miss := +CL_LAT_MIN=2 +CL_R_GAP_PCT=0 +CL_STALL_PCT=0
CL_ARGS_cl_mp_miss := $(CL_ARGS_cl_sb_miss)

# Forward progress of AMOs and LR/SC loops whose lines the other core's snoops take (the same
# word, false sharing, neighbouring lines; run from the ITCMs): each AMO and each LR/SC
# increment within its bound (the program's header).
CL_TESTS += cl_amo_prog

TB_SW_LAYOUT_cl := -T $(TB_CASES)/ib_link_cluster.ld -Wl,--defsym=CODE_ORG=0x80000000 \
                   -Wl,--defsym=SHARED_ORG=0x80100000 -Wl,--defsym=DTCM_ORG=0x10000000 \
                   -Wl,--defsym=DTCM_LEN=0x2000
$(foreach p,$(CL_TESTS),$(eval $(call tb_sw_rules,cl,$(p))))
$(foreach p,$(CL_TESTS),$(eval $(TB_SW_DIR)/cl/$(p).elf: $(TB_CASES)/ib_link_cluster.ld))

CL_COMMON_SRCS := dv/tb/ib_axi_if.sv dv/tb/ib_axi_sva.sv dv/agents/axi/ib_axi_pkg.sv \
                  dv/agents/axi_mem/ib_axi_mem_pkg.sv dv/cluster/ib_cl_if.sv dv/cluster/ib_cl_pkg.sv
CL_DEPS := $(CL_COMMON_SRCS) $(wildcard dv/cluster/*.svh dv/agents/axi/*.sv dv/agents/axi_mem/*.sv) \
           dv/env/ib_mem_image.sv dv/cluster/cluster.mk
CL_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
             --build-jobs $(TB_JOBS) -O2 -MAKEFLAGS OPT_FAST=$(TB_COPT) -MAKEFLAGS OPT_SLOW=-O0 \
             -CFLAGS "-std=c++17 -I$(abspath $(MODEL_INC))" \
             +incdir+dv/tb +incdir+dv/agents/axi +incdir+dv/agents/axi_mem +incdir+dv/env \
             +incdir+dv/cluster

# Extended tests of the cluster bench (tb_cluster's test ib_cl_xtest: the cluster page model,
# timer and MSIP, counters, memory attributes, external pin interrupts, halt groups over the
# debug APB port; the verification chapter, cluster bench). Each is a program of dv/tests/cases;
# tb_cl_ls does not run them (the pair has no cluster page).
CL_XTESTS := cl_tmsip cl_l2ctl cl_nc cl_pinirq cl_haltgrp
CL_TESTS += $(CL_XTESTS)
CL_EXTRA_cluster := dv/tb/ib_apb_if.sv dv/agents/apb/ib_apb_pkg.sv dv/cluster/ib_cl_mon_if.sv \
                    dv/cluster/ib_cl_x_pkg.sv
CL_VFLAGS += +incdir+dv/agents/apb
$(foreach p,$(CL_XTESTS),$(eval $(call tb_sw_rules,cl,$(p))))
$(foreach p,$(CL_XTESTS),$(eval $(TB_SW_DIR)/cl/$(p).elf: $(TB_CASES)/ib_link_cluster.ld))

# Abstract memory writes through core 0's debug commands (ib_cl_dbg_abs, program cl_dbgabs): to
# a line Modified in core 1, to a missing line with slow memory, with the D-cache disabled; BUSY
# reads 0 only after the write is performed, and core 1's abstract read returns the value.
CL_XTESTS += cl_dbgabs
CL_TESTS += cl_dbgabs
$(eval $(call tb_sw_rules,cl,cl_dbgabs))
$(eval $(TB_SW_DIR)/cl/cl_dbgabs.elf: $(TB_CASES)/ib_link_cluster.ld)

# Abstract commands of core 0 behind a load miss its halt flushed (ib_cl_dbg_absmod, program
# cl_dbgabs_mod): core 1 keeps a line Modified, core 0 loads it and fresh lines of slow memory
# and is halted 128 times right behind a miss; after each halt, with the delay swept, a GPR
# read, a CSR read, an abstract word write and read, each within its bound, with its value, the
# write performed before BUSY reads 0; core 1's abstract read of every written word.
CL_XTESTS += cl_dbgabs_mod
CL_TESTS += cl_dbgabs_mod
$(eval $(call tb_sw_rules,cl,cl_dbgabs_mod))
$(eval $(TB_SW_DIR)/cl/cl_dbgabs_mod.elf: $(TB_CASES)/ib_link_cluster.ld)

# Measured targets and bus errors (tb_cluster's ib_cl_xtest with the measurement monitor
# ib_cl_perf_mon and the bus error checker ib_cl_err_chk, on the D-side coherent channels of
# ib_cl_mon_if; the verification chapter, cluster bench): an L1 miss that hits in the L2
# (cl_l2lat, bound 14 cycles), a store to a line Modified in the other core (cl_upg, bound 40),
# streaming of L2 hits to both cores (cl_stream, a line per 4 cycles each), SLVERR and DECERR
# answered to the L2's line reads (cl_buserr: precise load access faults, both collectors' logs),
# SLVERR answered to an L2 write-back (cl_wrerr: fatal, the cluster collector's NMI to core 0),
# the L2's data error injection, single and double (cl_l2inj: corrected, precise fault, log),
# a single-bit tag error injected (cl_l2tag: corrected, the row rewritten, the log).
CL_TTESTS := cl_l2lat cl_upg cl_stream cl_buserr cl_wrerr cl_l2inj cl_l2tag
CL_XTESTS += $(CL_TTESTS)
CL_TESTS += $(CL_TTESTS)
$(foreach p,$(CL_TTESTS),$(eval $(call tb_sw_rules,cl,$(p))))
$(foreach p,$(CL_TTESTS),$(eval $(TB_SW_DIR)/cl/$(p).elf: $(TB_CASES)/ib_link_cluster.ld))

# Two-core IPC of the FTL kernel (cl_ipc, tb_cluster's ib_cl_ipc_test, +CL_TEST=ipc): the program
# of the single-core test dc_ftl_ipc (dc_ftl_kernel.c, channel with IB_TB_SMALL_TCM as there)
# linked once per core by ib_link_cluster_priv.ld: cl_boot_itcm.S at CL_IPC_ORG_<c> in AXI
# memory copies the code to the core's ITCM, the data, the stack, tohost and tb_result are the
# core's own in AXI memory (CL_IPC_DATA_<c>, 64 KiB, the single-core layout's size).
# Images $(TB_SW_DIR)/cl-ipc-<cfg>/c0 and c1 (.vmem, .sym, .dis). The bench runs core 0 alone
# first (the single-core figure), then both cores after a reset.
# Reset under traffic (cl_rst_traffic, ib_cl_rst_test, +CL_TEST=rst): the cluster reset asserted
# at a random cycle of a first run of the program's coherent traffic, then a second run to its
# end under every check.
CL_RTESTS := cl_ipc cl_rst_traffic
CL_XTESTS += $(CL_RTESTS)
CL_TESTS += $(CL_RTESTS)
CL_ARGS_cl_rst_traffic := +CL_TEST=rst
$(eval $(call tb_sw_rules,cl,cl_rst_traffic))
$(TB_SW_DIR)/cl/cl_rst_traffic.elf: $(TB_CASES)/ib_link_cluster.ld

CL_IPC_ORG_0 := 0x80200000
CL_IPC_ORG_1 := 0x80240000
CL_IPC_DATA_0 := 0x80208000
CL_IPC_DATA_1 := 0x80248000
CL_IPC_LAYOUT_ftl := -Wl,--defsym=ITCM_ORG=0x0 -Wl,--defsym=ITCM_LEN=0x20000
CL_IPC_LAYOUT_channel := -Wl,--defsym=ITCM_ORG=0x0 -Wl,--defsym=ITCM_LEN=0x2000 -DIB_TB_SMALL_TCM
CL_IPC_SRCS := $(TB_CASES)/cl_boot_itcm.S $(TB_CASES)/crt0.S $(TB_CASES)/dc_ftl_kernel.c
CL_IPC_DEPS := $(CL_IPC_SRCS) $(TB_CASES)/ftl_kernel.c $(TB_CASES)/ib_tb_io.h \
               $(TB_CASES)/ib_link_cluster_priv.ld

# $(1) config, $(2) core
define cl_ipc_img_rules
$(TB_SW_DIR)/cl-ipc-$(1)/c$(2).elf: $(CL_IPC_DEPS)
	@mkdir -p $$(@D)
	$(RV_CC) $(RV_CFLAGS) $(RV_LDFLAGS) -T $(TB_CASES)/ib_link_cluster_priv.ld \
	  $(CL_IPC_LAYOUT_$(1)) -Wl,--defsym=BOOT_ORG=$(CL_IPC_ORG_$(2)) \
	  -Wl,--defsym=DATA_ORG=$(CL_IPC_DATA_$(2)) -Wl,--defsym=DATA_LEN=0x10000 \
	  $(CL_IPC_SRCS) -o $$@
$(TB_SW_DIR)/cl-ipc-$(1)/c$(2).vmem: $(TB_SW_DIR)/cl-ipc-$(1)/c$(2).elf
	$(RV_PREFIX)objcopy -O verilog $$< $$@
	$(RV_PREFIX)nm $$< > $$(@:.vmem=.sym)
	$(RV_PREFIX)objdump -d $$< > $$(@:.vmem=.dis)
endef
$(foreach c,$(CL_CONFIGS),$(foreach n,0 1,$(eval $(call cl_ipc_img_rules,$(c),$(n)))))
$(foreach c,$(CL_CONFIGS),$(eval CL_IMG_$(c)_cl_ipc := $(TB_SW_DIR)/cl-ipc-$(c)/c0.vmem \
  $(TB_SW_DIR)/cl-ipc-$(c)/c1.vmem))
$(foreach c,$(CL_CONFIGS),$(eval CL_ARGS_$(c)_cl_ipc := +CL_TEST=ipc \
  +CL_IMG_DIR=$(abspath $(TB_SW_DIR))/cl-ipc-$(c)))

# Benches: cluster (tb_cluster on ib_cluster, programs of the cl image set) and cluster-ls, the
# bench's validation system (tb_cl_ls: ib_top_ls in split mode, D-caches off, one shared memory;
# programs of the cl-uc image set, cl_l2flush left out as the pair has no cluster page).
CL_TOP_cluster := tb_cluster
CL_F_cluster := rtl/cluster.f
CL_SW_cluster := cl
# The cluster bench turns assertions on at its first clock edge (tb_cluster, ib_cl_dpi.cpp).
CL_RUN_cluster := +verilator+noassert
CL_CPP_cluster := dv/cluster/ib_cl_dpi.cpp
CL_CPP_cluster-ls := dv/cluster/ib_cl_dpi.cpp
CL_TESTS_cluster := $(CL_TESTS)
CL_TOP_cluster-ls := tb_cl_ls
CL_F_cluster-ls := rtl/top.f
CL_SW_cluster-ls := cl-uc
CL_TESTS_cluster-ls := $(filter-out cl_l2flush $(CL_XTESTS),$(CL_TESTS))
CL_BENCHES := cluster cluster-ls

TB_SW_LAYOUT_cl-uc := $(TB_SW_LAYOUT_cl) -DCL_UNCACHED
$(foreach p,$(CL_TESTS),$(eval $(call tb_sw_rules,cl-uc,$(p))))
$(foreach p,$(CL_TESTS),$(eval $(TB_SW_DIR)/cl-uc/$(p).elf: $(TB_CASES)/ib_link_cluster.ld))

# $(1) bench, $(2) config
define cl_cfg_rules
CL_SIM_$(1)_$(2) := $(TB_BUILD)/$(1)-$(2)/obj/V$(CL_TOP_$(1))

$$(CL_SIM_$(1)_$(2)): $(CL_DEPS) $(CL_EXTRA_$(1)) dv/cluster/$(CL_TOP_$(1)).sv $(CL_CPP_$(1)) $(MODEL_DPI_SRCS) $(MODEL_DPI_PKG) $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
	@mkdir -p $(TB_BUILD)/$(1)-$(2)
	$(VERILATOR) $(CL_VFLAGS) --top-module $(CL_TOP_$(1)) $(call tb_cfg_define,$(2)) \
	  -Mdir $(TB_BUILD)/$(1)-$(2)/obj -f $(CL_F_$(1)) $(MODEL_DPI_PKG) $(CL_COMMON_SRCS) \
	  $(CL_EXTRA_$(1)) dv/cluster/$(CL_TOP_$(1)).sv $(abspath $(MODEL_DPI_SRCS) $(CL_CPP_$(1))) \
	  > $(TB_BUILD)/$(1)-$(2)/build.log 2>&1 || { tail -40 $(TB_BUILD)/$(1)-$(2)/build.log; exit 1; }

.PHONY: tb-$(1)-$(2) test-$(1)-$(2)
tb-$(1)-$(2): $$(CL_SIM_$(1)_$(2))
test-$(1)-$(2): $(foreach t,$(CL_TESTS_$(1)),test-$(1)-$(2)-$(t))
endef

# $(1) bench, $(2) config, $(3) program
define cl_test_rules
.PHONY: test-$(1)-$(2)-$(3)
test-$(1)-$(2)-$(3): $$(CL_SIM_$(1)_$(2)) \
  $(or $(CL_IMG_$(2)_$(3)),$(TB_SW_DIR)/$(CL_SW_$(1))/$(3).vmem)
	@mkdir -p $(TB_BUILD)/$(1)-$(2)/logs
	@rm -f $(TB_BUILD)/$(1)-$(2)/logs/$(3).result
	@cd $(TB_BUILD)/$(1)-$(2) && seed=$$$$(echo $(3) | cksum | cut -c1-6) && \
	  timeout 1800 ./obj/V$(CL_TOP_$(1)) +PROG=$(3) +SW_DIR=$(abspath $(TB_SW_DIR))/$(CL_SW_$(1)) \
	  +verilator+seed+$$$$seed +verilator+rand+reset+2 $(CL_RUN_$(1)) $(CL_ARGS_$(3)) \
	  $(CL_ARGS_$(2)_$(3)) \
	  > logs/$(3).log 2>&1; rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q '^PASS cl ' logs/$(3).log; then \
	    echo "PASS $(1)-$(2) $(3)" | tee logs/$(3).result; \
	  else \
	    reason=$$$$(grep -m1 -E '^FAIL |%Error|%Fatal|Assertion failed' logs/$(3).log | cut -c1-200); \
	    echo "FAIL $(1)-$(2) $(3): rc $$$$rc $$$$reason" | tee logs/$(3).result; \
	  fi
endef

$(foreach b,$(CL_BENCHES),$(foreach c,$(CL_CONFIGS),$(eval $(call cl_cfg_rules,$(b),$(c)))))
$(foreach b,$(CL_BENCHES),$(foreach c,$(CL_CONFIGS),$(foreach t,$(CL_TESTS_$(b)),\
  $(eval $(call cl_test_rules,$(b),$(c),$(t))))))

# Tests whose failure is a listed known issue (doc/known_issues.rst, a line and a reason each;
# pairs: bench-config test, e.g. cluster-ftl cl_mp): printed as KNOWN-FAIL, they do not fail test-cluster.
CL_KNOWN_FAIL ?= cluster-ftl cl_stream cluster-channel cl_stream cluster-channel cl_upg

# test-cluster runs the cluster bench (part of make test); test-cluster-ls the validation
# system (not part of make test).
CL_RESULTS := $(foreach c,$(CL_CONFIGS),$(foreach t,$(CL_TESTS_cluster),\
                $(TB_BUILD)/cluster-$(c)/logs/$(t).result))

.PHONY: test-cluster test-cluster-ls
test-cluster-ls: $(foreach c,$(CL_CONFIGS),test-cluster-ls-$(c))
test-cluster: $(foreach c,$(CL_CONFIGS),test-cluster-$(c))
	@rm -f $(TB_BUILD)/cluster-summary.txt
	@for f in $(CL_RESULTS); do \
	  if [ -f $$f ]; then cat $$f; else echo "FAIL $$f: did not run"; fi; \
	done > $(TB_BUILD)/cluster-summary.txt
	@set -- $(CL_KNOWN_FAIL); \
	  while [ $$# -ge 2 ]; do \
	    sed -i "s/^FAIL $$1 $$2:/KNOWN-FAIL $$1 $$2:/" $(TB_BUILD)/cluster-summary.txt; \
	    grep -q "^PASS $$1 $$2\$$" $(TB_BUILD)/cluster-summary.txt \
	      && echo "NOTE: $$1 $$2 is listed as known failing but passed"; \
	    shift 2; \
	  done
	@pass=$$(grep -c '^PASS' $(TB_BUILD)/cluster-summary.txt); \
	  fail=$$(grep -c '^FAIL' $(TB_BUILD)/cluster-summary.txt); \
	  known=$$(grep -c '^KNOWN-FAIL' $(TB_BUILD)/cluster-summary.txt); \
	  grep '^FAIL' $(TB_BUILD)/cluster-summary.txt || true; \
	  grep '^KNOWN-FAIL' $(TB_BUILD)/cluster-summary.txt | sed 's/$$/ (listed in doc\/known_issues.rst)/' || true; \
	  echo "cluster: $$pass passed, $$fail failed, $$known known failing"; test $$fail -eq 0

# Self-test of the coherence checker on hand-written event sequences (no cluster; part of
# make test).
CL_COH_SRCS := dv/tb/ib_axi_if.sv dv/agents/axi/ib_axi_pkg.sv dv/agents/axi_mem/ib_axi_mem_pkg.sv \
               dv/cluster/ib_cl_if.sv dv/cluster/ib_cl_pkg.sv dv/cluster/tb_cl_coh_selftest.sv
CL_COH_SIM := $(TB_BUILD)/cluster-coh/obj/Vtb_cl_coh_selftest

$(CL_COH_SIM): $(CL_DEPS) dv/cluster/tb_cl_coh_selftest.sv $(MODEL_DPI_SRCS) $(MODEL_DPI_PKG)
	@mkdir -p $(TB_BUILD)/cluster-coh
	$(VERILATOR) $(CL_VFLAGS) --top-module tb_cl_coh_selftest \
	  -Mdir $(TB_BUILD)/cluster-coh/obj rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv \
	  $(MODEL_DPI_PKG) $(CL_COH_SRCS) $(abspath $(MODEL_DPI_SRCS)) \
	  > $(TB_BUILD)/cluster-coh/build.log 2>&1 || { tail -40 $(TB_BUILD)/cluster-coh/build.log; exit 1; }

.PHONY: test-cluster-coh
test-cluster-coh: $(CL_COH_SIM)
	@cd $(TB_BUILD)/cluster-coh && timeout 300 ./obj/Vtb_cl_coh_selftest > selftest.log 2>&1; \
	  rc=$$?; if [ $$rc -eq 0 ] && grep -q '^PASS cl_coh' selftest.log; then \
	    echo "PASS cluster coherence checker self-test"; \
	  else echo "FAIL cluster coherence checker self-test: rc $$rc $$(grep -m1 -E '^FAIL|%Error' selftest.log)"; \
	    cat selftest.log; exit 1; fi
