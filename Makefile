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

.PHONY: all lint lint-format elab test mutants formal model synth synth-units pnr clean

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

# Proofs run three at a time, whatever JOBS says
formal:
	python3 scripts/formal.py --out $(BUILD)/formal --jobs 3

model:
	$(MAKE) -C model

synth:
	python3 syn/run_synth.py --out $(BUILD)/syn --threads $(JOBS) --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' \
	  --top $(TOP) SF_SETS=2048

synth-units:
	python3 syn/run_synth.py --out $(BUILD)/syn --threads $(JOBS) --run '$(SYNTH_RUN)' --param '$(SYNTH_PARAM)' \
	  --units syn/units.txt

# Layout of each unit in syn/pnr_units.txt, or of those named in PNR_UNITS
PNR_UNITS ?=
PNR_JOBS ?= 3

pnr:
	python3 syn/run_pnr.py --out $(BUILD)/pnr --units syn/pnr_units.txt --only '$(PNR_UNITS)' --threads $(PNR_JOBS) \
	  --synth '$(PNR_SYNTH)' --param '$(SYNTH_PARAM)' --flow '$(PNR_FLOW)'

clean:
	rm -rf $(BUILD)
