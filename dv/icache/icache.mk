# Unit test of the I-cache and the AXI4 instruction master (dv/icache). Include from the top-level
# Makefile, or run alone from the repository root: make -f dv/icache/icache.mk test-icache
#   test-icache  builds tb_icache for the ftl and the channel configuration and runs each with
#                fixed seeds; fails unless each run exits 0 and prints "PASS icache"; a run
#                listed in IC_KNOWN_FAIL (config:seed) reports KNOWN-FAIL and does not fail
# IC_BUILD_DIR: build folder (default build/icache). IC_JOBS: Verilator build jobs.

IC_BUILD_DIR ?= build/icache
VERILATOR ?= verilator
IC_SEEDS ?= 1 2 3
IC_JOBS ?= $(if $(TB_JOBS),$(TB_JOBS),2)
IC_CONFIGS := ftl channel
IC_KNOWN_FAIL ?=

IC_VFLAGS := --binary --timing --assert --coverage-user --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-ZERODLY -j $(IC_JOBS) +incdir+rtl/pkg -Idv/common -Idv/icache
IC_RUNFLAGS := +verilator+rand+reset+2
ic_ftl_DEFINES :=
ic_channel_DEFINES := +define+IB_CFG_CHANNEL

IC_PMP_FILES := rtl/csr/ib_pmp_pkg.sv rtl/csr/ib_pmp_match.sv rtl/csr/ib_pmp_grant.sv \
                rtl/csr/ib_pmp_sel.sv rtl/csr/ib_pmp_perm.sv
IC_RTL_FILES := $(shell sed -e '/^\/\//d' -e '/^+/d' -e '/^-f/d' rtl/common.f rtl/icache.f) \
                $(IC_PMP_FILES)
IC_TB_FILES := dv/common/ib_common_tb_pkg.sv dv/tb/ib_axi_if.sv dv/icache/ib_ic_fetch_if.sv \
               dv/icache/ib_ic_fill_if.sv dv/icache/ib_icache_tb_pkg.sv \
               $(wildcard dv/icache/*.svh) dv/icache/tb_icache.sv

.PHONY: test-icache

define IC_BUILD_RULE
$(IC_BUILD_DIR)/$(1)/tb_icache: rtl/pkg/ib_pkg.sv rtl/pkg/ib_coh_pkg.sv rtl/common.f rtl/icache.f \
                                $(IC_RTL_FILES) $(IC_TB_FILES)
	@mkdir -p $(IC_BUILD_DIR)/$(1)
	$(VERILATOR) $(IC_VFLAGS) $(ic_$(1)_DEFINES) -Mdir $(IC_BUILD_DIR)/$(1) -o tb_icache \
	  rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv rtl/pkg/ib_coh_pkg.sv -f rtl/common.f \
	  $(IC_PMP_FILES) -f rtl/icache.f \
	  dv/common/ib_common_tb_pkg.sv dv/tb/ib_axi_if.sv dv/icache/ib_ic_fetch_if.sv \
	  dv/icache/ib_ic_fill_if.sv dv/icache/ib_icache_tb_pkg.sv dv/icache/tb_icache.sv \
	  --top-module tb_icache > $(IC_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(IC_BUILD_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach c,$(IC_CONFIGS),$(eval $(call IC_BUILD_RULE,$(c))))

test-icache: $(foreach c,$(IC_CONFIGS),$(IC_BUILD_DIR)/$(c)/tb_icache)
	@fail=0; \
	for c in $(IC_CONFIGS); do \
	  for s in $(IC_SEEDS); do \
	    log=$(IC_BUILD_DIR)/$$c/run_seed$$s.log; \
	    $(IC_BUILD_DIR)/$$c/tb_icache $(IC_RUNFLAGS) +verilator+seed+$$s \
	      +verilator+coverage+file+$(IC_BUILD_DIR)/$$c/cov_seed$$s.dat > $$log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q '^PASS icache' $$log; then \
	      echo "PASS icache $$c (seed $$s)"; \
	    elif echo " $(IC_KNOWN_FAIL) " | grep -q " $$c:$$s "; then \
	      echo "KNOWN-FAIL icache $$c seed $$s (exit $$rc): see $$log"; \
	      grep -m1 -E '^FAIL|%Error' $$log; \
	    else \
	      echo "FAIL icache $$c seed $$s (exit $$rc): see $$log"; grep -m3 -E 'FAIL|%Error' $$log; \
	      fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail
