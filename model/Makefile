# Protocol models, checked with rumur

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 2
TIMEOUT ?= 1200

# message model runs: name and the constant settings each one uses
MSG_RUNS := msg_core msg_amo msg_modes
msg_core_SET := POISON_BUDGET=0 AMO_ON=false STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=3
msg_amo_SET := POISON_BUDGET=1 AMO_ON=true STOP_ON=false FAILOVER_ON=false REQUEST_BUDGET=3
msg_modes_SET := POISON_BUDGET=0 AMO_ON=false STOP_ON=true FAILOVER_ON=true REQUEST_BUDGET=3

.PHONY: all msg pipe clean
.SECONDARY:

all: msg pipe

msg: $(addprefix $(BUILD)/,$(addsuffix .ok,$(MSG_RUNS)))

pipe: $(BUILD)/pipe.ok

$(BUILD):
	mkdir -p $@

# a run passes only when the verifier exits cleanly and reports no error
define check
	@echo "== $(1)"
	@start=$$(date +%s); \
	status=0; timeout $(TIMEOUT) $(BUILD)/$(1) > $(BUILD)/$(1).log 2>&1 || status=$$?; \
	end=$$(date +%s); \
	grep -a -A4 'State Space Explored' $(BUILD)/$(1).log | grep -a 'states' ; \
	echo "$(1): $$((end - start)) s wall, exit $$status"; \
	if [ $$status -ne 0 ] || ! grep -a -q 'No error found' $(BUILD)/$(1).log; then \
	  grep -a -A3 'error trace for' $(BUILD)/$(1).log; echo "$(1): FAILED"; exit 1; fi
	@touch $@
endef

$(BUILD)/%.m: hn_msg.m Makefile | $(BUILD)
	cp hn_msg.m $@
	for setting in $($*_SET); do \
	  name=$${setting%%=*}; value=$${setting#*=}; \
	  grep -q "^  $$name: " $@ || { echo "no constant $$name"; exit 1; }; \
	  sed -i "s/^  $$name: .*;/  $$name: $$value;/" $@; \
	done

$(BUILD)/pipe.m: hn_pipe.m Makefile | $(BUILD)
	cp hn_pipe.m $@

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) --deadlock-detection off --threads $(THREADS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.ok: $(BUILD)/%
	$(call check,$*)

clean:
	rm -rf $(BUILD)
