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
#   make pnr    channel, unit by unit (IB_PNR_UNITS; channel has about 284,000 cells with the
#               hierarchy kept, past the 40,000 that one layout takes here): per unit the whole
#               flow to a routed design (IB_UNIT, syn/ib_unit.sdc), its timing at WC and BC
#               (ib_timing_6_final.rpt) and a summary line (syn/pnr_report.py) in
#               build/syn/pnr_summary.txt; fails on a router DRC violation, an unrouted net, a
#               negative setup or hold slack, or a missing report
#   make pnr-<unit>  one unit of IB_PNR_UNITS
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

# Units of the channel layout: the modules below ib_complex and ib_top that make synth-hier
# counts, split where a unit is past 40,000 cells: ib_core at its stage boundaries, ib_icache
# (47,331 cells with its flop tags) at its arrays, whose outputs are registers (the RAM
# wrappers' read registers), into ib_icache_arrays, the line-fill buffers and its smaller units.
# A repeated unit is laid out once: ib_tcm_ctrl with its default (DTCM) parameters (the ITCM
# instance differs by the fetch port's double read), ib_icache_lookup once for its two
# instances. Not laid out alone: the glue logic of ib_core (with its ib_core_fe and ib_core_be),
# ib_icache, ib_complex (with its ib_cpu, ib_local_sub and ib_dbg_sub) and ib_top.
IB_PNR_UNITS ?= ib_irq_ctrl ib_mtimer ib_dev_bridge ib_local_regs ib_tcm_regs ib_dbg_regs \
                ib_axi_imaster ib_axi_slave ib_tcm_ctrl ib_fault ib_fault_wdt ib_dbg_apb \
                ib_me_stage ib_commit ib_dbg_trig ib_lsu ib_csr ib_idu ib_ex_stage ib_fetch \
                ib_trace ib_icache_lookup ib_icache_plru ib_icache_maint ib_icache_prefetch \
                ib_icache_lfb ib_icache_arrays ib_dcache

.PHONY: $(addprefix pnr-,$(IB_PNR_UNITS))
pnr: $(addprefix pnr-,$(IB_PNR_UNITS))
	@cat $(addprefix $(SYN_WORK)/pnr_,$(addsuffix .txt,$(IB_PNR_UNITS))) > $(SYN_WORK)/pnr_summary.txt
	@cat $(SYN_WORK)/pnr_summary.txt
	@! grep -qv ' PASS$$' $(SYN_WORK)/pnr_summary.txt

$(addprefix pnr-,$(IB_PNR_UNITS)): pnr-%: syn-check-flow
	@rm -f $(SYN_WORK)/pnr_$*.txt
	$(call syn_orfs,channel,finish IB_UNIT=$*)
	$(call syn_timing,channel,6_final IB_UNIT=$*)
	set -o pipefail; python3 $(SYN_ROOT)/syn/pnr_report.py $* $(SYN_WORK)/logs/asap7/$*_channel/base \
	  $(SYN_WORK)/reports/asap7/$*_channel/base | tee $(SYN_WORK)/pnr_$*.txt

# make synth-unit IB_UNIT=<module>: one unit synthesized alone as the flow's top, with the unit
# constraints of syn/ib_unit.sdc (IB_CFG: ftl, the default, or channel), then the OpenROAD timing
# of its netlist before placement: build/syn/reports/asap7/<module>_<cfg>/base/
# ib_timing_1_synth.rpt. For a unit inside a top that the slang frontend flattens, such as the
# lockstep unit ib_lockstep of ib_top_ls (make synth-unit IB_UNIT=ib_lockstep).
.PHONY: synth-unit
synth-unit: syn-check-flow
	@test -n "$(IB_UNIT)" || { echo "synth-unit: IB_UNIT must name the module"; exit 1; }
	$(call syn_orfs,$(IB_CFG),synth IB_UNIT=$(IB_UNIT))
	$(call syn_timing,$(IB_CFG),1_synth IB_UNIT=$(IB_UNIT))
	@grep -A6 '^cells:' $(SYN_WORK)/reports/asap7/$(IB_UNIT)_$(IB_CFG)/base/ib_timing_1_synth.rpt
