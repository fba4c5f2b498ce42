# OpenROAD-flow-scripts settings of ib_top (make synth, make pnr).
# IB_CFG selects the configuration: ftl (synthesized and timed) or channel (placed and routed).
export PLATFORM        = asap7
export DESIGN_NAME     = ib_top
export DESIGN_NICKNAME = ib_top_$(IB_CFG)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export VERILOG_FILES      = $(IB_SYN_FILES)
export VERILOG_DEFINES    = -DSYNTHESIS $(IB_SYN_DEFINES)
export VERILOG_INCLUDE_DIRS = $(IB_ROOT)/rtl/pkg
export SDC_FILE           = $(IB_ROOT)/syn/ib_top.sdc

export CORNER      = WC
export CORNERS     = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
