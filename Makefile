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

.PHONY: all lint lint-format elab test mutants model synth synth-units eqcheck clean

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

test:
	python3 scripts/run_tests.py --out $(BUILD)/test --jobs $(JOBS) --make '$(MAKE)' \
	  --sim 'sim=$(SIM_SV)' --sim 'verilator=scripts/sim_verilator.sh' \
	  $(if $(wildcard dv/verilator_tests.txt),--subset verilator=dv/verilator_tests.txt)

mutants:
	python3 scripts/mutants.py run --enabled --sim '$(SIM_SV)' --out $(BUILD)/mutants --jobs $(JOBS)

model:
	$(MAKE) -C model

synth:
	python3 syn/run_synth.py --out $(BUILD)/syn --threads $(JOBS) --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' \
	  --top $(TOP) SF_SETS=2048

synth-units:
	python3 syn/run_synth.py --out $(BUILD)/syn --threads $(JOBS) --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' \
	  --units syn/units.txt

# Equivalence of each unit's netlist with its RTL, default build at SF_SETS=256. EQ_NETLISTS=synth
# synthesizes the units first (EQ_REUSE=1 takes netlists already there); EQ_NETLISTS=routed takes the
# router's netlists by EQ_ROUTED, with {top} for the unit. EQ_ONLY names units to check alone.
EQ_NETLISTS ?= synth
EQ_UNITS ?= syn/eq_units.txt
EQ_BUDGET ?= 1800
EQ_ROUTED ?= $(BUILD)/pnr/{top}/6_final.v
EQ_STAGES ?=
EQ_PHYSICAL_CELLS ?= TAPCELL* FILLER* DECAP*
EQ_ONLY ?=
EQ_REUSE ?= 0

eqcheck:
	python3 syn/run_eqcheck.py --out $(BUILD)/eq --units $(EQ_UNITS) --syn-dir $(BUILD)/syn-eq \
	  --netlists $(EQ_NETLISTS) --routed '$(EQ_ROUTED)' $(if $(EQ_STAGES),--stages '$(EQ_STAGES)') \
	  $(if $(filter 1,$(EQ_REUSE)),--reuse) $(if $(EQ_ONLY),--only $(EQ_ONLY)) \
	  --run '$(EQ_RUN)' --param='$(EQ_PARAM)' --ignore $(foreach cell,$(EQ_PHYSICAL_CELLS),'$(cell)') --ignore-arg='$(EQ_IGNORE)' \
	  --synth-run '$(SYNTH_RUN)' --synth-param='$(SYNTH_PARAM)' --threads 2 --budget $(EQ_BUDGET)

clean:
	rm -rf $(BUILD)
