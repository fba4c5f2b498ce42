# Implementation targets, included by the top-level Makefile. Both call the stock
# OpenROAD-flow-scripts flow in $(FLOW_HOME) with syn/config.mk and syn/ib_top.sdc; all flow
# outputs (results, logs, reports, objects) go to $(BUILD_DIR)/syn.
#   make synth  ftl: Yosys synthesis (slang frontend), then OpenROAD timing of the netlist at the
#               slow (WC) and fast (BC) corners: build/syn/reports/asap7/ib_top_ftl/base/
#               ib_timing_1_synth.rpt
#   make synth-hier  ftl: the same with the unit hierarchy kept (SYNTH_HIERARCHICAL=1, flow
#               variant hier): build/syn/reports/asap7/ib_top_ftl/hier/ib_timing_1_synth.rpt;
#               paths across unit boundaries are not optimized across them
#   IB_CFG=channel selects the channel configuration for synth and synth-hier (reports under
#               ib_top_channel); ftl is the default
#   make pnr    channel: the whole flow to a routed design, then its timing at WC and BC:
#               build/syn/reports/asap7/ib_top_channel/base/ib_timing_6_final.rpt; fails on a
#               router DRC violation or a negative setup or hold slack
# The flow uses half of the cores (NUM_CORES).

SYN_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BUILD_DIR ?= build
SYN_WORK  := $(abspath $(BUILD_DIR))/syn
SYN_CORES := $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 1 ? n / 2 : 1 )))

# $(call syn_orfs,<configuration>,<flow target and variables>)
syn_orfs = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
  IB_CFG=$(1) $(2)
# $(call syn_timing,<configuration>,<stage>): timing report of a stage's database
syn_timing = $(call syn_orfs,$(1),run RUN_SCRIPT=$(SYN_ROOT)/syn/timing.tcl \
  IB_TIMING_STAGE=$(2) RUN_LOG_NAME_STEM=ib_timing_$(2))
syn_reports = $(SYN_WORK)/reports/asap7/ib_top_$(1)/$(or $(2),base)
# Flow variables of the hierarchical run (own results, logs and reports folders).
SYN_HIER_VARS := SYNTH_HIERARCHICAL=1 FLOW_VARIANT=hier
# Configuration of make synth and make synth-hier.
IB_CFG ?= ftl
ifeq ($(filter ftl channel,$(IB_CFG)),)
  $(error syn/synth.mk: IB_CFG must be ftl or channel, not '$(IB_CFG)')
endif

.PHONY: synth synth-hier pnr syn-check-flow

syn-check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "synth: FLOW_HOME does not point at OpenROAD-flow-scripts"; exit 1; }
	@command -v yosys >/dev/null && command -v openroad >/dev/null \
	  || { echo "synth: yosys or openroad not found"; exit 1; }

synth: syn-check-flow
	$(call syn_orfs,$(IB_CFG),synth)
	$(call syn_timing,$(IB_CFG),1_synth)
	@grep -A6 '^cells:' $(call syn_reports,$(IB_CFG))/ib_timing_1_synth.rpt

synth-hier: syn-check-flow
	$(call syn_orfs,$(IB_CFG),synth $(SYN_HIER_VARS))
	$(call syn_timing,$(IB_CFG),1_synth $(SYN_HIER_VARS))
	@grep -A6 '^cells:' $(call syn_reports,$(IB_CFG),hier)/ib_timing_1_synth.rpt

pnr: syn-check-flow
	$(call syn_orfs,channel,finish)
	@test ! -s $(call syn_reports,channel)/5_route_drc.rpt \
	  || { echo "pnr: router DRC violations in 5_route_drc.rpt"; exit 1; }
	$(call syn_timing,channel,6_final)
	@grep -A6 '^cells:' $(call syn_reports,channel)/ib_timing_6_final.rpt
