# Murphi models of the internode protocol and the home tracker pipeline

BUILD ?= ../build/model
RUMUR ?= rumur
CC ?= cc
CFLAGS_MODEL = -O2 -mcx16
RUMUR_FLAGS = --threads 2 --pack-state off
TIME_LIMIT = 300

# Checker runs
RUNS = bnc_msg bnc_msg_live bnc_home_pipe bnc_home_pipe_snoop bnc_home_pipe_live

.PHONY: all clean $(RUNS)

all: $(RUNS)
	@echo "model: every run passed"

# Message model at the full request budget, with each socket writeback and
# evict spending one request of it: safety, covers and stuck states
$(BUILD)/bnc_msg.m: bnc_msg.m | $(BUILD)
	sed -e '/^liveness/d' -e 's/^  WB_COST: [0-9]*;/  WB_COST: 1;/' $< > $@

# Message model at a smaller budget with the liveness property and no covers
$(BUILD)/bnc_msg_live.m: bnc_msg.m | $(BUILD)
	sed -e 's/^  OPS: [0-9]*;/  OPS: 2;/' -e '/cover "/d' $< > $@

# Pipeline model with three entries, one exported value and no snoop
# entries: safety, covers and stuck states
$(BUILD)/bnc_home_pipe.m: bnc_home_pipe.m | $(BUILD)
	sed -e '/^liveness/d' -e 's/Val: enum {VHome, V1, V2};/Val: enum {VHome, V1};/' \
	    -e 's/^  SNOOP_ENTRIES: [0-9]*;/  SNOOP_ENTRIES: 0;/' -e '/cover ".*snoop/d' $< > $@

# Pipeline model with one snoop entry in a set of one way over two lines:
# safety, covers and stuck states
$(BUILD)/bnc_home_pipe_snoop.m: bnc_home_pipe.m | $(BUILD)
	sed -e '/^liveness/d' -e 's/Val: enum {VHome, V1, V2};/Val: enum {VHome, V1};/' \
	    -e 's/^  LINES: [0-9]*;/  LINES: 2;/' -e 's/^  WAYS: [0-9]*;/  WAYS: 1;/' $< > $@

# Pipeline model with two entries, at most one of them a snoop entry, one
# exported value, the liveness property and no covers
$(BUILD)/bnc_home_pipe_live.m: bnc_home_pipe.m | $(BUILD)
	sed -e 's/^  ENTRIES: [0-9]*;/  ENTRIES: 2;/' -e 's/Val: enum {VHome, V1, V2};/Val: enum {VHome, V1};/' \
	    -e '/cover "/d' $< > $@

$(BUILD):
	mkdir -p $@

bnc_msg: DEADLOCK = stuck
bnc_msg_live: DEADLOCK = stuck
bnc_home_pipe: DEADLOCK = stuttering
bnc_home_pipe_snoop: DEADLOCK = stuttering
bnc_home_pipe_live: DEADLOCK = stuttering

# Generate, compile and run one checker, failing on an error, a missed cover or the time limit
$(RUNS): %: $(BUILD)/%.m
	@echo "model $@: generating the checker"
	$(RUMUR) $(RUMUR_FLAGS) --deadlock-detection $(DEADLOCK) --output $(BUILD)/$@.c $<
	$(CC) $(CFLAGS_MODEL) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	@echo "model $@: checking (limit $(TIME_LIMIT) s)"
	@start=$$(date +%s); \
	timeout $(TIME_LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	states=$$(grep -E '^[[:space:]]*[0-9]+ states,' $(BUILD)/$@.log | tail -1 | sed 's/^[[:space:]]*//'); \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL model $@: time limit of $(TIME_LIMIT) s reached"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(BUILD)/$@.log; then \
	  grep -A3 -E 'error trace for|not hit' $(BUILD)/$@.log | head -20; \
	  echo "FAIL model $@: $$states ($$((end - start)) s), see $(BUILD)/$@.log"; exit 1; \
	fi; \
	echo "PASS model $@: $$states ($$((end - start)) s)"

clean:
	rm -rf $(BUILD)
