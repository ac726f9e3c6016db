# Top-level testbench: two partner slices under the C++ harness

BUILD ?= build
TOP_TB_DIR := dv/top
TOP_OUT := $(BUILD)/top
TOP_DUT_minimal ?= -f rtl/sch_minimal.f
TOP_DUT_default ?= -f rtl/sch_default.f
TOP_CHECKERS ?= $(wildcard dv/checkers/*.sv)
TOP_JOBS ?= 2
TOP_TEST_JOBS ?= 2

TOP_CXX := tb_main.cpp env.cpp agent.cpp fabric.cpp axi_mem.cpp refmodel.cpp common.cpp tests.cpp tests_mirror.cpp \
  tests_mirror_modes.cpp tests_features.cpp tests_failover.cpp tests_fill_abort.cpp
TOP_CXX_PATHS := $(abspath $(addprefix $(TOP_TB_DIR)/,$(TOP_CXX)))
TOP_SV := $(TOP_TB_DIR)/tb_pair.sv $(TOP_TB_DIR)/sch_top_if_chk.sv
TOP_INCLUDES := rtl/include/sch_params.vh rtl/include/sch_msg.vh rtl/include/sch_dir.vh rtl/include/sch_regs.vh

# Minimal build at regression SF size, and a larger SF for the throughput test.
# def64 and def256 are the default build (mirroring, atomics, direct transfer) at the same two sizes.
TOP_BUILDS ?= min64 min256 def64 def256
TOP_PARAMS_min64 := -GMIRROR_EN=0 -GAMO_EN=0 -GDCT_EN=0 -GSF_SETS=64
TOP_PARAMS_min256 := -GMIRROR_EN=0 -GAMO_EN=0 -GDCT_EN=0 -GSF_SETS=256
TOP_PARAMS_def64 := -GMIRROR_EN=1 -GAMO_EN=1 -GDCT_EN=1 -GSF_SETS=64
TOP_PARAMS_def256 := -GMIRROR_EN=1 -GAMO_EN=1 -GDCT_EN=1 -GSF_SETS=256

TOP_VFLAGS := --cc --exe --build -j $(TOP_JOBS) --top-module tb_pair \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include -CFLAGS "-std=c++17 -O1 -DVL_USER_STOP -I$(abspath $(TOP_OUT)/gen) -I$(abspath $(TOP_TB_DIR))"

.PHONY: top-build top-test top-cov

$(TOP_OUT)/gen/sch_defs.h: $(TOP_TB_DIR)/gen_defs.py $(TOP_INCLUDES)
	@mkdir -p $(@D)
	python3 $(TOP_TB_DIR)/gen_defs.py $@ $(TOP_INCLUDES)

top-build: $(TOP_OUT)/gen/sch_defs.h
	@test -n "$(SIM_CXX)" || { echo "SIM_CXX is not defined by tools/tools.mk" >&2; exit 1; }
	@for build in $(TOP_BUILDS); do \
	  case $$build in \
	    min64) params="$(TOP_PARAMS_min64)"; dut="$(TOP_DUT_minimal)";; \
	    min256) params="$(TOP_PARAMS_min256)"; dut="$(TOP_DUT_minimal)";; \
	    def64) params="$(TOP_PARAMS_def64)"; dut="$(TOP_DUT_default)";; \
	    def256) params="$(TOP_PARAMS_def256)"; dut="$(TOP_DUT_default)";; \
	    *) echo "unknown testbench build $$build" >&2; exit 1;; \
	  esac; \
	  echo "building the top-level testbench ($$build)"; \
	  $(SIM_CXX) $(TOP_VFLAGS) $$params -Mdir $(TOP_OUT)/$$build -o Vtb_pair \
	    $$dut $(TOP_CHECKERS) $(TOP_SV) $(TOP_CXX_PATHS) > $(TOP_OUT)/$$build.log 2>&1 \
	    || { tail -40 $(TOP_OUT)/$$build.log; exit 1; }; \
	done

top-test:
	python3 $(TOP_TB_DIR)/run_top.py --tests $(TOP_TB_DIR)/tests.txt --out $(TOP_OUT) --jobs $(TOP_TEST_JOBS)

# Line and branch coverage of one testbench build, Verilator only. TOP_COV_BUILD picks the build
# and only that build's tests run, for example make top-cov TOP_COV_BUILD=def64.
TOP_COV_BUILD ?= min64
TOP_COV_OUT := $(TOP_OUT)/cov-$(TOP_COV_BUILD)
TOP_COV_DUT := $(if $(filter min%,$(TOP_COV_BUILD)),$(TOP_DUT_minimal),$(TOP_DUT_default))

top-cov: $(TOP_OUT)/gen/sch_defs.h
	@test -n "$(TOP_PARAMS_$(TOP_COV_BUILD))" || { echo "unknown testbench build $(TOP_COV_BUILD)" >&2; exit 1; }
	@mkdir -p $(TOP_COV_OUT)
	verilator $(TOP_VFLAGS) --coverage-line --coverage-user $(TOP_TB_DIR)/coverage.vlt \
	  $(TOP_PARAMS_$(TOP_COV_BUILD)) -Mdir $(TOP_COV_OUT)/obj \
	  -o Vtb_pair $(TOP_COV_DUT) $(TOP_CHECKERS) $(TOP_SV) $(TOP_CXX_PATHS) > $(TOP_COV_OUT)/build.log 2>&1 \
	  || { tail -40 $(TOP_COV_OUT)/build.log; exit 1; }
	python3 $(TOP_TB_DIR)/run_top.py --tests $(TOP_TB_DIR)/tests.txt --out $(TOP_COV_OUT) --jobs $(TOP_TEST_JOBS) \
	  --binary-dir $(TOP_COV_OUT)/obj --build $(TOP_COV_BUILD) --coverage
	verilator_coverage --write $(TOP_COV_OUT)/coverage.dat --write-info $(TOP_COV_OUT)/coverage.info \
	  $(TOP_COV_OUT)/covdata/*.dat
	verilator_coverage --report summary $(TOP_COV_OUT)/coverage.dat
