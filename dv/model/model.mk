# model.mk: the ISA reference model (C++17) and its unit tests.
#
# Include from the top-level Makefile (paths are relative to the directory make runs in), or run
# alone: make -f dv/model/model.mk test-model
#
# For the testbench build:
#   MODEL_DPI_SRCS  C++ sources to compile into the simulation (model plus DPI-C functions)
#   MODEL_INC       include directory of the model headers
#   MODEL_DPI_PKG   SystemVerilog packages with the DPI-C imports (compile before the testbench)
#   MODEL_FP_SRCS   the RV32F arithmetic with its DPI-C entry (FP unit bench), MODEL_FP_PKG its
#                   package
# Targets:
#   test-model      builds the unit-test binary with $(MODEL_CXX) -O2 and runs it

MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_INC := $(MODEL_DIR)
MODEL_SRCS := $(MODEL_DIR)/ib_ref.cpp \
              $(MODEL_DIR)/ib_ref_fexec.cpp \
              $(MODEL_DIR)/ib_ref_fp.cpp \
              $(MODEL_DIR)/ib_ref_exec.cpp \
              $(MODEL_DIR)/ib_ref_csr.cpp \
              $(MODEL_DIR)/ib_ref_dcache.cpp \
              $(MODEL_DIR)/ib_ref_debug.cpp \
              $(MODEL_DIR)/ib_ref_pmp.cpp \
              $(MODEL_DIR)/ib_ref_rvc.cpp
# Instruction-trace decoder, filter model and stream comparison (testbench side of the trace).
MODEL_TRACE_SRCS := $(MODEL_DIR)/ib_trace_cmp.cpp $(MODEL_DIR)/ib_trace_dec.cpp
MODEL_DPI_SRCS := $(MODEL_SRCS) $(MODEL_TRACE_SRCS) $(MODEL_DIR)/ib_ref_dpi.cpp \
                  $(MODEL_DIR)/ib_trace_dpi.cpp
MODEL_DPI_PKG := $(MODEL_DIR)/ib_ref_dpi_pkg.sv $(MODEL_DIR)/ib_trace_dpi_pkg.sv
# RV32F arithmetic (ib_ref_fp.cpp, part of MODEL_SRCS since the instruction-level model executes
# F instructions) with its DPI-C entry for the FP unit bench.
MODEL_FP_SRCS := $(MODEL_DIR)/ib_ref_fp.cpp
MODEL_FP_PKG := $(MODEL_DIR)/ib_ref_fp_dpi_pkg.sv
MODEL_HDRS := $(wildcard $(MODEL_DIR)/*.h) $(wildcard $(MODEL_DIR)/tests/*.h)
MODEL_TEST_SRCS := $(wildcard $(MODEL_DIR)/tests/*.cpp)

MODEL_BUILD ?= build/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_TEST_BIN := $(MODEL_BUILD)/ib_ref_test

.PHONY: test-model
test-model: $(MODEL_TEST_BIN)
	$(MODEL_TEST_BIN)

$(MODEL_TEST_BIN): $(MODEL_DPI_SRCS) $(MODEL_TEST_SRCS) $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_INC) -I$(MODEL_DIR)/tests \
	  $(MODEL_DPI_SRCS) $(MODEL_TEST_SRCS) -o $@
