# OpenROAD-flow-scripts design configuration of ib_top (read by the flow's Makefile through
# DESIGN_CONFIG; syn/synth.mk calls it for make synth and make pnr).
# IB_CFG selects the configuration: ftl (synthesized and timed) or channel (placed and routed).
ifeq ($(filter ftl channel,$(IB_CFG)),)
  $(error syn/config.mk: IB_CFG must be ftl or channel, not '$(IB_CFG)')
endif

# Repository root: the folder above this file.
IB_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM        = asap7
# The top is the shell ib_top; its core complex ib_complex comes in through rtl/top.f.
# IB_UNIT (make pnr, unit by unit): the module laid out alone as the flow's top, with the unit
# constraints of syn/ib_unit.sdc; empty for ib_top.
ifeq ($(IB_UNIT),)
  export DESIGN_NAME     = ib_top
  export DESIGN_NICKNAME = ib_top_$(IB_CFG)
else
  export DESIGN_NAME     = $(IB_UNIT)
  export DESIGN_NICKNAME = $(IB_UNIT)_$(IB_CFG)
endif

# Sources: rtl/top.f expanded into a file list (nested -f lists followed, // comments and
# +incdir+ lines dropped), without the behavioral RAM models of rtl/common/tech: the macros come
# from their liberty views (ADDITIONAL_LIBS, black boxes). A model left in the list makes the
# slang frontend pass the model's localparams as parameters of the black box, which the
# liberty cell does not have.
IB_EXPAND_F := ib_f() { while read -r w1 w2 rest || [ -n "$$w1" ]; do case "$$w1" in \
  ''|//*|+incdir+*) ;; -f) ib_f "$$w2" ;; *) echo "$$w1" ;; esac; done < "$$1"; }
export VERILOG_FILES := $(filter-out rtl/common/tech/%, \
  $(shell cd $(IB_ROOT) && $(IB_EXPAND_F); ib_f rtl/top.f))
export VERILOG_FILES := $(addprefix $(IB_ROOT)/,$(VERILOG_FILES))
export VERILOG_INCLUDE_DIRS = $(IB_ROOT)/rtl/pkg
export VERILOG_DEFINES      = $(if $(filter channel,$(IB_CFG)),-DIB_CFG_CHANNEL,)
export SDC_FILE             = $(IB_ROOT)/syn/$(if $(IB_UNIT),ib_unit,ib_top).sdc

# Synthesis: slang frontend, flat. The flow runs its own ABC mapping against the liberty files
# after `synth`, so the generic ABC pass inside `synth` is skipped (-noabc). An empty
# ADDER_MAP_FILE keeps the flow's Kogge-Stone carry mapping instead of full-adder cell chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Corners: synthesis maps against the slow corner (WC); timing is reported at WC and BC.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros instanced through ib_ram_sp (see ib_tech_pkg). TCM banks: 32 of
# fakeram7_2048x39 in ftl (128 KiB ITCM and DTCM), 16 of fakeram_256x64 in channel (8 KiB each).
# I-cache (two tag RAM copies and two data halves per way): 8 of fakeram7_256x32 and 32 of
# fakeram7_256x34 in ftl, 20 of fakeram7_64x28 in channel (flop tags). D-cache (one tag RAM per
# way, one data RAM per way and 32-bit half): 4 of fakeram7_256x32 and 32 of fakeram_256x64 in
# ftl, 4 of fakeram_256x64 in channel (flop tags). Trace buffer: 1 fakeram7_2048x39 in ftl (8 KiB,
# 7 bits unused), 1 fakeram7_256x32 in channel (1 KiB). Totals (make elab, "RAM macros
# instanced"): ftl 33 fakeram7_2048x39, 12 fakeram7_256x32, 32 fakeram7_256x34, 32
# fakeram_256x64; channel 20 fakeram_256x64, 20 fakeram7_64x28, 1 fakeram7_256x32. The one
# ib_clock_gate (core clock, ib_core_clk_ctl) maps to the platform's standard cell
# ICGx1_ASAP7_75t_R: no macro.
IB_MACROS_ftl     = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram_256x64
IB_MACROS_channel = fakeram_256x64 fakeram7_64x28 fakeram7_256x32
export ADDITIONAL_LEFS  = $(foreach m,$(IB_MACROS_$(IB_CFG)),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(IB_MACROS_$(IB_CFG)),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2

# Floorplan and placement (make pnr, channel).
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
# Hold repair (clock tree and global routing stages) aims at 5 ps of hold slack, not 0: the
# parasitics of detailed routing come after it and took a repaired reset removal path of
# ib_dev_bridge from 0 to -1.9 ps at WC (20 ps asked for more hold buffers than the repair may
# insert in that unit). The constraints are not changed by it.
export HOLD_SLACK_MARGIN = 5

# Die size of a unit (make pnr): its pins go on the die edge, on the M4 (left, right) and M5
# (top, bottom) tracks of 48 nm pitch, one pin per two tracks at the closest (96 nm). Rule: the
# die perimeter holds twice that per pin, IB_PIN_EDGE = 0.192 um, so that the placer can put
# each pin near its logic. The core from CORE_UTILIZATION is a square of side
# s = sqrt(area / utilization); the margin between core and die (CORE_MARGIN, flow default
# 1 um) grows to (pins * IB_PIN_EDGE / 4 - s) / 2 when the core's own perimeter is too short.
# Pins and area: the unit's port bits and chip area in Yosys' statistics (synth_stat.txt), read
# when the floorplan step starts (the flow runs each step in its own make); before synthesis the
# file does not exist yet and the default stands.
IB_PIN_EDGE := 0.192
ifneq ($(IB_UNIT),)
  IB_UNIT_STAT := $(WORK_HOME)/reports/$(PLATFORM)/$(DESIGN_NICKNAME)/$(or \
                  $(FLOW_VARIANT),base)/synth_stat.txt
  ifneq ($(wildcard $(IB_UNIT_STAT)),)
    IB_CORE_MARGIN := $(shell awk -v top=$(IB_UNIT) -v edge=$(IB_PIN_EDGE) \
      -v util=$(CORE_UTILIZATION) ' \
      $$1 == "===" { in_top = $$2 == top } \
      in_top && $$3 == "port" && $$4 == "bits" { pins = $$1 } \
      $$1 == "Chip" && $$4 == "module" { n = $$5; gsub(/[^A-Za-z0-9_]/, "", n); \
        if (n == top) area = $$NF } \
      END { if (area <= 0 || pins <= 0) { print "error"; exit } \
        s = sqrt(area / (util / 100)); m = (pins * edge / 4 - s) / 2; \
        printf "%.2f\n", (m > 1 ? m : 1) }' $(IB_UNIT_STAT) 2>/dev/null)
    ifeq ($(filter-out error,$(IB_CORE_MARGIN)),)
      $(error syn/config.mk: no port bits or chip area of $(IB_UNIT) in $(IB_UNIT_STAT))
    endif
    export CORE_MARGIN := $(IB_CORE_MARGIN)
  endif
endif
