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
