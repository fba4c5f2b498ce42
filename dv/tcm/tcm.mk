# Unit test of the TCM controller and the AXI slave port (dv/tcm). Include from the top-level
# Makefile, or run alone from the repository root: make -f dv/tcm/tcm.mk test-tcm
#   test-tcm  builds tb_tcm for the ftl and the channel configuration and runs each with fixed
#             seeds; fails unless each run exits 0 and prints "PASS tcm"; also builds and runs
#             tb_tcm_regs (TCM configuration page, ftl) once, which must print "PASS tcm_regs"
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

$(TCM_BUILD_DIR)/regs/tb_tcm_regs: rtl/pkg/ib_pkg.sv rtl/tcm/ib_tcm_pkg.sv rtl/tcm/ib_tcm_regs.sv \
                                   dv/common/ib_common_tb_pkg.sv dv/tcm/tb_tcm_regs.sv
	@mkdir -p $(TCM_BUILD_DIR)/regs
	$(VERILATOR) $(TCM_VFLAGS) -Mdir $(TCM_BUILD_DIR)/regs -o tb_tcm_regs \
	  rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv rtl/tcm/ib_tcm_pkg.sv rtl/tcm/ib_tcm_regs.sv \
	  dv/common/ib_common_tb_pkg.sv dv/tcm/tb_tcm_regs.sv --top-module tb_tcm_regs \
	  > $(TCM_BUILD_DIR)/regs/build.log 2>&1 || { tail -40 $(TCM_BUILD_DIR)/regs/build.log; exit 1; }

test-tcm: $(foreach c,$(TCM_CONFIGS),$(TCM_BUILD_DIR)/$(c)/tb_tcm) $(TCM_BUILD_DIR)/regs/tb_tcm_regs
	@fail=0; \
	log=$(TCM_BUILD_DIR)/regs/run.log; \
	$(TCM_BUILD_DIR)/regs/tb_tcm_regs $(TCM_RUNFLAGS) +verilator+seed+1 > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^PASS tcm_regs' $$log; then echo "PASS tcm_regs"; \
	else echo "FAIL tcm_regs (exit $$rc): see $$log"; grep -m3 -E 'FAIL|Error' $$log; fail=1; fi; \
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

# One configuration alone, for the mutants stage: build-tcm-<cfg> builds tb_tcm, test-tcm-<cfg>
# runs it with TCM_SEEDS into $(TCM_BUILD_DIR)/<cfg>/run.log and fails unless every run passes.
define TCM_CFG_RULE
.PHONY: build-tcm-$(1) test-tcm-$(1)
build-tcm-$(1): $(TCM_BUILD_DIR)/$(1)/tb_tcm
test-tcm-$(1): $(TCM_BUILD_DIR)/$(1)/tb_tcm
	@rm -f $(TCM_BUILD_DIR)/$(1)/run.log; fail=0; \
	for s in $(TCM_SEEDS); do \
	  $(TCM_BUILD_DIR)/$(1)/tb_tcm $(TCM_RUNFLAGS) +verilator+seed+$$$$s \
	    >> $(TCM_BUILD_DIR)/$(1)/run.log 2>&1 || fail=1; \
	done; \
	grep -q '^PASS tcm' $(TCM_BUILD_DIR)/$(1)/run.log || fail=1; \
	if [ $$$$fail -eq 0 ]; then echo "PASS tcm $(1)"; else echo "FAIL tcm $(1)"; fi; exit $$$$fail
endef
$(foreach c,$(TCM_CONFIGS),$(eval $(call TCM_CFG_RULE,$(c))))
