# Ibadan-CPU build entry points.
#   make lint   Verilator -Wall and slang on both configurations, Verible format check
#   make elab   Yosys (read_slang) reads ib_top and ib_top_ls per configuration, and the unit tops
#               of UNIT_TOPS, L2_TOPS and CLUSTER_TOPS: no latch, loop, undriven or multiply
#               driven net
#   make test   unit and top-level self-checking tests (both configurations)
#   make coverage  RTL line and branch coverage of the last make test, both configurations
#   make formal SymbiYosys proofs of the small control blocks
#   make mutants   planted one-line RTL faults (dv/mutants), each built in a copy and run against
#               its test; fails unless each is killed, proved equivalent or waived as listed
#   make mutants-check  every planted fault still applies to its drawn line (no build)
#   make synth  OpenROAD flow synthesis and timing of ftl (make pnr: layout of channel)
#   make netlist-xcheck, make netlist-test  Icarus on channel's synthesized netlist (not in test)
# Every target fails when a tool is missing or a step fails.

SHELL      := /bin/bash
BUILD_DIR  ?= build
CONFIGS    := ftl channel
NPROC      := $(shell nproc 2>/dev/null || echo 2)
TOP        := ib_top
# Tops checked by lint and elab: the core and the split-lock pair (same file list).
TOPS       := ib_top ib_top_ls
# Units checked by lint and elab as tops of their own, per configuration: the FP unit and its
# register file (not instantiated by the core yet; built only with HasFpu, so ftl only).
UNIT_TOPS_ftl     := ib_fpu ib_fpu_regfile
UNIT_TOPS_channel :=
UNIT_F            := rtl/fpu_unit.f
# The shared L2 of the two-core cluster, also a top of its own in both configurations (file list
# rtl/l2_unit.f, that of its unit bench).
L2_TOPS           := ib_l2
L2_F              := rtl/l2_unit.f
# The two-core cluster, a top of its own in both configurations (file list rtl/cluster.f).
CLUSTER_TOPS      := ib_cluster
CLUSTER_F         := rtl/cluster.f
TOP_F      := rtl/top.f
SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
# RAM macros: behavioral models in simulation, black boxes in elaboration and synthesis.
MACROS     := $(basename $(notdir $(wildcard rtl/common/tech/*.sv)))

cfg_define = $(if $(filter channel,$(1)),+define+IB_CFG_CHANNEL,)
cfg_slang  = $(if $(filter channel,$(1)),-DIB_CFG_CHANNEL,)

.PHONY: all lint lint-verilator lint-slang lint-format elab test formal mutants mutants-check \
        clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix lint-verilator-,$(CONFIGS))
lint-verilator-%:
	@set -e; for t in $(TOPS); do \
	  echo "verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*)"; \
	  verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) \
	    lint/verilator.vlt -f $(TOP_F); \
	done
	@set -e; for t in $(UNIT_TOPS_$*); do \
	  echo "verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) ($(UNIT_F))"; \
	  verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) \
	    lint/verilator.vlt -f $(UNIT_F); \
	done
	@set -e; for t in $(L2_TOPS); do \
	  echo "verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) ($(L2_F))"; \
	  verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) \
	    lint/verilator.vlt -f $(L2_F); \
	done
	@set -e; for t in $(CLUSTER_TOPS); do \
	  echo "verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) ($(CLUSTER_F))"; \
	  verilator --lint-only -Wall --top-module $$t $(call cfg_define,$*) \
	    lint/verilator.vlt -f $(CLUSTER_F); \
	done

lint-slang: $(addprefix lint-slang-,$(CONFIGS))
lint-slang-%:
	@set -e; for t in $(TOPS); do \
	  echo "slang --top $$t $(call cfg_slang,$*)"; \
	  slang --top $$t $(call cfg_slang,$*) --error-limit=50 -f $(TOP_F); \
	done
	@set -e; for t in $(UNIT_TOPS_$*); do \
	  echo "slang --top $$t $(call cfg_slang,$*) ($(UNIT_F))"; \
	  slang --top $$t $(call cfg_slang,$*) --error-limit=50 -f $(UNIT_F); \
	done
	@set -e; for t in $(L2_TOPS); do \
	  echo "slang --top $$t $(call cfg_slang,$*) ($(L2_F))"; \
	  slang --top $$t $(call cfg_slang,$*) --error-limit=50 -f $(L2_F); \
	done
	@set -e; for t in $(CLUSTER_TOPS); do \
	  echo "slang --top $$t $(call cfg_slang,$*) ($(CLUSTER_F))"; \
	  slang --top $$t $(call cfg_slang,$*) --error-limit=50 -f $(CLUSTER_F); \
	done

lint-format:
	@fail=0; for f in $(SV_SOURCES); do \
	  verible-verilog-format --flagfile=lint/verible.flags --verify $$f >/dev/null 2>&1 \
	    || { echo "format: $$f needs verible-verilog-format"; fail=1; }; \
	done; exit $$fail

elab: $(addprefix elab-,$(CONFIGS))
elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@set -e; for t in $(TOPS); do \
	  echo "elab $$t $*"; \
	  TMPDIR=/tmp IB_ELAB_DEFINES="$(call cfg_slang,$*)" IB_ELAB_FILELIST=$(TOP_F) \
	    IB_ELAB_TOP=$$t IB_ELAB_BLACKBOXES="$(MACROS)" \
	    IB_ELAB_REPORT=$(BUILD_DIR)/elab/$*-$$t.stat \
	    yosys -q -l $(BUILD_DIR)/elab/$*-$$t.log -c lint/elab.tcl; \
	  echo "elab $$t $*: RAM macros instanced:"; \
	  grep -E 'fakeram|fakeregfile' $(BUILD_DIR)/elab/$*-$$t.stat; \
	done
	@set -e; for t in $(UNIT_TOPS_$*); do \
	  echo "elab $$t $* ($(UNIT_F))"; \
	  TMPDIR=/tmp IB_ELAB_DEFINES="$(call cfg_slang,$*)" IB_ELAB_FILELIST=$(UNIT_F) \
	    IB_ELAB_TOP=$$t IB_ELAB_BLACKBOXES="$(MACROS)" \
	    IB_ELAB_REPORT=$(BUILD_DIR)/elab/$*-$$t.stat \
	    yosys -q -l $(BUILD_DIR)/elab/$*-$$t.log -c lint/elab.tcl; \
	done
	@set -e; for t in $(L2_TOPS); do \
	  echo "elab $$t $* ($(L2_F))"; \
	  TMPDIR=/tmp IB_ELAB_DEFINES="$(call cfg_slang,$*)" IB_ELAB_FILELIST=$(L2_F) \
	    IB_ELAB_TOP=$$t IB_ELAB_BLACKBOXES="$(MACROS)" \
	    IB_ELAB_REPORT=$(BUILD_DIR)/elab/$*-$$t.stat \
	    yosys -q -l $(BUILD_DIR)/elab/$*-$$t.log -c lint/elab.tcl; \
	  echo "elab $$t $*: RAM macros instanced:"; \
	  grep -E 'fakeram|fakeregfile' $(BUILD_DIR)/elab/$*-$$t.stat; \
	done
	@set -e; for t in $(CLUSTER_TOPS); do \
	  echo "elab $$t $* ($(CLUSTER_F))"; \
	  TMPDIR=/tmp IB_ELAB_DEFINES="$(call cfg_slang,$*)" IB_ELAB_FILELIST=$(CLUSTER_F) \
	    IB_ELAB_TOP=$$t IB_ELAB_BLACKBOXES="$(MACROS)" \
	    IB_ELAB_REPORT=$(BUILD_DIR)/elab/$*-$$t.stat \
	    yosys -q -l $(BUILD_DIR)/elab/$*-$$t.log -c lint/elab.tcl; \
	  echo "elab $$t $*: RAM macros instanced:"; \
	  grep -E 'fakeram|fakeregfile' $(BUILD_DIR)/elab/$*-$$t.stat; \
	done

include dv/model/model.mk
include dv/common/common.mk
include dv/tcm/tcm.mk
include dv/icache/icache.mk
include dv/dcache/dcache.mk
include dv/fpu/fpu.mk
include dv/l2/l2.mk
include dv/tb.mk
include dv/cluster/cluster.mk
include dv/cluster_smoke/smoke.mk
include syn/synth.mk
include dv/netlist/netlist.mk

test: test-model test-common test-tcm test-icache test-dcache test-fpu test-top test-l2 \
      test-cluster-smoke test-cluster-coh test-cluster

# Copies under $(BUILD_DIR)/mutants; MUTANTS_JOBS faults at a time (default nproc / 2), each
# build with TB_JOBS jobs (default 2); MUTANTS="M01 M07" runs some faults only. The Verilator C++
# goes through ccache when it is installed.
mutants:
	BUILD_DIR=$(BUILD_DIR) MUTANTS_DIR=$(abspath $(BUILD_DIR))/mutants \
	  TB_JOBS=$(if $(filter command line environment,$(origin TB_JOBS)),$(TB_JOBS),2) \
	  $(PYTHON) dv/mutants/ib_mutants.py run $(MUTANTS)

# Every row of the table applies to this tree (its drawn line followed through git; no build).
mutants-check:
	$(PYTHON) dv/mutants/ib_mutants.py check

clean:
	rm -rf $(BUILD_DIR)
