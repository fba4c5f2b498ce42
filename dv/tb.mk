# tb.mk: top-level testbench of ib_top (dv/tb, agents, env, tests) under Verilator.
# Include from the top-level Makefile (paths relative to the repository root).
#   make test-top            every top-level test, both configurations, the Spike trace
#                            comparison and the agent self-test; prints PASS/FAIL per test and
#                            "N passed, M failed"
#   make test-top-ftl        one configuration (also test-top-channel)
#   make tb-ftl              build the simulator only (also tb-channel)
#   make test-top-ftl-<test> one test (names in TB_TESTS), e.g. test-top-ftl-rand
#   make cov-top             coverage report of the last run (covergroups, per configuration)
# test-top also checks, per configuration, that every cover point of the test plan (every bin of
# the covergroups, except the bins marked illegal or ignored) was hit by the run.
# Every test runs with a fixed seed, +verilator+rand+reset+2 (random initial state) and its own
# cycle watchdog; a test that cannot run (missing tool, program, model) fails.

TB_BUILD    ?= $(or $(BUILD_DIR),build)/tb
TB_CONFIGS  := ftl channel
TB_JOBS     ?= $(shell nproc 2>/dev/null || echo 2)
VERILATOR   ?= verilator
SPIKE       ?= spike
PYTHON      ?= python3

include dv/sw.mk
ifndef MODEL_DPI_SRCS
-include dv/model/model.mk
endif

TB_SRCS := $(shell sed -n 's/^\(dv\/.*\.sv\)$$/\1/p' dv/tb/ib_tb.f) \
           $(wildcard dv/*/*.sv dv/*/*.svh dv/agents/*/*.sv)
# C++ at -O1 (OPT_FAST): the simulations run as fast as at -O2 and the build takes about a quarter
# less CPU. Verilator's run-once code (constructors, initial blocks, the registration of every
# line coverage point: one function of over 13,000 lines) is compiled at -O0 (OPT_SLOW): at -O1
# that one file took 13 of the build's 13.5 minutes; at -O0 it takes under half a minute. The
# levels go through OPT_FAST and OPT_SLOW, not CFLAGS, which come after them and would win.
# The mutants stage builds one testbench per planted fault with TB_COPT=-O0 and TB_COVERAGE empty
# (no coverage instrumentation): such a build takes a fraction of the CPU time.
TB_COPT     ?= -O1
TB_COVERAGE ?= --coverage-user --coverage-line
TB_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
             $(TB_COVERAGE) \
             --top-module ib_tb -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
             --build-jobs $(TB_JOBS) -O2 -MAKEFLAGS OPT_FAST=$(TB_COPT) -MAKEFLAGS OPT_SLOW=-O0 \
             -CFLAGS "-std=c++17 -I$(abspath $(MODEL_INC))"

# The FP retirement fields and completion records (ib_retire_t frd_we .. fflags, ib_fp_done_t)
# are observed where ib_pkg defines them; without them the testbench gives the reference model no
# FP unit.
TB_FP_IFACE := $(shell grep -q 'ib_fp_done_t' rtl/pkg/ib_pkg.sv 2>/dev/null && echo +define+IB_TB_FP_IFACE)
tb_cfg_define = $(if $(filter channel,$(1)),+define+IB_CFG_CHANNEL,) $(TB_FP_IFACE)

# Tests: name[:program]. "prog:<p>" runs program p; "axi_load:<p>" loads p through the slave
# port first. The Spike comparison uses the traces of the prog runs (ftl). Programs that need
# their test class (DMA or peripheral timing set per access) run only under it.
TB_CLASS_PROGS := periph_timeout lr_sc_dma irq_lat ecc scrub fault_periph fault_log fault_rwdt \
                  fault_wdt fault_tcm dc_maint dc_evict dc_resv dc_perf dc_err dc_ftl_kernel \
                  dc_envcfg dc_ecc dc_wbb dc_fill dc_ecc_ops dc_err_resp fault_axi_d \
                  fault_inject fault_axi_i fault_rwdt_wfi fault_inj_dc dbg_absreg dbg_absmem \
                  dbg_trig dbg_run trace_mix trace_local
TB_CLASS_PROGS += fault_multi scrub_starve dma_hold
TB_CLASS_PROGS += dc_clean_dma dc_fence_wr dc_wb_stream
TB_CLASS_PROGS += dc_fence_local
# Exclusive accesses of the AXI slave port racing core stores and SC (slave traffic set per test).
TB_CLASS_PROGS += excl_race excl_sc excl_mem excl_err pma
# ls_selftest reads the lockstep page: it runs in the lockstep build only (TB_LS_TESTS).
TB_CLASS_PROGS += ls_selftest
# FP programs that need the FP unit run in ftl only (TB_FTL_TESTS); fp_off runs in both.
TB_CLASS_PROGS += fp_tput fp_dbgreg
# Atomics on the DTCM under interrupts and DMA (programs of atomic_irq: LR/SC and AMO).
TB_CLASS_PROGS += lrsc_irq amo_irq
# Loads and stores whose base is in a TCM and whose address leaves it.
TB_CLASS_PROGS += tcm_edge
# Interrupt latency behind D-cache sequences; FENCE.I under an interrupt load.
TB_CLASS_PROGS += irq_dc irq_dc_load irq_dc_x
# FENCE.I forward progress under interrupts; under handlers that store to cacheable memory.
TB_CLASS_PROGS += irq_fencei irq_dc_fencei
# An AMO interrupted at every read it starts, by handlers that evict its line or use the
# uncached path.
TB_CLASS_PROGS += irq_amo_evict irq_amo_nc
# Fetch and trace: prediction state from power-up (ras_calls, under ras_reset: it pulses an
# interrupt source) and the trace input FIFO's throughput (trace_call, trace_addi, under
# trace_tput).
TB_CLASS_PROGS += ras_calls trace_call trace_addi
# Forward progress and order probes (programs of the tests of the same names).
TB_CLASS_PROGS += irq_amo_flush irq_walk_wide irq_cbo_dirty irq_amo_ncst dbg_absord
# Completion of abstract memory writes against the data master's B and refill (dbg_absdone).
TB_CLASS_PROGS += dbg_absdone
# A slave-port write at every cycle around an SC (lr_sc_dma_sweep); an AMO or SC with .rl behind
# a store not yet performed (amo_rl_order).
TB_CLASS_PROGS += lr_sc_dma_sweep amo_rl_order
TB_FP_PROGS := $(filter-out fp_off $(TB_CLASS_PROGS),$(filter fp_%,$(TB_PROGS)))
TB_PROG_TESTS := $(addprefix prog:,$(filter-out $(TB_CLASS_PROGS) $(TB_FP_PROGS),$(TB_PROGS)))
# D-cache, uncached and device paths, AXI4 data master (programs dc_* run under their classes).
TB_DC_TESTS := dc_rand dc_maint dc_evict dc_resv dc_perf dc_ftl_ipc dc_err dc_reset dc_envcfg \
               dc_ecc dc_wbb dc_fill dc_ecc_ops dc_err_resp
TB_DC_TESTS += dc_clean_dma dc_fence_wr dc_wb_stream dc_wb_stream_b20
TB_DC_TESTS += dc_fence_local
# Back-to-back dependent loads on the path between the load-store unit and the D-cache: hits,
# misses and fill-buffer answers behind each other, stores and loads of one word, loads held in
# EX by divides, flushed reads, atomics, cache-block operations; with interrupts (dc_lsu_irq).
TB_DC_TESTS += dc_lsu dc_lsu_irq
TB_TESTS ?= idle rand reset_traffic dma_tput dma_wait dma_hold branch_perf ftl_ipc pipe_perf \
            periph_timeout lr_sc_dma axi_excl axi_load:c_mix \
            rand_sys rand_pmp ecc scrub \
            irq_lat irq_rand irq_cost \
            dbg_trig_halt:c_mix dbg_trig_halt:periph \
            fault_periph fault_log fault_rwdt fault_wdt fault_tcm fault_axi_d fault_inject \
            fault_axi_i fault_rwdt_wfi fault_inj_dc \
            fault_multi scrub_starve \
            dbg_regs:calls dbg_halt:c_mix dbg_halt:periph dbg_halt:irq_nest dbg_step:traps \
            dbg_step:rvc dbg_step:irq_nest dbg_ebreak dbg_regacc dbg_memacc dbg_trigger \
            dbg_rand dbg_rand_c200 dbg_rand_dfast dbg_rand_trig dbg_run dbg_timeout:calls \
            dbg_timeout_c200:calls dbg_timeout_dfast:calls \
            dbg_abs_lat:c_mix \
            $(TB_PROG_TESTS) $(TB_AXI_TESTS) $(TB_DC_TESTS) $(TB_TRACE_TESTS)
# Exclusive accesses of the AXI slave port against the reference exclusive monitor, racing the
# core (ib_excl_ref_monitor; doc/testplan.rst).
TB_TESTS += axi_excl_race axi_excl_sc
# Exclusive accesses of the data master on non-cacheable AXI memory, memory attribute regions.
TB_TESTS += axi_excl_mem axi_excl_err pma
# Atomics on the DTCM under interrupts and DMA: LR/SC and AMO increments performed once.
TB_TESTS += atomic_irq:lrsc_irq atomic_irq:amo_irq
# Loads and stores whose base register is in a TCM and whose address leaves it.
TB_TESTS += tcm_edge
# Interrupt latency behind D-cache sequences (requirement 3); a FENCE.I behind dirty lines
# completes under an interrupt 20 cycles after each handler's return.
TB_TESTS += irq_dc_lat irq_dc_load
# FENCE.I forward progress under interrupts, and under handlers that make a line dirty at every
# take (bound per round from the D-cache and irq chapters).
TB_TESTS += irq_fencei irq_dc_fencei
# An AMO interrupted at every read it starts (its line's refill, its exclusive read), with
# handlers that would undo the read: it completes at its first execution after the handler.
TB_TESTS += irq_amo_evict irq_amo_nc
# Fetch and trace: prediction state from a random power-up with the instruction master's reads
# held to the image's lines (four seeds: the seed is the test name's), trace throughput at the
# reset settings and at TRSYNC.PERIOD 1.
TB_TESTS += ras_reset ras_reset_s2 ras_reset_s3 ras_reset_s4 trace_tput
# Interrupt latency behind exclusive accesses on non-cacheable AXI memory (requirement 3).
TB_TESTS += irq_dc_xlat
# Forward progress under handlers that undo an operation's started work, at intervals some
# thirty times a take: an AMO and an LR/SC loop whose line the handler flushes or cleans,
# FENCE.I and the mcachectl clean-all under handlers that dirty 16 lines, cbo.clean and
# cbo.flush of a line the handler dirties, an AMO on non-cacheable memory whose word the
# handler writes; abstract memory writes followed at once by reads and by a resume (bounds in
# the tests' headers).
TB_TESTS += irq_amo_flush irq_walk_wide irq_cbo_dirty irq_amo_ncst dbg_absord
# An abstract memory write completes (BUSY falls) only once its store is performed: after the B
# of an uncached posted store, after the last R beat of a missing line's refill.
TB_TESTS += dbg_absdone
# A slave-port write into the reserved DTCM granule (and into the next one) at every cycle from
# before to after the SC's write, the SC's result from the order of the two; an AMO or SC with
# .rl on the DTCM behind a store held in an MSHR or waiting for its B, its word read through the
# slave port meanwhile.
TB_TESTS += lr_sc_dma_sweep amo_rl_order
# Instruction trace (decoder and checks of dv/model/ib_trace_*, doc/trace.rst).
TB_TRACE_TESTS := trace_prog:ftl_kernel trace_prog:c_mix trace_prog:traps trace_prog:irq_nest \
                  trace_prog:rvc trace_prog:trace_mix axi-trace_prog:trace_mix trace_rand \
                  trace_irq trace_dbg:c_mix trace_filter:trace_mix trace_ovf:trace_mix \
                  trace_local:trace_local trace_ctrl:c_mix trace_ftl_ipc
# Tests with their code in AXI memory (prefix "axi-": the programs of the <cfg>-axi layout of
# dv/sw.mk, fetched through the I-cache and the AXI instruction master).
TB_AXI_TESTS ?= axi-prog:c_mix axi-prog:ftl_kernel axi-prog:fetch_dbl axi-ftl_ipc \
                axi-branch_perf axi-ic_maint axi-ic_evict axi-ic_uncached axi-ic_err \
                axi-ic_timeout axi-ic_lat axi-ic_reset axi-ic_parity axi-ic_stale axi-ic_mlp \
                axi-ic_spec axi-ic_half ic_rand axi-prog:smepmp
# Not compared with Spike: impl_faults (AMO/LR/SC outside DTCM fault by this architecture's
# choice, Spike allows them), periph (the peripheral port's register file is a testbench model
# that Spike does not have), irq_nest and irq_fault (the interrupt controller and timer of the
# core-local block are not Spike's), pmp_mprv (MPRV acts only with mnstatus.NMIE set, and Spike
# has no Smrnmi), csr_b2b (the Smrnmi CSRs and the core-local software interrupt), local_faults
# (the core-local register block's access faults), dc_en_drain (mcachectl and DC_BASE, which
# Spike's memory map does not hold), region_cross (a core-local register and AXI memory at
# 0x8000_0000 and 0xFFFF_FFFC, which Spike's memory map does not hold) and the programs of
# TB_CLASS_PROGS (DMA and bus timing).
TB_SPIKE_PROGS ?= $(filter-out impl_faults periph irq_nest irq_fault pmp_mprv csr_b2b local_faults \
                    dc_en_drain region_cross \
                    $(TB_CLASS_PROGS) fp_%,$(TB_PROGS))
# FP programs compared with Spike with F in its ISA string (ftl traces; fp_tput measures time,
# fp_dbgreg needs the debugger).
TB_SPIKE_FP_PROGS ?= $(filter-out fp_tput fp_dbgreg,$(filter fp_%,$(TB_PROGS)))
# Programs compared with Spike with their code in AXI memory (traces of the axi-prog runs).
TB_SPIKE_AXI_PROGS ?= c_mix ftl_kernel fetch_dbl smepmp

tb_test_id   = $(subst :,-,$(1))
tb_test_axi  = $(filter axi-%,$(1))
tb_test_name = $(patsubst axi-%,%,$(word 1,$(subst :, ,$(1))))
tb_test_prog = $(word 2,$(subst :, ,$(1)))
tb_test_sw   = $(1)$(if $(call tb_test_axi,$(2)),-axi)

# $(1) config
define tb_cfg_rules
TB_SIM_$(1) := $(TB_BUILD)/$(1)/obj/Vib_tb

$$(TB_SIM_$(1)): $(TB_SRCS) $(MODEL_DPI_SRCS) $(MODEL_DPI_PKG) $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f') dv/tb.mk
	@test -n "$(MODEL_DPI_SRCS)" || { echo "tb: the reference model (dv/model/model.mk) is missing"; exit 1; }
	@mkdir -p $(TB_BUILD)/$(1)
	$(VERILATOR) $(TB_VFLAGS) $(call tb_cfg_define,$(1)) -Mdir $(TB_BUILD)/$(1)/obj \
	  -f rtl/top.f $(MODEL_DPI_PKG) -f dv/tb/ib_tb.f $(abspath $(MODEL_DPI_SRCS)) \
	  > $(TB_BUILD)/$(1)/build.log 2>&1 || { tail -40 $(TB_BUILD)/$(1)/build.log; exit 1; }

.PHONY: tb-$(1) test-top-$(1)
tb-$(1): $$(TB_SIM_$(1))

test-top-$(1): $(foreach t,$(TB_TESTS_$(1)),test-top-$(1)-$(call tb_test_id,$(t)))

# Cover points: every bin of the test plan's covergroups hit over this configuration's run.
.PHONY: test-top-cov-$(1)
test-top-cov-$(1): test-top-$(1)
	@rm -f $(TB_BUILD)/$(1)/cov.result
	@if $(PYTHON) dv/scripts/ib_cov_report.py --check $(1) \
	     $(foreach t,$(TB_TESTS_$(1)),$(TB_BUILD)/$(1)/cov/$(call tb_test_id,$(t)).dat) \
	     > $(TB_BUILD)/$(1)/cov.txt 2>&1; then \
	  echo "PASS $(1) coverage" | tee $(TB_BUILD)/$(1)/cov.result; \
	else \
	  echo "FAIL $(1) coverage: $$$$(tail -1 $(TB_BUILD)/$(1)/cov.txt)" \
	    | tee $(TB_BUILD)/$(1)/cov.result; \
	fi
endef

# $(1) config, $(2) test spec
define tb_test_rules
.PHONY: test-top-$(1)-$(call tb_test_id,$(2))
test-top-$(1)-$(call tb_test_id,$(2)): $$(TB_SIM_$(1)) sw-$(call tb_test_sw,$(1),$(2))
	@mkdir -p $(TB_BUILD)/$(1)/logs $(TB_BUILD)/$(1)/cov $(TB_BUILD)/$(1)/trace
	@rm -f $(TB_BUILD)/$(1)/logs/$(call tb_test_id,$(2)).result $(TB_BUILD)/$(1)/cov/$(call tb_test_id,$(2)).dat
	@cd $(TB_BUILD)/$(1) && seed=$$$$(echo $(call tb_test_id,$(2)) | cksum | cut -c1-6) && \
	  timeout 900 ./obj/Vib_tb +TEST=$(call tb_test_name,$(2)) \
	  $(if $(call tb_test_prog,$(2)),+PROG=$(call tb_test_prog,$(2))) \
	  $(if $(filter prog,$(call tb_test_name,$(2))),+TRACE=trace/$(if $(call tb_test_axi,$(2)),axi-)$(call tb_test_prog,$(2)).trace) \
	  +SW_DIR=$(abspath $(TB_SW_DIR))/$(call tb_test_sw,$(1),$(2)) \
	  +verilator+seed+$$$$seed +verilator+rand+reset+2 \
	  +verilator+coverage+file+cov/$(call tb_test_id,$(2)).dat \
	  > logs/$(call tb_test_id,$(2)).log 2>&1; rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q '^PASS ' logs/$(call tb_test_id,$(2)).log; then \
	    echo "PASS $(1) $(call tb_test_id,$(2))" | tee logs/$(call tb_test_id,$(2)).result; \
	  else \
	    reason=$$$$(grep -m1 -E '^FAIL |%Error|%Fatal|Assertion failed' logs/$(call tb_test_id,$(2)).log | cut -c1-200); \
	    echo "FAIL $(1) $(call tb_test_id,$(2)): rc $$$$rc $$$$reason" | tee logs/$(call tb_test_id,$(2)).result; \
	  fi
endef

# Tests of one configuration only: the FP tests need the FP unit (ftl; channel has none).
TB_FTL_TESTS ?= $(addprefix prog:,$(TB_FP_PROGS)) fp_rand fp_irq fp_tput:fp_tput dbg_fpreg:fp_dbgreg
TB_CHANNEL_TESTS ?=
TB_TESTS_ftl := $(TB_TESTS) $(TB_FTL_TESTS)
TB_TESTS_channel := $(TB_TESTS) $(TB_CHANNEL_TESTS)

$(foreach c,$(TB_CONFIGS),$(eval $(call tb_cfg_rules,$(c))))
$(foreach c,$(TB_CONFIGS),$(foreach t,$(TB_TESTS_$(c)),$(eval $(call tb_test_rules,$(c),$(t)))))

# Agent self-test: the DMA master against the AXI memory-model slave, 64- and 32-bit buses.
TB_AGENT_SRCS := rtl/pkg/ib_isa_pkg.sv rtl/pkg/ib_pkg.sv dv/tb/ib_clk_rst_if.sv dv/tb/ib_axi_if.sv \
                 dv/tb/ib_axi_sva.sv dv/agents/axi/ib_axi_pkg.sv dv/agents/axi_mem/ib_axi_mem_pkg.sv \
                 dv/agents/axi_dma/ib_axi_dma_pkg.sv dv/tb/ib_agent_tb.sv
TB_AGENT_SIM := $(TB_BUILD)/agents/obj/Vib_agent_tb

$(TB_AGENT_SIM): $(TB_AGENT_SRCS) $(wildcard dv/agents/*/*.sv) dv/tb.mk
	@mkdir -p $(TB_BUILD)/agents
	$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique \
	  --top-module ib_agent_tb -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
	  --build-jobs $(TB_JOBS) -Mdir $(TB_BUILD)/agents/obj +incdir+rtl/pkg +incdir+dv/agents/axi \
	  +incdir+dv/agents/axi_mem +incdir+dv/agents/axi_dma $(TB_AGENT_SRCS) \
	  > $(TB_BUILD)/agents/build.log 2>&1 || { tail -40 $(TB_BUILD)/agents/build.log; exit 1; }

.PHONY: test-top-agents
test-top-agents: $(TB_AGENT_SIM)
	@for b in 8 4; do \
	  rm -f $(TB_BUILD)/agents/bus$$b.result; \
	  timeout 300 $(TB_AGENT_SIM) +BUS_BYTES=$$b +verilator+rand+reset+2 +verilator+seed+11 \
	    > $(TB_BUILD)/agents/bus$$b.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS agents' $(TB_BUILD)/agents/bus$$b.log; then \
	    echo "PASS agents bus$$b" | tee $(TB_BUILD)/agents/bus$$b.result; \
	  else \
	    echo "FAIL agents bus$$b: rc $$rc $$(grep -m1 -E '^FAIL|%Error' $(TB_BUILD)/agents/bus$$b.log)" \
	      | tee $(TB_BUILD)/agents/bus$$b.result; \
	  fi; \
	done

# Spike comparison (ftl images, the same ELF files the core ran; the axi-layout programs with
# AXI memory in Spike's memory map). Smepmp gives Spike mseccfg and the MML, MMWP and RLB rules.
TB_SPIKE_ISA := rv32imac_zicntr_zihpm_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom_smepmp
# The FP programs (ftl, HasFpu): the same with F.
TB_SPIKE_FP_ISA := rv32imafc_zicntr_zihpm_zba_zbb_zbs_zbkb_zicond_zicsr_zifencei_zicbom_smepmp
.PHONY: test-top-spike
test-top-spike: test-top-ftl
	@mkdir -p $(TB_BUILD)/spike
	@rm -f $(TB_BUILD)/spike/*.result
	@for p in $(TB_SPIKE_PROGS); do \
	  if ! command -v $(SPIKE) >/dev/null; then \
	    echo "FAIL spike $$p: $(SPIKE) not found" | tee $(TB_BUILD)/spike/$$p.result; continue; fi; \
	  timeout 300 $(SPIKE) --isa=$(TB_SPIKE_ISA) --priv=mu -m0x2000:0x1e000,0x10001000:0x1f000 \
	    --log-commits --log=$(TB_BUILD)/spike/$$p.log $(TB_SW_DIR)/ftl/$$p.elf \
	    > $(TB_BUILD)/spike/$$p.out 2>&1; \
	  if $(PYTHON) dv/scripts/ib_spike_cmp.py $(TB_BUILD)/spike/$$p.log \
	       $(TB_BUILD)/ftl/trace/$$p.trace $(TB_SW_DIR)/ftl/$$p.sym \
	       > $(TB_BUILD)/spike/$$p.cmp 2>&1; then \
	    echo "PASS spike $$p" | tee $(TB_BUILD)/spike/$$p.result; \
	  else \
	    echo "FAIL spike $$p: $$(tail -1 $(TB_BUILD)/spike/$$p.cmp)" | tee $(TB_BUILD)/spike/$$p.result; \
	  fi; \
	done
	@for p in $(TB_SPIKE_FP_PROGS); do \
	  if ! command -v $(SPIKE) >/dev/null; then \
	    echo "FAIL spike $$p: $(SPIKE) not found" | tee $(TB_BUILD)/spike/$$p.result; continue; fi; \
	  timeout 300 $(SPIKE) --isa=$(TB_SPIKE_FP_ISA) --priv=mu -m0x2000:0x1e000,0x10001000:0x1f000 \
	    --log-commits --log=$(TB_BUILD)/spike/$$p.log $(TB_SW_DIR)/ftl/$$p.elf \
	    > $(TB_BUILD)/spike/$$p.out 2>&1; \
	  if $(PYTHON) dv/scripts/ib_spike_cmp.py $(TB_BUILD)/spike/$$p.log \
	       $(TB_BUILD)/ftl/trace/$$p.trace $(TB_SW_DIR)/ftl/$$p.sym \
	       > $(TB_BUILD)/spike/$$p.cmp 2>&1; then \
	    echo "PASS spike $$p" | tee $(TB_BUILD)/spike/$$p.result; \
	  else \
	    echo "FAIL spike $$p: $$(tail -1 $(TB_BUILD)/spike/$$p.cmp)" | tee $(TB_BUILD)/spike/$$p.result; \
	  fi; \
	done
	@for p in $(TB_SPIKE_AXI_PROGS); do \
	  if ! command -v $(SPIKE) >/dev/null; then \
	    echo "FAIL spike axi-$$p: $(SPIKE) not found" | tee $(TB_BUILD)/spike/axi-$$p.result; continue; fi; \
	  timeout 300 $(SPIKE) --isa=$(TB_SPIKE_ISA) --priv=mu -m0x10001000:0x1f000,0x80000000:0x100000 \
	    --log-commits --log=$(TB_BUILD)/spike/axi-$$p.log $(TB_SW_DIR)/ftl-axi/$$p.elf \
	    > $(TB_BUILD)/spike/axi-$$p.out 2>&1; \
	  if $(PYTHON) dv/scripts/ib_spike_cmp.py $(TB_BUILD)/spike/axi-$$p.log \
	       $(TB_BUILD)/ftl/trace/axi-$$p.trace $(TB_SW_DIR)/ftl-axi/$$p.sym \
	       > $(TB_BUILD)/spike/axi-$$p.cmp 2>&1; then \
	    echo "PASS spike axi-$$p" | tee $(TB_BUILD)/spike/axi-$$p.result; \
	  else \
	    echo "FAIL spike axi-$$p: $$(tail -1 $(TB_BUILD)/spike/axi-$$p.cmp)" | tee $(TB_BUILD)/spike/axi-$$p.result; \
	  fi; \
	done

# The summary lists every expected result; a test whose result file is missing did not run and
# counts as failed.
TB_RESULTS := $(foreach c,$(TB_CONFIGS),$(foreach t,$(TB_TESTS_$(c)),\
                $(TB_BUILD)/$(c)/logs/$(call tb_test_id,$(t)).result)) \
              $(foreach c,$(TB_CONFIGS),$(TB_BUILD)/$(c)/cov.result) \
              $(foreach p,$(TB_SPIKE_PROGS),$(TB_BUILD)/spike/$(p).result) \
              $(foreach p,$(TB_SPIKE_AXI_PROGS),$(TB_BUILD)/spike/axi-$(p).result) \
              $(foreach p,$(TB_SPIKE_FP_PROGS),$(TB_BUILD)/spike/$(p).result) \
              $(TB_BUILD)/agents/bus8.result $(TB_BUILD)/agents/bus4.result

# Tests whose failure is a listed known issue (doc/known_issues.rst, a line and a reason each):
# they run and their result is printed as KNOWN-FAIL; they do not fail the suite. A known
# failing test that passes is reported so that the list is brought up to date.
# A new failing test is listed here with its line in doc/known_issues.rst (pairs: config test).
TB_KNOWN_FAIL ?=
# An SC's or AMO's exclusive write on non-cacheable AXI memory holds an interrupt until its B
# (doc/known_issues.rst).
TB_KNOWN_FAIL += ftl irq_dc_xlat channel irq_dc_xlat

.PHONY: test-top
test-top: $(foreach c,$(TB_CONFIGS),test-top-cov-$(c)) test-top-spike test-top-agents
	@rm -f $(TB_BUILD)/summary.txt
	@for f in $(TB_RESULTS); do \
	  if [ -f $$f ]; then cat $$f; else echo "FAIL $$f: did not run"; fi; \
	done > $(TB_BUILD)/summary.txt
	@known="$(TB_KNOWN_FAIL)"; set -- $$known; \
	  while [ $$# -ge 2 ]; do \
	    sed -i "s/^FAIL $$1 $$2:/KNOWN-FAIL $$1 $$2:/" $(TB_BUILD)/summary.txt; \
	    grep -q "^PASS $$1 $$2\$$" $(TB_BUILD)/summary.txt \
	      && echo "NOTE: $$1 $$2 is listed as known failing but passed"; \
	    shift 2; \
	  done
	@pass=$$(grep -c '^PASS' $(TB_BUILD)/summary.txt); fail=$$(grep -c '^FAIL' $(TB_BUILD)/summary.txt); \
	  known=$$(grep -c '^KNOWN-FAIL' $(TB_BUILD)/summary.txt); \
	  grep '^FAIL' $(TB_BUILD)/summary.txt || true; \
	  grep '^KNOWN-FAIL' $(TB_BUILD)/summary.txt | sed 's/$$/ (listed in doc\/known_issues.rst)/' || true; \
	  echo "top-level: $$pass passed, $$fail failed, $$known known failing"; test $$fail -eq 0

.PHONY: cov-top
# RTL line and branch coverage (Verilator --coverage-line) over every top-level test of both
# configurations, from the data files of the last make test: a missing file fails, except for a
# test listed in TB_KNOWN_FAIL (it may end without writing one; it is named in the report).
# Ranges that do not count are in dv/cov_exclusions.txt, each with its reason.
.PHONY: coverage
coverage:
	@mkdir -p $(TB_BUILD)/linecov
	@rm -f $(TB_BUILD)/linecov/coverage.result
	@dats=""; fail=0; set -- $(TB_KNOWN_FAIL); known=" "; \
	  while [ $$# -ge 2 ]; do known="$${known}$(TB_BUILD)/$$1/cov/$$2.dat "; shift 2; done; \
	  for f in $(foreach c,$(TB_CONFIGS),$(foreach t,$(TB_TESTS_$(c)),\
	           $(TB_BUILD)/$(c)/cov/$(call tb_test_id,$(t)).dat)); do \
	    if [ -f $$f ]; then dats="$$dats $$f"; \
	    elif [ "$${known#* $$f }" != "$$known" ]; then \
	      echo "coverage: $$f not written (known failing)"; \
	    else echo "FAIL coverage: $$f missing (make test writes it)"; fail=1; fi; \
	  done; \
	  if [ $$fail -ne 0 ]; then \
	    echo "FAIL coverage: data missing" > $(TB_BUILD)/linecov/coverage.result; exit 1; fi; \
	  verilator_coverage --write-info $(TB_BUILD)/linecov/rtl.info $$dats \
	    > $(TB_BUILD)/linecov/merge.log 2>&1 || { cat $(TB_BUILD)/linecov/merge.log; exit 1; }; \
	  $(PYTHON) dv/scripts/ib_line_cov.py dv/cov_exclusions.txt $(TB_BUILD)/linecov/rtl.info \
	    > $(TB_BUILD)/linecov/report.txt 2>&1; rc=$$?; \
	  grep -v '^  \(line\|branch\) ' $(TB_BUILD)/linecov/report.txt; \
	  echo "see $(TB_BUILD)/linecov/report.txt for every line and branch not hit"; \
	  tail -1 $(TB_BUILD)/linecov/report.txt > $(TB_BUILD)/linecov/coverage.result; exit $$rc

cov-top:
	@$(foreach c,$(TB_CONFIGS),$(PYTHON) dv/scripts/ib_cov_report.py $(c) \
	  $(foreach t,$(TB_TESTS_$(c)),$(TB_BUILD)/$(c)/cov/$(call tb_test_id,$(t)).dat);)

# Split-lock pair: the testbench top ib_tb built with IB_TB_LS runs ib_top_ls in lock mode behind
# ib_tb_ls_wrap (port set 0 on the agents). Each test of TB_LS_TESTS runs with the checks it has
# on ib_top plus ib_ls_checker (no mismatch, self-test after every reset); it passes when both
# the test's PASS line and the "LS PASS" line are printed. ls_split and ls_split_* run the pair
# in split mode (+LS_SPLIT): ls_split two programs, one per complex, each on its own
# reference-model instance; ls_split_* an existing test on each port set under its own
# environment (ib_test_ls_pair).
#   make test-ls             every lockstep test, both configurations
#   make test-ls-ftl-<test>  one test (also channel)
TB_LS_TESTS ?= idle rand irq_lat dbg_halt:c_mix dbg_regacc fault_wdt fault_rwdt dma_tput \
               axi-prog:c_mix dc_rand reset_traffic ls_inject ls_split prog:ls_selftest
# Prediction state from a random power-up in lock mode: ls_err_o low, no divergence (four
# seeds, the test name's).
TB_LS_TESTS += ras_reset ras_reset_s2 ras_reset_s3 ras_reset_s4
# Split mode, both port sets under the environment (ib_test_ls_pair): a program pair (code in ITCM,
# in AXI memory, and ITCM on port set 0 with AXI memory on port set 1), random programs,
# interrupts, DMA beside the programs, the D-cache, a core reset under traffic of one port set
# while the other runs.
TB_LS_TESTS += ls_split_prog:c_mix axi-ls_split_prog:c_mix ls_split_prog_x:c_mix ls_split_rand \
               ls_split_irq ls_split_dma ls_split_dc ls_split_reset0 ls_split_reset1
# Completion of abstract memory writes against the data master's B and refill, in lock mode.
TB_LS_TESTS += dbg_absdone

# Built without line coverage (make coverage reads the ib_top runs only), which also keeps the
# C++ build of the two complexes short.
TB_LS_VFLAGS := $(filter-out --coverage-line,$(TB_VFLAGS))

# $(1) config
define tb_ls_cfg_rules
TB_LS_SIM_$(1) := $(TB_BUILD)/ls-$(1)/obj/Vib_tb

$$(TB_LS_SIM_$(1)): $(TB_SRCS) $(MODEL_DPI_SRCS) $(MODEL_DPI_PKG) $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f') dv/tb.mk
	@mkdir -p $(TB_BUILD)/ls-$(1)
	$(VERILATOR) $(TB_LS_VFLAGS) $(call tb_cfg_define,$(1)) +define+IB_TB_LS \
	  -Mdir $(TB_BUILD)/ls-$(1)/obj -f rtl/top.f $(MODEL_DPI_PKG) -f dv/tb/ib_tb.f \
	  dv/tb/ib_tb_ls_wrap.sv dv/tb/ib_tb_ls_bind.sv dv/tb/ib_ls_checker.sv dv/tb/ib_ls_inject.sv \
	  $(abspath $(MODEL_DPI_SRCS)) \
	  > $(TB_BUILD)/ls-$(1)/build.log 2>&1 || { tail -40 $(TB_BUILD)/ls-$(1)/build.log; exit 1; }

.PHONY: tb-ls-$(1) test-ls-$(1)
tb-ls-$(1): $$(TB_LS_SIM_$(1))
test-ls-$(1): $(foreach t,$(TB_LS_TESTS),test-ls-$(1)-$(call tb_test_id,$(t)))
endef

# $(1) config, $(2) test spec
define tb_ls_test_rules
.PHONY: test-ls-$(1)-$(call tb_test_id,$(2))
test-ls-$(1)-$(call tb_test_id,$(2)): $$(TB_LS_SIM_$(1)) sw-$(call tb_test_sw,$(1),$(2)) \
  $(if $(filter ls_split_prog_x,$(call tb_test_name,$(2))),sw-$(1)-axi)
	@mkdir -p $(TB_BUILD)/ls-$(1)/logs
	@rm -f $(TB_BUILD)/ls-$(1)/logs/$(call tb_test_id,$(2)).result
	@cd $(TB_BUILD)/ls-$(1) && seed=$$$$(echo $(call tb_test_id,$(2)) | cksum | cut -c1-6) && \
	  timeout 1800 ./obj/Vib_tb +TEST=$(call tb_test_name,$(2)) \
	  $(if $(call tb_test_prog,$(2)),+PROG=$(call tb_test_prog,$(2))) \
	  $(if $(filter ls_split ls_split_%,$(call tb_test_name,$(2))),+LS_SPLIT) \
	  +SW_DIR=$(abspath $(TB_SW_DIR))/$(call tb_test_sw,$(1),$(2)) \
	  +verilator+seed+$$$$seed +verilator+rand+reset+2 \
	  > logs/$(call tb_test_id,$(2)).log 2>&1; rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q '^PASS ' logs/$(call tb_test_id,$(2)).log \
	     && grep -q '^LS PASS' logs/$(call tb_test_id,$(2)).log; then \
	    echo "PASS ls-$(1) $(call tb_test_id,$(2))" | tee logs/$(call tb_test_id,$(2)).result; \
	  else \
	    reason=$$$$(grep -m1 -E '^FAIL |^LS FAIL|%Error|%Fatal|Assertion failed' logs/$(call tb_test_id,$(2)).log | cut -c1-200); \
	    echo "FAIL ls-$(1) $(call tb_test_id,$(2)): rc $$$$rc $$$$reason" | tee logs/$(call tb_test_id,$(2)).result; \
	  fi
endef

$(foreach c,$(TB_CONFIGS),$(eval $(call tb_ls_cfg_rules,$(c))))
$(foreach c,$(TB_CONFIGS),$(foreach t,$(TB_LS_TESTS),$(eval $(call tb_ls_test_rules,$(c),$(t)))))

.PHONY: test-ls
test-ls: $(foreach c,$(TB_CONFIGS),test-ls-$(c))

# The lockstep results are part of the top-level summary (make test-top, make test).
TB_RESULTS += $(foreach c,$(TB_CONFIGS),$(foreach t,$(TB_LS_TESTS),\
                $(TB_BUILD)/ls-$(c)/logs/$(call tb_test_id,$(t)).result))
test-top: test-ls
