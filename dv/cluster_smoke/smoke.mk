# Smoke test of the two-core cluster (dv/cluster_smoke): tb_cluster_smoke with ib_cluster and a
# behavioral AXI4 memory; both cores run dv/tests/cases/cl_smoke.S from AXI memory. Include
# from the top-level Makefile.
#   make test-cluster-smoke        both configurations
#   make test-cluster-smoke-<cfg>  one (ftl or channel); passes when the run exits 0 and prints
#                                  "PASS cluster_smoke"
# CLS_BUILD_DIR: build folder (default build/cluster_smoke). CLS_JOBS: C++ build jobs.

CLS_BUILD_DIR ?= build/cluster_smoke
CLS_JOBS ?= $(if $(TB_JOBS),$(TB_JOBS),2)
CLS_CONFIGS := ftl channel
CLS_SRCS := dv/cluster_smoke/ib_smoke_axi_mem.sv dv/cluster_smoke/tb_cluster_smoke.sv
CLS_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
              -Wno-fatal -Wno-lint -Wno-style -Wno-ZERODLY -Wno-TIMESCALEMOD -j $(CLS_JOBS) \
              --top-module tb_cluster_smoke
cls_ftl_DEFINES :=
cls_channel_DEFINES := +define+IB_CFG_CHANNEL
CLS_PROG := $(CLS_BUILD_DIR)/sw/cl_smoke
CLS_RTL := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

$(CLS_PROG).vmem: dv/tests/cases/cl_smoke.S
	@mkdir -p $(@D)
	$(RV_CC) -march=$(RV_MARCH) -mabi=ilp32 -nostdlib -nostartfiles -Wl,--no-relax \
	  -Wl,-Ttext=0x80000000 $< -o $(CLS_PROG).elf
	$(RV_PREFIX)objcopy -O verilog --change-addresses=-0x80000000 $(CLS_PROG).elf $@
	$(RV_PREFIX)objdump -d $(CLS_PROG).elf > $(CLS_PROG).dis

# $(1) config
define cls_rules
$(CLS_BUILD_DIR)/$(1)/Vtb_cluster_smoke: $(CLS_SRCS) $(CLS_RTL)
	@mkdir -p $$(@D)
	$(VERILATOR) $(CLS_VFLAGS) $(cls_$(1)_DEFINES) -Mdir $(CLS_BUILD_DIR)/$(1) \
	  -f rtl/cluster.f $(CLS_SRCS) > $(CLS_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(CLS_BUILD_DIR)/$(1)/build.log; exit 1; }

.PHONY: test-cluster-smoke-$(1)
test-cluster-smoke-$(1): $(CLS_BUILD_DIR)/$(1)/Vtb_cluster_smoke $(CLS_PROG).vmem
	timeout 1800 $(CLS_BUILD_DIR)/$(1)/Vtb_cluster_smoke +IMAGE=$(CLS_PROG).vmem \
	  > $(CLS_BUILD_DIR)/$(1)/run.log 2>&1; rc=$$$$?; tail -5 $(CLS_BUILD_DIR)/$(1)/run.log; \
	  test $$$$rc -eq 0 && grep -q "^PASS cluster_smoke" $(CLS_BUILD_DIR)/$(1)/run.log
endef

$(foreach c,$(CLS_CONFIGS),$(eval $(call cls_rules,$(c))))

.PHONY: test-cluster-smoke
test-cluster-smoke: $(addprefix test-cluster-smoke-,$(CLS_CONFIGS))
