# Unit benches of the FP unit (dv/fpu). Include from the top-level Makefile, or run alone from
# the repository root: make -f dv/model/model.mk -f dv/fpu/fpu.mk test-fpu
#   test-fpu  builds and runs tb_fpu (ib_fpu against the reference model's RV32F arithmetic,
#             FPU_OPS checked operations per seed, FPU_SEEDS) and tb_fpu_regfile (ib_fpu_regfile
#             against an array model), ftl only: channel has no FPU. Also checks that ib_fpu and
#             ib_fpu_regfile refuse to elaborate in channel (HasFpu off). Fails unless every run
#             exits 0 and prints its PASS line, and unless every bin of tb_fpu's covergroup
#             was hit in each run (data $(FPU_BUILD_DIR)/cov_seed<N>.dat, summary of the last
#             run in cov.txt).
# FPU_BUILD_DIR: build folder (default build/fpu).

FPU_BUILD_DIR ?= build/fpu
VERILATOR ?= verilator
PYTHON ?= python3
FPU_SEEDS ?= 1
FPU_OPS ?= 1000000
FPU_JOBS ?= $(shell nproc)

FPU_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
              -Wno-fatal -Wno-ZERODLY -j $(FPU_JOBS) -Idv/fpu
FPU_RUNFLAGS := +verilator+rand+reset+2
FPU_RTL_FILES := $(shell sed -e '/^\/\//d' -e '/^+/d' -e '/^-f/d' rtl/fpu_unit.f rtl/fpu.f)
FPU_TB_FILES := $(MODEL_FP_PKG) dv/fpu/ib_fpu_if.sv dv/fpu/ib_fpu_tb_pkg.sv \
                $(wildcard dv/fpu/*.svh) dv/fpu/tb_fpu.sv

.PHONY: test-fpu test-fpu-refuse

$(FPU_BUILD_DIR)/tb_fpu/tb_fpu: rtl/fpu_unit.f rtl/fpu.f $(FPU_RTL_FILES) $(FPU_TB_FILES) \
                                $(MODEL_FP_SRCS) $(MODEL_DIR)/ib_ref_fp.h dv/fpu/fpu.mk
	@test -n "$(MODEL_FP_SRCS)" || { echo "fpu: the reference model (model.mk) is missing"; exit 1; }
	@mkdir -p $(FPU_BUILD_DIR)/tb_fpu
	$(VERILATOR) $(FPU_VFLAGS) --coverage-user -Mdir $(FPU_BUILD_DIR)/tb_fpu -o tb_fpu \
	  -CFLAGS -I$(abspath $(MODEL_INC)) -f rtl/fpu_unit.f \
	  $(filter-out $(wildcard dv/fpu/*.svh),$(FPU_TB_FILES)) $(abspath $(MODEL_FP_SRCS)) \
	  --top-module tb_fpu > $(FPU_BUILD_DIR)/tb_fpu/build.log 2>&1 \
	  || { tail -40 $(FPU_BUILD_DIR)/tb_fpu/build.log; exit 1; }

$(FPU_BUILD_DIR)/regfile/tb_fpu_regfile: rtl/fpu_unit.f rtl/fpu.f $(FPU_RTL_FILES) \
                                         dv/fpu/tb_fpu_regfile.sv dv/fpu/fpu.mk
	@mkdir -p $(FPU_BUILD_DIR)/regfile
	$(VERILATOR) $(FPU_VFLAGS) -Mdir $(FPU_BUILD_DIR)/regfile -o tb_fpu_regfile \
	  -f rtl/fpu_unit.f dv/fpu/tb_fpu_regfile.sv --top-module tb_fpu_regfile \
	  > $(FPU_BUILD_DIR)/regfile/build.log 2>&1 \
	  || { tail -40 $(FPU_BUILD_DIR)/regfile/build.log; exit 1; }

# Channel (HasFpu off): elaboration of each unit must stop with its configuration error.
test-fpu-refuse:
	@mkdir -p $(FPU_BUILD_DIR)
	@fail=0; for t in ib_fpu ib_fpu_regfile; do \
	  log=$(FPU_BUILD_DIR)/refuse_$$t.log; \
	  if $(VERILATOR) --lint-only +define+IB_CFG_CHANNEL -f rtl/fpu_unit.f --top-module $$t \
	       > $$log 2>&1; then \
	    echo "FAIL fpu refuse: $$t elaborates in channel (HasFpu off)"; fail=1; \
	  elif grep -q "has no FPU" $$log; then \
	    echo "PASS fpu refuse $$t (channel: configuration error)"; \
	  else \
	    echo "FAIL fpu refuse: $$t failed in channel without its configuration error: $$log"; \
	    fail=1; \
	  fi; \
	done; exit $$fail

test-fpu: $(FPU_BUILD_DIR)/tb_fpu/tb_fpu $(FPU_BUILD_DIR)/regfile/tb_fpu_regfile test-fpu-refuse
	@fail=0; \
	log=$(FPU_BUILD_DIR)/regfile/run.log; \
	$(FPU_BUILD_DIR)/regfile/tb_fpu_regfile $(FPU_RUNFLAGS) +verilator+seed+1 > $$log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q '^PASS fpu_regfile' $$log; then grep '^PASS fpu_regfile' $$log; \
	else echo "FAIL fpu_regfile (exit $$rc): see $$log"; grep -m3 -E 'FAIL|Error' $$log; fail=1; fi; \
	for s in $(FPU_SEEDS); do \
	  log=$(FPU_BUILD_DIR)/run_seed$$s.log; \
	  start=$$(date +%s); \
	  $(FPU_BUILD_DIR)/tb_fpu/tb_fpu $(FPU_RUNFLAGS) +verilator+seed+$$s +ops=$(FPU_OPS) \
	    +verilator+coverage+file+$(FPU_BUILD_DIR)/cov_seed$$s.dat > $$log 2>&1; rc=$$?; \
	  echo "fpu seed $$s: $$(( $$(date +%s) - start )) s"; \
	  grep -E '^fpu: ' $$log | sed -e "s/^/[seed $$s] /"; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS fpu' $$log; then \
	    echo "PASS fpu (seed $$s)"; \
	  else \
	    echo "FAIL fpu seed $$s (exit $$rc): see $$log"; grep -m5 -E 'FAIL|Error' $$log; fail=1; \
	  fi; \
	  if $(PYTHON) dv/scripts/ib_cov_report.py --check fpu $(FPU_BUILD_DIR)/cov_seed$$s.dat \
	       > $(FPU_BUILD_DIR)/cov.txt 2>&1; then \
	    echo "PASS fpu coverage (seed $$s): $$(grep -E '^  total:' $(FPU_BUILD_DIR)/cov.txt)"; \
	  else \
	    echo "FAIL fpu coverage (seed $$s): $$(tail -1 $(FPU_BUILD_DIR)/cov.txt)"; fail=1; \
	  fi; \
	done; \
	exit $$fail
