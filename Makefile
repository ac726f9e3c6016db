# Scilla-HN build and test

SHELL := bash
BUILD := build
JOBS ?= $(shell nproc)
TOP := sch_top

BUILDS := default minimal
PARAMS_default := MIRROR_EN=1 AMO_EN=1 DCT_EN=1
PARAMS_minimal := MIRROR_EN=0 AMO_EN=0 DCT_EN=0
BUILD_ARGS := $(foreach b,$(BUILDS),--build '$(b) rtl/sch_$(b).f $(PARAMS_$(b))')

include tools/tools.mk
ifneq ($(wildcard dv/top/top.mk),)
include dv/top/top.mk
endif

VERILATOR_LINT := verilator --lint-only -Wall -Irtl/include rtl/waivers.vlt --top-module {top} {gparams} -f {filelist}
SLANG_LINT := slang -Wextra -Werror -Irtl/include --top {top} {gparams} -f {filelist}

.PHONY: all lint lint-format elab test mutants formal model synth synth-units pnr pnr-paths pnr-units equiv gate-sim clean

all: lint elab test

RTL_SOURCES := $(wildcard rtl/hn/*.v rtl/lib/*.v rtl/lib/syn/*.v)

lint: lint-format
	python3 scripts/check_tops.py --out $(BUILD)/lint --top $(TOP) --jobs $(JOBS) $(BUILD_ARGS) \
	  --check 'verilator=$(VERILATOR_LINT)' --check 'slang=$(SLANG_LINT)'

# Every RTL file must be as the formatter leaves it
lint-format:
	@command -v verible-verilog-format >/dev/null || { echo "verible-verilog-format is not installed" >&2; exit 1; }
	@bad=0; for file in $(RTL_SOURCES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "$$file needs formatting"; bad=1; }; \
	done; exit $$bad

elab:
	python3 scripts/check_tops.py --out $(BUILD)/elab --top $(TOP) --jobs $(JOBS) $(BUILD_ARGS) \
	  --check 'elab=$(ELAB_CHECK)' --report 'elab=$(ELAB_REPORT)'

# Top-level tests of the builds in TOP_COV_BUILDS run in their coverage build, and make coverage takes
# their data from there. A testbench build compiles with half of JOBS and holds a quarter of the runner's
# slots, because it runs on one core until the compiler starts.
TEST_BUILD_JOBS := $(shell echo $$(( $(JOBS) > 1 ? $(JOBS) / 2 : 1 )))
TEST_BUILD_SLOTS := $(shell echo $$(( $(JOBS) > 3 ? $(JOBS) / 4 : 1 )))

test:
	python3 scripts/run_tests.py --out $(BUILD)/test --jobs $(JOBS) --make '$(MAKE)' \
	  --sim 'sim=$(SIM_SV)' --sim 'verilator=scripts/sim_verilator.sh' \
	  $(if $(wildcard dv/verilator_tests.txt),--subset verilator=dv/verilator_tests.txt) \
	  --top-builds '$(TOP_BUILDS)' --coverage-builds '$(TOP_COV_BUILDS)' --top-out $(TOP_OUT) --coverage-out $(COV_OUT) \
	  --top-timeout $(TOP_TIMEOUT) --coverage-timeout $(COV_TIMEOUT) --build-jobs $(TEST_BUILD_JOBS) --build-slots $(TEST_BUILD_SLOTS)

mutants:
	python3 scripts/mutants.py run --enabled --sim '$(SIM_SV)' --out $(BUILD)/mutants --jobs $(JOBS)

# Proofs run three at a time, whatever JOBS says
formal:
	python3 scripts/formal.py --out $(BUILD)/formal --jobs 3

model:
	$(MAKE) -C model

# Synthesis of sch_top in every shipped build at 2,048 snoop-filter sets. Both builds run even when the
# first fails, and the worse exit code counts.
SYNTH_SETS := 2048

synth:
	@status=0; \
	$(foreach b,$(BUILDS),python3 syn/run_synth.py --out $(BUILD)/syn/$(b) --build-list rtl/sch_$(b).f \
	  --threads $(JOBS) --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' --top $(TOP) SF_SETS=$(SYNTH_SETS) $(PARAMS_$(b)); \
	  code=$$?; [ $$code -gt $$status ] && status=$$code;) \
	exit $$status

synth-units:
	python3 syn/run_synth.py --out $(BUILD)/syn --threads $(JOBS) --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' \
	  --units syn/units.txt

# Layout of the whole slice, default build at 256 snoop-filter sets, on PNR_CORES cores
PNR_CORES ?= 4
PNR_SETS := 256

pnr:
	python3 syn/run_pnr.py --out $(BUILD)/pnr --top $(TOP) --threads $(PNR_CORES) \
	  --synth '$(PNR_SYNTH)' --param '$(SYNTH_PARAM)' --flow '$(PNR_FLOW)' SF_SETS=$(PNR_SETS)

# Worst paths of the answer checks, timed on the finished layout of make pnr
pnr-paths:
	python3 syn/run_pnr.py --out $(BUILD)/pnr --top $(TOP) --threads $(PNR_CORES) \
	  --synth '$(PNR_SYNTH)' --param '$(SYNTH_PARAM)' --flow '$(PNR_FLOW)' --script syn/pnr/answer_paths.tcl \
	  SF_SETS=$(PNR_SETS)

# Layout of each unit in syn/pnr_units.txt, or of those named in PNR_UNITS
PNR_UNITS ?=
PNR_JOBS ?= 3

pnr-units:
	python3 syn/run_pnr.py --out $(BUILD)/pnr --units syn/pnr_units.txt --only '$(PNR_UNITS)' --threads $(PNR_JOBS) \
	  --synth '$(PNR_SYNTH)' --param '$(SYNTH_PARAM)' --flow '$(PNR_FLOW)'

# Equivalence of each unit's netlist with its RTL, default build at SF_SETS=256. EQ_NETLISTS=synth
# synthesizes the units first (EQ_REUSE=1 takes netlists already there). EQ_NETLISTS=routed takes the
# routed netlists of make pnr by EQ_ROUTED and the stages of the synthesis that layout started from by
# EQ_STAGES, with {top} for the unit. EQ_ONLY names units to check alone.
EQ_NETLISTS ?= synth
EQ_UNITS ?= syn/eq_units.txt
EQ_BUDGET ?= 1800
EQ_ROUTED ?= $(BUILD)/pnr/{top}/final.v
EQ_STAGES ?= $(if $(filter routed,$(EQ_NETLISTS)),$(BUILD)/pnr/syn/{top}/stages)
EQ_PHYSICAL_CELLS ?= TAPCELL* FILLER* DECAP*
EQ_ONLY ?=
EQ_REUSE ?= 0

equiv:
	python3 syn/run_equiv.py --out $(BUILD)/eq/$(EQ_NETLISTS) --units $(EQ_UNITS) --syn-dir $(BUILD)/syn-eq \
	  --netlists $(EQ_NETLISTS) --routed '$(EQ_ROUTED)' $(if $(EQ_STAGES),--stages '$(EQ_STAGES)') \
	  $(if $(filter 1,$(EQ_REUSE)),--reuse) $(if $(EQ_ONLY),--only $(EQ_ONLY)) \
	  --run '$(EQ_RUN)' --param='$(EQ_PARAM)' --ignore $(foreach cell,$(EQ_PHYSICAL_CELLS),'$(cell)') --ignore-arg='$(EQ_IGNORE)' \
	  --synth-run '$(SYNTH_RUN)' --synth-param='$(SYNTH_PARAM)' --threads 2 --budget $(EQ_BUDGET)

# Gate-level simulation of sch_top synthesized in the default build at SF_SETS=64: the RAM wrappers on
# the macro models, the reset check from unknown state, then the top-level tests named in GATE_TEST
# (def64 tests) on two netlist slices. GATE_REUSE=1 takes the netlist already in $(BUILD)/syn-gate.
GATE_PARAMS := MIRROR_EN=1 AMO_EN=1 DCT_EN=1 SF_SETS=64
GATE_TOP_BUILD := def64
GATE_TEST ?= mirror_fill second_answer_evict_mirror beat_state_after_drop_def
GATE_REUSE ?= 0
GATE_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_TIMEOUT ?= 7200
GATE_OUT := $(BUILD)/gate

gate-sim:
	@if [ "$(GATE_REUSE)" != 1 ] || [ ! -f $(BUILD)/syn-gate/sch_top/netlist.v ]; then \
	  python3 syn/run_synth.py --out $(BUILD)/syn-gate --threads 2 --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' \
	    --top $(TOP) $(GATE_PARAMS) || [ $$? -eq 1 ] || exit 1; \
	fi
	@for test in $(GATE_TEST); do \
	  grep -q "^$$test " dv/top/tests.txt || { echo "$$test is not a top-level test" >&2; exit 1; }; \
	done
	@status=0; \
	python3 dv/gate/run_gate.py --netlist $(BUILD)/syn-gate/sch_top/netlist.v --out $(GATE_OUT) \
	  --models $(GATE_CELL_MODELS) --param $(GATE_PARAMS) --run '$(GATE_SIM)' --param-arg='$(GATE_PARAM)' || status=1; \
	$(MAKE) --no-print-directory top-build TOP_BUILDS=$(GATE_TOP_BUILD) TOP_OUT=$(GATE_OUT)/top \
	  TOP_DUT_default='-f $(GATE_OUT)/dut.f' TOP_CHECKERS= || exit 1; \
	python3 dv/top/run_top.py --tests dv/top/tests.txt --out $(GATE_OUT)/top --binary-dir $(GATE_OUT)/top/$(GATE_TOP_BUILD) \
	  --build $(GATE_TOP_BUILD) --only $(GATE_TEST) --jobs $(TOP_TEST_JOBS) --timeout $(GATE_TIMEOUT) --strict || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
