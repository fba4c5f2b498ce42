# Unit bench of the shared L2 (dv/l2): ib_l2 alone with two L1 agents and an AXI memory slave.
# Include from the top-level Makefile, or run alone from the repository root:
# make -f dv/l2/l2.mk test-l2
#   test-l2  builds tb_l2 for the ftl and the channel configuration and runs each with the fixed
#            seeds of L2_SEEDS in both line-pool modes (few, many) with zero initial values,
#            mode init (few, random initial values: +verilator+rand+reset+2) with seed 1, the
#            directed modes flush and excl and the waysel unit check with seed 1, and mode rinit
#            (init with L2_RINIT_OPS operations per core) with the seeds of L2_RINIT_SEEDS; a
#            run passes when it exits 0 and prints "PASS l2"; runs listed in L2_KNOWN_FAIL
#            print KNOWN-FAIL and do not fail the target (each has a line in
#            doc/known_issues.rst)
#   test-l2-init  mode rinit with the seeds of L2_RINIT_SWEEP (200 random initial states per
#            configuration; not part of make test)
# L2_BUILD_DIR: build folder (default build/l2). L2_JOBS: C++ build jobs. L2_OPS: operations per
# core and run.

L2_BUILD_DIR ?= build/l2
VERILATOR ?= verilator
L2_SEEDS ?= 1 2 3
L2_MODES := few many
L2_OPS ?= 3000
# Short runs from random initial states: make test's seeds and the sweep of test-l2-init.
L2_RINIT_OPS ?= 30
L2_RINIT_SEEDS ?= $(shell seq 1 30) 46 53 60 93
L2_RINIT_SWEEP ?= $(shell seq 1 200)
L2_JOBS ?= $(if $(TB_JOBS),$(TB_JOBS),2)
L2_CONFIGS := ftl channel
# Runs config:mode:seed.
L2_RUNS := $(foreach c,$(L2_CONFIGS),$(foreach m,$(L2_MODES),\
             $(foreach s,$(L2_SEEDS),$(c):$(m):$(s)))) \
           $(foreach c,$(L2_CONFIGS),$(c):init:1 $(c):flush:1 $(c):excl:1 $(c):waysel:1) \
           $(foreach c,$(L2_CONFIGS),$(foreach s,$(L2_RINIT_SEEDS),$(c):rinit:$(s)))
L2_SWEEP_RUNS := $(foreach c,$(L2_CONFIGS),$(foreach s,$(L2_RINIT_SWEEP),$(c):rinit:$(s)))
# Runs known to fail on an L2 bug: config:mode:seed (each with its line in doc/known_issues.rst,
# Shared L2).
L2_KNOWN_FAIL ?=

L2_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY -j $(L2_JOBS) +incdir+rtl/pkg -Idv/l2
l2_ftl_DEFINES :=
l2_channel_DEFINES := +define+IB_CFG_CHANNEL

L2_RTL_FILES := $(shell sed -e '/^\/\//d' -e '/^+/d' -e '/^-f/d' rtl/l2_unit.f rtl/common.f \
                  rtl/l2.f)
L2_TB_FILES := dv/l2/ib_l2_core_if.sv dv/l2/ib_l2_axi_if.sv dv/l2/ib_l2_waysel_if.sv \
               dv/l2/ib_l2_tb_pkg.sv \
               $(wildcard dv/l2/*.svh) dv/l2/tb_l2.sv

.PHONY: test-l2 test-l2-init

define L2_BUILD_RULE
$(L2_BUILD_DIR)/$(1)/tb_l2: rtl/l2_unit.f rtl/common.f rtl/l2.f $(L2_RTL_FILES) $(L2_TB_FILES) \
                            dv/l2/l2.mk
	@mkdir -p $(L2_BUILD_DIR)/$(1)
	$(VERILATOR) $(L2_VFLAGS) $(l2_$(1)_DEFINES) -Mdir $(L2_BUILD_DIR)/$(1) -o tb_l2 \
	  -f rtl/l2_unit.f $(filter-out $(wildcard dv/l2/*.svh),$(L2_TB_FILES)) --top-module tb_l2 \
	  > $(L2_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(L2_BUILD_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach c,$(L2_CONFIGS),$(eval $(call L2_BUILD_RULE,$(c))))

# Runs the runs of $(1); a run prints its summary lines only when it fails or is long.
define L2_RUN_LOOP
	@fail=0; pass=0; known=0; \
	for run in $(1); do \
	  c=$${run%%:*}; ms=$${run#*:}; m=$${ms%%:*}; s=$${ms#*:}; \
	  rf=+verilator+rand+reset+0; tm=$$m; ops=$(L2_OPS); \
	  if [ $$m = init ]; then rf=+verilator+rand+reset+2; fi; \
	  if [ $$m = rinit ]; then rf=+verilator+rand+reset+2; tm=init; ops=$(L2_RINIT_OPS); fi; \
	  log=$(L2_BUILD_DIR)/$$c/run_$${m}_seed$$s.log; \
	  $(L2_BUILD_DIR)/$$c/tb_l2 $$rf +verilator+seed+$$s +mode=$$tm +ops=$$ops > $$log 2>&1; \
	  rc=$$?; \
	  [ $$m = rinit ] || grep -E '^l2: ' $$log | sed -e "s/^/[$$c $$m seed $$s] /"; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS l2' $$log; then \
	    echo "PASS l2 $$c $$m (seed $$s)"; pass=$$((pass + 1)); \
	    echo " $(L2_KNOWN_FAIL) " | grep -q " $$run " \
	      && echo "NOTE: l2 $$run is listed as known failing but passed"; \
	  elif echo " $(L2_KNOWN_FAIL) " | grep -q " $$run "; then \
	    echo "KNOWN-FAIL l2 $$c $$m seed $$s (listed in doc/known_issues.rst): see $$log"; \
	    grep -m3 -E 'ERROR|FAIL|Error' $$log; known=$$((known + 1)); \
	  else \
	    echo "FAIL l2 $$c $$m seed $$s (exit $$rc): see $$log"; \
	    grep -m5 -E 'ERROR|FAIL|Error' $$log; fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "l2: $$pass passed, $$fail failed, $$known known failing"; \
	test $$fail -eq 0
endef

test-l2: $(foreach c,$(L2_CONFIGS),$(L2_BUILD_DIR)/$(c)/tb_l2)
	$(call L2_RUN_LOOP,$(L2_RUNS))

test-l2-init: $(foreach c,$(L2_CONFIGS),$(L2_BUILD_DIR)/$(c)/tb_l2)
	$(call L2_RUN_LOOP,$(L2_SWEEP_RUNS))
