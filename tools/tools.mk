# Team tool commands, included by the top-level Makefile

# Simulation hook used by the test runner and the mutant runs
SIM_SV := tools/hooks/sim_sv.sh

# Elaboration check: no latch, combinational loop, undriven or multiply driven net
ELAB_CHECK := gatesyn lint --rules chip --no-latches --top {top} {gparams} -f {filelist}

# The check exits non-zero on what it refuses; its other warnings are shown, not failed
ELAB_REPORT := ^Warning

TOOL_VERSIONS := gatesyn laypnr poppy eqcheck

.PHONY: tool-versions
tool-versions:
	@for tool in $(TOOL_VERSIONS); do $$tool --version; done

# Simulator front end that takes Verilator's options and C++ harnesses
SIM_CXX := poppy verilate

# Synthesis of one top: the runner fills {top} {files} {libs} {sdc} {out} {threads} {params}, and
# SYNTH_PARAM once for each parameter
SYNTH_RUN := gatesyn tools/synth.tcl -top {top} -files {files} -libs {libs} -sdc {sdc} -out {out} -threads {threads} {params}
SYNTH_PARAM := -param {name}={value}

# Equivalence of one unit's netlist with its RTL: the runner fills {top} {work} {netlist} {stages} {files}
# {libs} {budget} {params}, EQ_PARAM once for each parameter and EQ_IGNORE once for each physical cell
EQ_RUN := tools/hooks/equiv.sh {top} {work} {netlist} {stages} {files} {libs} {budget} {params}
EQ_PARAM := -G{name}={value}
EQ_IGNORE := --ignore {cell}

# Gate-level simulation in four states from unknown values, with the cells' timing off: the runner
# fills {files} {tb} {top} {seed} {work} {params} {plusargs}, and GATE_PARAM once for each parameter of
# the testbench; the simulator exits 1 on $error
GATE_SIM := poppy sim -nospecify --threads 1 --build-threads 2 --cache {work}/cache -f {files} {tb} --top {top} --seed {seed} {params} {plusargs}
GATE_PARAM := -G{name}={value}

# Layout of the slice or of one unit: synthesis as for make synth, then the stock OpenROAD flow with laypnr as its
# OpenROAD. The runner fills {vars} with the flow's variables and {target} with make's goals and options. The
# hook after detailed route counts wiring faults with laypnr's own check_wiring.
PNR_SYNTH := $(SYNTH_RUN)
PNR_FLOW := make --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=/usr/local/bin/laypnr \
  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/hooks/pnr_route_check.tcl {vars} {target}
