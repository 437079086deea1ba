# Protocol models, checked with rumur
BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
THREADS ?= 2
TIME_LIMIT ?= 300

MODELS := commit_kill memory_path

# Each variant turns one decision off and must fail
VARIANTS := commit_kill:RETIRE_NEEDS_COMMIT commit_kill:KEEP_FAULTED_SLOT \
            commit_kill:KILL_WAITS_FOR_STOPPED memory_path:MOVE_REPORTED_AHEAD \
            memory_path:REPORT_HELD_AT_KILL memory_path:FIRST_MOVE_HELD_IN_FLUSH \
            memory_path:STORE_WAITS_FOR_UNSENT_LOADS

.PHONY: all counterexamples clean
.SECONDARY:

all: $(MODELS:%=$(BUILD)/%.pass)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --threads $(THREADS) $< -o $@

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# The verifier must finish inside the time limit and report no error
$(BUILD)/%.pass: $(BUILD)/%
	rm -f $@
	timeout $(TIME_LIMIT) $< > $(BUILD)/$*.log 2>&1 || { tail -n 40 $(BUILD)/$*.log; exit 1; }
	grep -q "No error found" $(BUILD)/$*.log
	grep "states," $(BUILD)/$*.log
	touch $@

counterexamples: | $(BUILD)
	@for variant in $(VARIANTS); do \
	  model=$${variant%%:*}; flag=$${variant##*:}; name=$$model-$$flag; \
	  sed "s/^  $$flag: true;/  $$flag: false;/" $$model.m > $(BUILD)/$$name.m || exit 1; \
	  $(RUMUR) --threads 1 $(BUILD)/$$name.m -o $(BUILD)/$$name.c || exit 1; \
	  $(CC) $(CFLAGS) -o $(BUILD)/$$name $(BUILD)/$$name.c -lpthread || exit 1; \
	  if timeout $(TIME_LIMIT) $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; then \
	    echo "$$name: no counterexample"; exit 1; \
	  fi; \
	  echo "$$name: $$(grep -m1 'failed' $(BUILD)/$$name.log | sed 's/^[[:space:]]*//')"; \
	done

clean:
	rm -rf $(BUILD)
