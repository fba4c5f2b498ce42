# Unit test of the TCM controller and the AXI slave port (dv/tcm). Include from the top-level
# Makefile, or run alone from the repository root: make -f dv/tcm/tcm.mk test-tcm
#   test-tcm  builds tb_tcm for the ftl and the channel configuration and runs each with fixed
#             seeds; fails unless each run exits 0 and prints "PASS tcm"
# TCM_BUILD_DIR: build folder (default build/tcm).

TCM_BUILD_DIR ?= build/tcm
VERILATOR ?= verilator
TCM_SEEDS ?= 1 2
TCM_JOBS ?= $(shell nproc)
TCM_CONFIGS := ftl channel

TCM_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
              -Wno-fatal -Wno-ZERODLY -j $(TCM_JOBS) +incdir+rtl/pkg -Idv/common -Idv/tcm
TCM_RUNFLAGS := +verilator+rand+reset+2
tcm_ftl_DEFINES :=
tcm_channel_DEFINES := +define+IB_CFG_CHANNEL

TCM_RTL_FILES := $(shell sed -e '/^\/\//d' -e '/^+/d' -e '/^-f/d' rtl/common.f rtl/tcm.f)
TCM_TB_FILES := dv/common/ib_common_tb_pkg.sv dv/common/ib_hsiao_model.svh \
                dv/tcm/ib_tcm_port_if.sv dv/tcm/ib_tcm_err_if.sv dv/tb/ib_axi_if.sv \
                dv/tcm/ib_tcm_tb_pkg.sv $(wildcard dv/tcm/*.svh) \
                dv/tcm/tb_tcm.sv

.PHONY: test-tcm

define TCM_BUILD_RULE
$(TCM_BUILD_DIR)/$(1)/tb_tcm: rtl/pkg/ib_pkg.sv rtl/common.f rtl/tcm.f $(TCM_RTL_FILES) \
                              $(TCM_TB_FILES)
	@mkdir -p $(TCM_BUILD_DIR)/$(1)
	$(VERILATOR) $(TCM_VFLAGS) $(tcm_$(1)_DEFINES) -Mdir $(TCM_BUILD_DIR)/$(1) -o tb_tcm \
	  rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv -f rtl/common.f -f rtl/tcm.f \
	  dv/common/ib_common_tb_pkg.sv dv/tcm/ib_tcm_port_if.sv dv/tcm/ib_tcm_err_if.sv \
	  dv/tb/ib_axi_if.sv dv/tcm/ib_tcm_tb_pkg.sv \
	  dv/tcm/tb_tcm.sv --top-module tb_tcm > $(TCM_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(TCM_BUILD_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach c,$(TCM_CONFIGS),$(eval $(call TCM_BUILD_RULE,$(c))))

test-tcm: $(foreach c,$(TCM_CONFIGS),$(TCM_BUILD_DIR)/$(c)/tb_tcm)
	@fail=0; \
	for c in $(TCM_CONFIGS); do \
	  for s in $(TCM_SEEDS); do \
	    log=$(TCM_BUILD_DIR)/$$c/run_seed$$s.log; \
	    $(TCM_BUILD_DIR)/$$c/tb_tcm $(TCM_RUNFLAGS) +verilator+seed+$$s > $$log 2>&1; \
	    rc=$$?; \
	    grep -E '^tcm: DMA write throughput|^tcm: under' $$log | sed -e "s/^/[$$c seed $$s] /"; \
	    if [ $$rc -eq 0 ] && grep -q '^PASS tcm' $$log; then \
	      echo "PASS tcm $$c (seed $$s)"; \
	    else \
	      echo "FAIL tcm $$c seed $$s (exit $$rc): see $$log"; grep -m3 -E 'FAIL|Error' $$log; \
	      fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail
