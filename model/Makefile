# Protocol models, checked with rumur

MSG_BUILD ?= ../build/model
PIPE_BUILD ?= ../build/model_pipe
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 2
# wall-clock limit of one verifier run, compile time not included
TIMEOUT ?= 300

# runs and the constants each one sets
MSG_RUNS := msg_core msg_chain msg_one_line msg_amo msg_modes msg_dct msg_dct_poison msg_dct_chain
msg_core_SET := POISON_BUDGET=0 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=2
msg_chain_SET := RD_SHARED_ON=false POISON_BUDGET=0 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=3
msg_one_line_SET := NUM_LINES=1 POISON_BUDGET=0 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=3
msg_amo_SET := POISON_BUDGET=1 AMO_ON=true STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=2
msg_modes_SET := POISON_BUDGET=0 AMO_ON=false STOP_ON=true FAILOVER_ON=true REQUEST_BUDGET=2
msg_dct_SET := DCT_ON=true POISON_BUDGET=0 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=2
msg_dct_poison_SET := DCT_ON=true POISON_BUDGET=1 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=2
msg_dct_chain_SET := DCT_ON=true RD_SHARED_ON=false POISON_BUDGET=0 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=3

PIPE_RUNS := pipe_core pipe_sets
pipe_core_SET :=
pipe_sets_SET := NUM_LINES=3 NUM_SETS=2 NUM_PARK=1 HEADER_MAX=2

RUNS := $(MSG_RUNS) $(PIPE_RUNS)
folder = $(if $(filter $(MSG_RUNS),$(1)),$(MSG_BUILD),$(PIPE_BUILD))
result = $(call folder,$(1))/$(1).result
binary = $(call folder,$(1))/$(1).bin

.PHONY: all msg pipe $(RUNS) report clean
.SECONDARY:

all:
	@$(MAKE) --no-print-directory report LIST="$(RUNS)"

msg:
	@$(MAKE) --no-print-directory report LIST="$(MSG_RUNS)"

pipe:
	@$(MAKE) --no-print-directory report LIST="$(PIPE_RUNS)"

$(RUNS):
	@$(MAKE) --no-print-directory report LIST="$@"

# Every listed run is built and run even when an earlier one fails, and a run
# without a result line (rumur or the compiler failed) counts as failed. The
# verifiers are compiled in parallel and run one at a time, so each run has
# the threads to itself.
report:
	@rm -f $(foreach run,$(LIST),$(call result,$(run)))
	@$(MAKE) --no-print-directory -k -j$(THREADS) $(foreach run,$(LIST),$(call binary,$(run))) || true
	@$(MAKE) --no-print-directory -k $(foreach run,$(LIST),$(call result,$(run))) || true
	@echo "== summary"; \
	failed=0; \
	for file in $(foreach run,$(LIST),$(call result,$(run))); do \
	  if [ -f $$file ]; then cat $$file; else \
	    echo "$$(basename $$file .result): FAIL, not built"; failed=1; fi; \
	  grep -q ': pass,' $$file 2>/dev/null || failed=1; \
	done; \
	exit $$failed

$(MSG_BUILD) $(PIPE_BUILD):
	mkdir -p $@

# copy of the model with the run's constants
define configure
	cp $(1) $@
	for setting in $($(notdir $*)_SET); do \
	  name=$${setting%%=*}; value=$${setting#*=}; \
	  grep -q "^  $$name: " $@ || { echo "no constant $$name"; exit 1; }; \
	  sed -i "s/^  $$name: .*;/  $$name: $$value;/" $@; \
	done
endef

$(MSG_BUILD)/%.m: hn_msg.m Makefile | $(MSG_BUILD)
	$(call configure,hn_msg.m)

$(PIPE_BUILD)/%.m: hn_pipe.m Makefile | $(PIPE_BUILD)
	$(call configure,hn_pipe.m)

# The message model checks progress with a liveness property, and the pipe
# model with rumur's stuck-state search.
$(MSG_BUILD)/%.c: $(MSG_BUILD)/%.m
	$(RUMUR) --deadlock-detection off --threads $(THREADS) --output $@ $<

$(PIPE_BUILD)/%.c: $(PIPE_BUILD)/%.m
	$(RUMUR) --deadlock-detection stuck --threads $(THREADS) --output $@ $<

%.bin: %.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run passes only when the verifier exits 0 within the limit and prints
# "No error found".
%.result: %.bin
	@echo "== $(notdir $*)"
	@start=$$(date +%s); status=0; \
	timeout $(TIMEOUT) $*.bin > $*.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(grep -a -o '^[[:space:]]*[0-9]* states, [0-9]* rules fired' $*.log | tail -n 1 | sed 's/^[[:space:]]*//'); \
	[ -n "$$states" ] || states="no state count"; \
	if [ $$status -eq 124 ]; then verdict="FAIL, timed out after $(TIMEOUT) s"; \
	elif [ $$status -ne 0 ]; then verdict="FAIL, exit $$status"; \
	elif grep -a -q 'No error found' $*.log; then verdict="pass"; \
	else verdict="FAIL, no verdict in the log"; fi; \
	line="$(notdir $*): $$verdict, $$states, $$seconds s wall, $(THREADS) threads"; \
	echo "$$line" > $@; echo "$$line"; \
	if [ "$$verdict" != pass ]; then \
	  grep -a -m 1 -A3 'error trace for\|failed\|error:\|violated\|not hit' $*.log; exit 1; fi

clean:
	rm -rf $(MSG_BUILD) $(PIPE_BUILD)
