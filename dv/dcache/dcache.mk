# Unit bench of the D-cache (dv/dcache): ib_dside alone, as the complex instances it. Include
# from the top-level Makefile, or run alone from the repository root: make -f dv/dcache/dcache.mk
# test-dcache
#   test-dcache  builds tb_dcache for the ftl and the channel configuration and runs each with
#                fixed seeds; fails unless each run exits 0 and prints "PASS dcache"
# DCACHE_BUILD_DIR: build folder (default build/dcache). DCACHE_JOBS: C++ build jobs.

DCACHE_BUILD_DIR ?= build/dcache
VERILATOR ?= verilator
DCACHE_SEEDS ?= 1 2
DCACHE_JOBS ?= $(if $(TB_JOBS),$(TB_JOBS),2)
DCACHE_CONFIGS := ftl channel

DCACHE_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                 -Wno-fatal -Wno-ZERODLY -j $(DCACHE_JOBS) +incdir+rtl/pkg -Idv/common \
                 -Idv/dcache
DCACHE_RUNFLAGS := +verilator+rand+reset+2
dcache_ftl_DEFINES :=
dcache_channel_DEFINES := +define+IB_CFG_CHANNEL

# The AMO ALU of the engine lives with the LSU.
DCACHE_RTL_FILES := $(shell sed -e '/^\/\//d' -e '/^+/d' -e '/^-f/d' rtl/common.f rtl/dcache.f) \
                    rtl/lsu/ib_amo_alu.sv
DCACHE_TB_FILES := dv/common/ib_common_tb_pkg.sv dv/tb/ib_axi_if.sv dv/dcache/ib_dc_lsu_if.sv \
                   dv/dcache/ib_dcache_tb_pkg.sv $(wildcard dv/dcache/*.svh) \
                   dv/dcache/tb_dcache.sv

.PHONY: test-dcache

define DCACHE_BUILD_RULE
$(DCACHE_BUILD_DIR)/$(1)/tb_dcache: rtl/pkg/ib_pkg.sv rtl/pkg/ib_coh_pkg.sv rtl/common.f rtl/dcache.f \
                                    $(DCACHE_RTL_FILES) $(DCACHE_TB_FILES)
	@mkdir -p $(DCACHE_BUILD_DIR)/$(1)
	$(VERILATOR) $(DCACHE_VFLAGS) $(dcache_$(1)_DEFINES) -Mdir $(DCACHE_BUILD_DIR)/$(1) \
	  -o tb_dcache rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv rtl/pkg/ib_coh_pkg.sv -f rtl/common.f \
	  rtl/lsu/ib_amo_alu.sv -f rtl/dcache.f dv/common/ib_common_tb_pkg.sv dv/tb/ib_axi_if.sv \
	  dv/dcache/ib_dc_lsu_if.sv dv/dcache/ib_dcache_tb_pkg.sv dv/dcache/tb_dcache.sv \
	  --top-module tb_dcache \
	  > $(DCACHE_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(DCACHE_BUILD_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach c,$(DCACHE_CONFIGS),$(eval $(call DCACHE_BUILD_RULE,$(c))))

test-dcache: $(foreach c,$(DCACHE_CONFIGS),$(DCACHE_BUILD_DIR)/$(c)/tb_dcache)
	@fail=0; \
	for c in $(DCACHE_CONFIGS); do \
	  for s in $(DCACHE_SEEDS); do \
	    log=$(DCACHE_BUILD_DIR)/$$c/run_seed$$s.log; \
	    $(DCACHE_BUILD_DIR)/$$c/tb_dcache $(DCACHE_RUNFLAGS) +verilator+seed+$$s > $$log 2>&1; \
	    rc=$$?; \
	    grep -E '^dcache: (coverage|reads|AMO|AXI|bus writes|events)' $$log | sed -e "s/^/[$$c seed $$s] /"; \
	    if [ $$rc -eq 0 ] && grep -q '^PASS dcache' $$log; then \
	      echo "PASS dcache $$c (seed $$s)"; \
	    else \
	      echo "FAIL dcache $$c seed $$s (exit $$rc): see $$log"; grep -m3 -E 'FAIL|Error' $$log; \
	      fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail

# Coherent D-cache bench (tb_dcache_coh): ib_dcache_l1 alone behind the bench's L2 agent and
# snoop agent. test-dcache-coh builds it for both configurations and runs each mode of DCC_MODES
# (excl: Exclusive grants only, no snoop; shared: Shared, Exclusive and Modified grants, no
# snoop; snoop: as shared, with snoops) with fixed seeds, under covergroups (--coverage-user);
# fails unless each run exits 0 and prints "PASS dcache", except a run listed in DCC_KNOWN_FAIL
# (config:mode), which reports KNOWN-FAIL (each with its line in doc/known_issues.rst); a listed
# run that passes is reported so that the list is brought up to date. test-dcache runs it.
DCC_MODES := excl mei shared snoop
DCC_SEEDS ?= 1 2
DCC_KNOWN_FAIL ?=
DCC_TB_FILES := dv/common/ib_common_tb_pkg.sv dv/tb/ib_axi_if.sv dv/dcache/ib_dc_lsu_if.sv \
                dv/dcache/ib_dc_coh_if.sv dv/dcache/ib_dcache_tb_pkg.sv \
                dv/dcache/ib_dcache_coh_tb_pkg.sv dv/dcache/ib_dc_coh_checker.sv \
                dv/dcache/tb_dcache_coh.sv

.PHONY: test-dcache-coh

define DCC_BUILD_RULE
$(DCACHE_BUILD_DIR)/coh-$(1)/tb_dcache_coh: rtl/pkg/ib_pkg.sv rtl/pkg/ib_coh_pkg.sv \
    rtl/pkg/ib_coh_typedef.svh rtl/common.f rtl/dcache.f $(DCACHE_RTL_FILES) \
    $(wildcard dv/dcache/*.svh) $(DCC_TB_FILES)
	@mkdir -p $(DCACHE_BUILD_DIR)/coh-$(1)
	$(VERILATOR) $(DCACHE_VFLAGS) --coverage-user $(dcache_$(1)_DEFINES) \
	  -Mdir $(DCACHE_BUILD_DIR)/coh-$(1) -o tb_dcache_coh rtl/pkg/ib_isa_pkg.sv \
	  rtl/pkg/ib_pkg.sv rtl/pkg/ib_coh_pkg.sv -f rtl/common.f rtl/lsu/ib_amo_alu.sv \
	  -f rtl/dcache.f $(DCC_TB_FILES) --top-module tb_dcache_coh \
	  > $(DCACHE_BUILD_DIR)/coh-$(1)/build.log 2>&1 \
	  || { tail -40 $(DCACHE_BUILD_DIR)/coh-$(1)/build.log; exit 1; }
endef
$(foreach c,$(DCACHE_CONFIGS),$(eval $(call DCC_BUILD_RULE,$(c))))

test-dcache-coh: $(foreach c,$(DCACHE_CONFIGS),$(DCACHE_BUILD_DIR)/coh-$(c)/tb_dcache_coh)
	@fail=0; \
	for c in $(DCACHE_CONFIGS); do \
	  for m in $(DCC_MODES); do \
	    for s in $(DCC_SEEDS); do \
	      d=$(DCACHE_BUILD_DIR)/coh-$$c; log=$$d/run_$${m}_seed$$s.log; \
	      $$d/tb_dcache_coh $(DCACHE_RUNFLAGS) +verilator+seed+$$s +dcc_mode=$$m \
	        +verilator+coverage+file+$$d/cov_$${m}_seed$$s.dat > $$log 2>&1; \
	      rc=$$?; known=0; \
	      if echo " $(DCC_KNOWN_FAIL) " | grep -q " $$c:$$m "; then known=1; fi; \
	      if [ $$rc -eq 0 ] && grep -q '^PASS dcache' $$log; then \
	        grep -E '^dcache: (mode|requests|grants|snoops|data bytes)' $$log \
	          | sed -e "s/^/[coh $$c $$m seed $$s] /"; \
	        echo "PASS dcache-coh $$c $$m (seed $$s)"; \
	        if [ $$known -eq 1 ]; then \
	          echo "NOTE: $$c:$$m (seed $$s) is listed as known failing but passed"; fi; \
	      elif [ $$known -eq 1 ]; then \
	        echo "KNOWN-FAIL dcache-coh $$c $$m seed $$s (exit $$rc): see $$log"; \
	        grep -m1 -E '^FAIL|%Error' $$log; \
	      else \
	        echo "FAIL dcache-coh $$c $$m seed $$s (exit $$rc): see $$log"; \
	        grep -m3 -E 'FAIL|%Error' $$log; fail=1; \
	      fi; \
	    done; \
	  done; \
	done; \
	exit $$fail

test-dcache: test-dcache-coh
