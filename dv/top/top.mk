# Top-level testbench: two partner slices under the C++ harness

BUILD ?= build
TOP_TB_DIR := dv/top
TOP_OUT := $(BUILD)/top
TOP_DUT_minimal ?= -f rtl/sch_minimal.f
TOP_DUT_default ?= -f rtl/sch_default.f
TOP_CHECKERS ?= $(wildcard dv/checkers/*.sv)
TOP_JOBS ?= 2
TOP_TEST_JOBS ?= 2
TOP_TIMEOUT := 300

TOP_CXX := tb_main.cpp env.cpp agent.cpp fabric.cpp axi_mem.cpp refmodel.cpp common.cpp tests.cpp tests_mirror.cpp \
  tests_mirror_modes.cpp tests_features.cpp tests_failover.cpp tests_soak.cpp tests_fill_abort.cpp tests_order.cpp \
  tests_errors.cpp tests_answers.cpp tests_common.cpp tests_second_answer.cpp tests_second_answer_evict.cpp \
  tests_beat_order.cpp tests_ended_wb.cpp tests_ended_wb_evict.cpp tests_ended_wb_random.cpp
TOP_CXX_PATHS := $(abspath $(addprefix $(TOP_TB_DIR)/,$(TOP_CXX)))
TOP_SV := $(TOP_TB_DIR)/tb_pair.sv $(TOP_TB_DIR)/sch_top_if_chk.sv

# Minimal build at regression SF size, and a larger SF for the throughput test.
# def64 and def256 are the default build (mirroring, atomics, direct transfer) at the same two sizes.
TOP_BUILDS ?= min64 min256 def64 def256
TOP_PARAMS_min64 := -GMIRROR_EN=0 -GAMO_EN=0 -GDCT_EN=0 -GSF_SETS=64
TOP_PARAMS_min256 := -GMIRROR_EN=0 -GAMO_EN=0 -GDCT_EN=0 -GSF_SETS=256
TOP_PARAMS_def64 := -GMIRROR_EN=1 -GAMO_EN=1 -GDCT_EN=1 -GSF_SETS=64
TOP_PARAMS_def256 := -GMIRROR_EN=1 -GAMO_EN=1 -GDCT_EN=1 -GSF_SETS=256

TOP_VERILATE = --cc --exe --build -j $(TOP_JOBS) --top-module tb_pair \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Irtl/include
TOP_CFLAGS = -std=c++17 -DVL_USER_STOP -I$(abspath $(TOP_TB_DIR))
TOP_VFLAGS = $(TOP_VERILATE) -CFLAGS "$(TOP_CFLAGS) -O1"

# The model's start-up code runs once but took minutes to compile at -O1, so it is built without optimization
COV_VFLAGS = $(TOP_VERILATE) -CFLAGS "$(TOP_CFLAGS)" -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0"

.PHONY: top-build top-test

top-build:
	@test -n "$(SIM_CXX)" || { echo "SIM_CXX is not defined by tools/tools.mk" >&2; exit 1; }
	@mkdir -p $(TOP_OUT)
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
	python3 $(TOP_TB_DIR)/run_top.py --tests $(TOP_TB_DIR)/tests.txt --out $(TOP_OUT) --jobs $(TOP_TEST_JOBS) \
	  --timeout $(TOP_TIMEOUT)

# Line and branch coverage of the RTL in the shipped builds, counted by Verilator over each build's
# top-level tests. make test runs the tests of TOP_COV_BUILDS in their coverage build and leaves the data,
# which make coverage checks. make coverage runs the tests itself when their data are missing or older
# than the sources. COV_BUILDS narrows the check, for example make coverage COV_BUILDS=min64, and
# COV_JOBS sets the compile and test jobs.
TOP_COV_BUILDS := def64 min64
COV_BUILDS ?= $(TOP_COV_BUILDS)
COV_JOBS ?= $(JOBS)
COV_OUT := $(BUILD)/coverage
COV_MIN := 90
COV_TIMEOUT := 900
COV_WAIVERS := dv/coverage_waivers.txt
COV_FILELIST_min := rtl/sch_minimal.f
COV_FILELIST_def := rtl/sch_default.f
COV_LCOV := lcov --rc branch_coverage=1
COV_SOURCES := $(wildcard rtl/*.f rtl/include/*.vh rtl/hn/*.v rtl/lib/*.v rtl/lib/syn/*.v dv/checkers/*.sv) \
  $(wildcard $(TOP_TB_DIR)/*.cpp $(TOP_TB_DIR)/*.h) $(TOP_SV) $(TOP_TB_DIR)/tests.txt $(COV_WAIVERS)

COV_TARGETS := $(addprefix coverage-,min64 min256 def64 def256)
COV_BUILD_TARGETS := $(addprefix coverage-build-,min64 min256 def64 def256)

.PHONY: coverage $(COV_TARGETS) $(COV_BUILD_TARGETS)
.PRECIOUS: $(COV_OUT)/%/tests.log

coverage: $(addprefix coverage-,$(COV_BUILDS))
	python3 scripts/coverage_check.py points --testplan doc/testplan.rst $(addprefix $(COV_OUT)/,$(COV_BUILDS))

# A checker is bound only where its unit is part of the build
$(COV_BUILD_TARGETS): coverage-build-%:
	@test -n "$(TOP_PARAMS_$*)" || { echo "unknown testbench build $*" >&2; exit 1; }
	@rm -rf $(COV_OUT)/$* && mkdir -p $(COV_OUT)/$*
	python3 scripts/coverage_check.py waivers --list $(COV_WAIVERS) --build $* --out $(COV_OUT)/$*/waivers.vlt
	@filelist=$(COV_FILELIST_$(findstring min,$*)$(findstring def,$*)); \
	checkers=$$(for checker in $(TOP_CHECKERS); do \
	  grep -q "/$$(basename $$checker _chk.sv)\.v$$" $$filelist && echo $$checker; done); \
	echo "building the coverage testbench ($*)"; \
	verilator $(COV_VFLAGS) --coverage-line $(COV_OUT)/$*/waivers.vlt $(TOP_PARAMS_$*) -Mdir $(COV_OUT)/$*/obj -o Vtb_pair \
	  -f $$filelist $$checkers $(TOP_SV) $(TOP_CXX_PATHS) > $(COV_OUT)/$*/build.log 2>&1 \
	  || { tail -40 $(COV_OUT)/$*/build.log; exit 1; }

# The verdict file is written last, once every test of the build has run
$(COV_OUT)/%/tests.log: $(COV_SOURCES)
	@$(MAKE) --no-print-directory coverage-build-$* TOP_JOBS=$(COV_JOBS)
	python3 $(TOP_TB_DIR)/run_top.py --tests $(TOP_TB_DIR)/tests.txt --out $(COV_OUT)/$* --jobs $(COV_JOBS) \
	  --binary-dir $(COV_OUT)/$*/obj --build $* --coverage --timeout $(COV_TIMEOUT) --verdicts $@

$(COV_TARGETS): coverage-%: $(COV_OUT)/%/tests.log
	@command -v lcov >/dev/null || { echo "lcov is not installed" >&2; exit 1; }
	python3 scripts/coverage_check.py run --tests $(TOP_TB_DIR)/tests.txt --build $* --out $(COV_OUT)/$*
	verilator_coverage --write $(COV_OUT)/$*/coverage.dat --write-info $(COV_OUT)/$*/coverage.info \
	  $(COV_OUT)/$*/covdata/*.dat
	verilator_coverage --annotate $(COV_OUT)/$*/annotated --annotate-min 1 $(COV_OUT)/$*/coverage.dat
	$(COV_LCOV) --summary $(COV_OUT)/$*/coverage.info --fail-under-lines $(COV_MIN) --fail-under-branches $(COV_MIN)
