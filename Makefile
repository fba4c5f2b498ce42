# Ibadan-CPU build entry points.
#   make lint   Verilator -Wall and slang on both configurations, Verible format check
#   make elab   Yosys (read_slang) reads ib_top per configuration: no latch, loop, undriven or
#               multiply driven net
#   make test   unit and top-level self-checking tests (both configurations)
#   make coverage  RTL line and branch coverage of the last make test, both configurations
#   make formal SymbiYosys proofs of the small control blocks
#   make synth  OpenROAD flow synthesis and timing of ftl (make pnr: layout of channel)
# Every target fails when a tool is missing or a step fails.

SHELL      := /bin/bash
BUILD_DIR  ?= build
CONFIGS    := ftl channel
NPROC      := $(shell nproc 2>/dev/null || echo 2)
TOP        := ib_top
TOP_F      := rtl/top.f
SV_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)
# RAM macros: behavioral models in simulation, black boxes in elaboration and synthesis.
MACROS     := $(basename $(notdir $(wildcard rtl/common/tech/*.sv)))

cfg_define = $(if $(filter channel,$(1)),+define+IB_CFG_CHANNEL,)
cfg_slang  = $(if $(filter channel,$(1)),-DIB_CFG_CHANNEL,)

.PHONY: all lint lint-verilator lint-slang lint-format elab test formal clean

all: lint elab test

lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix lint-verilator-,$(CONFIGS))
lint-verilator-%:
	verilator --lint-only -Wall --top-module $(TOP) $(call cfg_define,$*) \
	  lint/verilator.vlt -f $(TOP_F)

lint-slang: $(addprefix lint-slang-,$(CONFIGS))
lint-slang-%:
	slang --top $(TOP) $(call cfg_slang,$*) --error-limit=50 -f $(TOP_F)

lint-format:
	@fail=0; for f in $(SV_SOURCES); do \
	  verible-verilog-format --flagfile=lint/verible.flags --verify $$f >/dev/null 2>&1 \
	    || { echo "format: $$f needs verible-verilog-format"; fail=1; }; \
	done; exit $$fail

elab: $(addprefix elab-,$(CONFIGS))
elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp IB_ELAB_DEFINES="$(call cfg_slang,$*)" IB_ELAB_FILELIST=$(TOP_F) \
	  IB_ELAB_TOP=$(TOP) IB_ELAB_BLACKBOXES="$(MACROS)" \
	  IB_ELAB_REPORT=$(BUILD_DIR)/elab/$*.stat \
	  yosys -q -l $(BUILD_DIR)/elab/$*.log -c lint/elab.tcl
	@echo "elab $*: RAM macros instanced:"; grep -E 'fakeram|fakeregfile' $(BUILD_DIR)/elab/$*.stat

include dv/model/model.mk
include dv/common/common.mk
include dv/tcm/tcm.mk
include dv/dcache/dcache.mk
include dv/tb.mk
include syn/synth.mk

test: test-model test-common test-tcm test-dcache test-top

clean:
	rm -rf $(BUILD_DIR)
