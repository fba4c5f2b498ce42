# Unit tests and formal proofs of the common cells (rtl/common). Include from the top-level
# Makefile, or run alone from the repository root: make -f dv/common/common.mk test-common
#   test-common  build and run every unit test (Verilator, assertions on, random initial state,
#                fixed seeds); fails unless each run exits 0 and prints its PASS line
#   formal       SymbiYosys proofs of ib_fifo, ib_arb_rr, ib_arb_prio, ib_dbg_trig_cmp, the SECDED
#                pair, ib_axi_id_timeout, ib_irq_tree, ib_store_buffer, ib_decoder and
#                ib_lsu_seq (dv/formal), then the concurrent SVA form of the SECDED pair,
#                ib_axi_id_timeout, ib_irq_tree and ib_store_buffer in a Verilator run
#                (tb_formal_sva)
#   lint-common  Verilator -Wall and slang on every cell (through ib_common_lint_top)
# BUILD_DIR: build folder (default build/common); the value at inclusion time is kept.

BUILD_DIR ?= build/common
COMMON_BUILD_DIR := $(BUILD_DIR)

VERILATOR ?= verilator
SBY ?= sby
COMMON_SEEDS ?= 1 2
COMMON_JOBS ?= $(shell nproc)

COMMON_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                 -Wno-fatal -Wno-ZERODLY -j $(COMMON_JOBS) -Idv/common
COMMON_RUNFLAGS := +verilator+rand+reset+2

COMMON_RTL := $(shell sed -e '/^\/\//d' -e '/^+/d' rtl/common.f)
# Packages the configuration-dependent cells import (ib_axi_id_timeout takes ib_cfg_t).
COMMON_PKGS := rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv
COMMON_TB_PKG := dv/common/ib_common_tb_pkg.sv dv/common/ib_hsiao_model.svh \
                 dv/common/ib_rr_model.svh

# Test name -> testbench files (the last one is the top module, named like the test).
COMMON_TESTS := tb_secded tb_fifo tb_arb tb_ram tb_cdc tb_misc
tb_secded_FILES := dv/common/tb_secded.sv
tb_fifo_FILES := dv/common/tb_fifo_cfg.sv dv/common/tb_fifo.sv
tb_arb_FILES := dv/common/tb_arb_cfg.sv dv/common/tb_arb.sv
tb_ram_FILES := dv/common/tb_ram_sp_cfg.sv dv/common/tb_ram_1r1w_cfg.sv dv/common/tb_ram.sv
tb_cdc_FILES := dv/common/tb_cdc_cfg.sv dv/common/tb_rst_sync.sv dv/common/tb_cdc.sv
tb_misc_FILES := dv/common/tb_lzc_cfg.sv dv/common/tb_spill_reg.sv \
                 dv/common/tb_clock_gate.sv dv/common/tb_misc.sv

.PHONY: test-common formal lint-common

lint-common:
	$(VERILATOR) --lint-only -Wall lint/verilator.vlt $(COMMON_PKGS) -f rtl/common.f \
	  dv/common/ib_common_lint_top.sv --top-module ib_common_lint_top
	slang $(COMMON_PKGS) -f rtl/common.f dv/common/ib_common_lint_top.sv --top ib_common_lint_top

define COMMON_TEST_RULE
$(COMMON_BUILD_DIR)/$(1)/$(1): rtl/common.f $(COMMON_PKGS) $(COMMON_RTL) $(COMMON_TB_PKG) \
  $($(1)_FILES)
	@mkdir -p $(COMMON_BUILD_DIR)/$(1)
	$(VERILATOR) $(COMMON_VFLAGS) -Mdir $(COMMON_BUILD_DIR)/$(1) -o $(1) \
	  $(COMMON_PKGS) -f rtl/common.f dv/common/ib_common_tb_pkg.sv $($(1)_FILES) --top-module $(1) \
	  > $(COMMON_BUILD_DIR)/$(1)/build.log 2>&1 \
	  || { tail -40 $(COMMON_BUILD_DIR)/$(1)/build.log; exit 1; }
endef
$(foreach t,$(COMMON_TESTS),$(eval $(call COMMON_TEST_RULE,$(t))))

test-common: $(foreach t,$(COMMON_TESTS),$(COMMON_BUILD_DIR)/$(t)/$(t))
	@fail=0; \
	for t in $(COMMON_TESTS); do \
	  for s in $(COMMON_SEEDS); do \
	    log=$(COMMON_BUILD_DIR)/$$t/run_seed$$s.log; \
	    $(COMMON_BUILD_DIR)/$$t/$$t $(COMMON_RUNFLAGS) +verilator+seed+$$s > $$log 2>&1; \
	    rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -q '^PASS ' $$log; then \
	      echo "$$(grep '^PASS ' $$log) (seed $$s)"; \
	    else \
	      echo "FAIL $$t seed $$s (exit $$rc): see $$log"; grep -m3 -E 'FAIL|Error' $$log; \
	      fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail

# Proofs (the common cells, the debug trigger comparator, the interrupt selection tree, the
# store buffer, the decoder's interface and the load-store sequencer's performed flag): sby runs in dv/formal (its [files] paths are relative to there) and writes its
# work folders under the build folder. A proof that does not finish within FORMAL_TIMEOUT
# seconds fails.
COMMON_PROOFS := ib_fifo ib_arb ib_dbg_trig_cmp ib_secded ib_axi_id_timeout ib_irq_tree \
                 ib_store_buffer ib_decoder ib_lsu_seq
FORMAL_TIMEOUT ?= 600
# The harnesses of the last four proofs with their concurrent SVA, under random legal inputs.
FORMAL_SVA_SRCS := rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv rtl/common/ib_secded_pkg.sv \
                   rtl/lsu/ib_lsu_pkg.sv rtl/irq/ib_irq_ctrl_pkg.sv rtl/common/ib_secded_enc.sv \
                   rtl/common/ib_secded_dec.sv rtl/common/ib_axi_id_timeout.sv \
                   rtl/irq/ib_irq_tree.sv rtl/lsu/ib_store_buffer.sv \
                   dv/formal/ib_secded_formal.sv dv/formal/ib_axi_id_timeout_formal.sv \
                   dv/formal/ib_irq_tree_formal.sv dv/formal/ib_store_buffer_formal.sv \
                   dv/formal/tb_formal_sva.sv
FORMAL_SVA_SIM := $(COMMON_BUILD_DIR)/formal_sva/tb_formal_sva

$(FORMAL_SVA_SIM): $(FORMAL_SVA_SRCS)
	@mkdir -p $(COMMON_BUILD_DIR)/formal_sva
	$(VERILATOR) $(COMMON_VFLAGS) -Mdir $(COMMON_BUILD_DIR)/formal_sva -o tb_formal_sva \
	  $(FORMAL_SVA_SRCS) --top-module tb_formal_sva > $(COMMON_BUILD_DIR)/formal_sva/build.log 2>&1 \
	  || { tail -40 $(COMMON_BUILD_DIR)/formal_sva/build.log; exit 1; }

formal: $(FORMAL_SVA_SIM) $(addprefix formal-,$(COMMON_PROOFS))
	@fail=0; \
	for s in $(COMMON_SEEDS); do \
	  log=$(COMMON_BUILD_DIR)/formal_sva/run_seed$$s.log; \
	  $(FORMAL_SVA_SIM) $(COMMON_RUNFLAGS) +verilator+seed+$$s > $$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS formal_sva' $$log; then \
	    echo "PASS formal_sva (seed $$s)"; \
	  else \
	    echo "FAIL formal_sva seed $$s (exit $$rc): see $$log"; grep -m3 -E 'FAIL|Error' $$log; \
	    fail=1; \
	  fi; \
	done; \
	exit $$fail

# One proof (make formal-<proof>); make formal runs them all, the mutants stage one against a
# planted fault.
.PHONY: $(addprefix formal-,$(COMMON_PROOFS))
$(addprefix formal-,$(COMMON_PROOFS)): formal-%:
	@mkdir -p $(COMMON_BUILD_DIR)/formal
	@log=$(abspath $(COMMON_BUILD_DIR))/formal/$*.log; \
	( cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f \
	  --prefix $(abspath $(COMMON_BUILD_DIR))/formal/$* $*.sby ) > $$log 2>&1; rc=$$?; \
	grep -E 'DONE' $$log | sed -e 's/^SBY [0-9:]* //'; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$log \
	   && ! grep -q 'DONE (FAIL\|DONE (ERROR\|DONE (UNKNOWN' $$log; then \
	  echo "PASS formal $*"; \
	else \
	  echo "FAIL formal $*: see $$log"; exit 1; \
	fi
