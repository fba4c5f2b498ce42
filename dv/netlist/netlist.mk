# Netlist tests of channel (Icarus on the synthesized netlist; not in make test and not in CI),
# included by the top-level Makefile after syn/synth.mk.
#   make netlist-xcheck  reset from the unknown start (no initialization): every control output
#                        of the top and every RAM macro control known in each cycle after reset
#   make netlist-test    program NL_PROG (default isa_alu, built by dv/sw.mk for channel) loaded
#                        into the TCMs through the AXI slave port, run from the ITCM; passes on
#                        its own self-check (exit code 0 in tohost)
#   NL_TOP=ib_top_ls     netlist-xcheck on the split-lock top (NL_LS_LOCK=1 lock mode, 0 split)
# The netlist is the flow's synthesis of the top (syn/config.mk, configuration channel; for
# ib_top_ls as the flow's top through IB_UNIT): $(SYN_WORK)/results/asap7/<top>_channel/base/
# 1_2_yosys.v, made or brought up to date by the flow's synth step (as make synth IB_CFG=channel
# does, about an hour and several GB for ib_top), never committed. Simulation with the
# platform's standard-cell models (verilog/stdcell *RVT*.v, empty.v) and the RAM models of
# dv/netlist. Outputs in $(BUILD_DIR)/netlist.

NL_TOP     ?= ib_top
NL_PROG    ?= isa_alu
NL_LS_LOCK ?= 1
NL_DIR     := $(abspath $(BUILD_DIR))/netlist
NL_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NL_TB      := dv/netlist/ib_nl_tb.sv dv/netlist/fakeram_256x64.sv dv/netlist/fakeram7_64x28.sv \
              dv/netlist/fakeram7_256x32.sv
NL_TB_DEPS := $(NL_TB) $(wildcard dv/netlist/*.svh)
NL_NETLIST  = $(SYN_WORK)/results/asap7/$(NL_TOP)_channel/base/1_2_yosys.v
NL_VVP      = $(NL_DIR)/$(NL_TOP).vvp
NL_SW       = $(TB_SW_DIR)/channel/$(NL_PROG)
nl_unit     = $(if $(filter ib_top,$(NL_TOP)),,IB_UNIT=$(NL_TOP))
nl_defines  = $(if $(filter ib_top_ls,$(NL_TOP)),-DIB_NL_TOP_LS,)

ifeq ($(filter ib_top ib_top_ls,$(NL_TOP)),)
  $(error dv/netlist/netlist.mk: NL_TOP must be ib_top or ib_top_ls, not '$(NL_TOP)')
endif

.PHONY: netlist-xcheck netlist-test netlist-synth

# The flow's synthesis step is its own judge of what is out of date.
netlist-synth: syn-check-flow
	$(call syn_orfs,channel,synth $(nl_unit))
	@test -s $(NL_NETLIST) || { echo "netlist: $(NL_NETLIST) missing"; exit 1; }

$(NL_VVP): netlist-synth $(NL_TB_DEPS)
	@command -v iverilog >/dev/null || { echo "netlist: iverilog not found"; exit 1; }
	@test -n "$(strip $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v))" \
	  || { echo "netlist: no cell models in FLOW_HOME"; exit 1; }
	@mkdir -p $(NL_DIR)
	iverilog -g2012 $(nl_defines) -Idv/netlist -s ib_nl_tb -o $@ $(NL_TB) $(NL_CELLS) \
	  $(NL_NETLIST) > $(NL_DIR)/$(NL_TOP)-build.log 2>&1 \
	  || { tail -20 $(NL_DIR)/$(NL_TOP)-build.log; exit 1; }

netlist-xcheck: $(NL_VVP)
	vvp -n $(NL_VVP) +XCHECK +LS_LOCK=$(NL_LS_LOCK) > $(NL_DIR)/$(NL_TOP)-xcheck.log 2>&1 \
	  || { tail -30 $(NL_DIR)/$(NL_TOP)-xcheck.log; exit 1; }
	@tail -3 $(NL_DIR)/$(NL_TOP)-xcheck.log
	@grep -q '^PASS netlist-xcheck' $(NL_DIR)/$(NL_TOP)-xcheck.log

netlist-test: $(NL_VVP) $(NL_SW).vmem
	@test "$(NL_TOP)" = ib_top || { echo "netlist-test: ib_top only"; exit 1; }
	vvp -n $(NL_VVP) +PROG=$(NL_SW).vmem \
	  +START=$$(awk '$$3 == "_start" { print $$1 }' $(NL_SW).sym) \
	  +TOHOST=$$(awk '$$3 == "tohost" { print $$1 }' $(NL_SW).sym) \
	  > $(NL_DIR)/$(NL_TOP)-$(NL_PROG).log 2>&1 \
	  || { tail -30 $(NL_DIR)/$(NL_TOP)-$(NL_PROG).log; exit 1; }
	@tail -4 $(NL_DIR)/$(NL_TOP)-$(NL_PROG).log
	@grep -q '^PASS netlist-test' $(NL_DIR)/$(NL_TOP)-$(NL_PROG).log
