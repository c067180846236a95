# Barrage-NC build and check targets

SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD    := build
TEST_OUT := $(BUILD)/tests
NPROC    := $(shell nproc 2>/dev/null || echo 2)

# Each test build runs verilator with VL_JOBS threads, so run about
# NPROC / VL_JOBS tests at once, at most 8
VL_JOBS      ?= 2
JOBS         ?= $(shell n=$$(( $(NPROC) / $(VL_JOBS) )); echo $$(( n < 1 ? 1 : (n > 8 ? 8 : n) )))
TEST_TIMEOUT ?= 900
SEED         ?= 1

RTL_F    := rtl/bnc.f
MACROS_F := rtl/bnc_sim_macros.f
CHK_F    := dv/bnc_chk.f
WAIVERS  := syn/lint/verilator.vlt
SLANG_F  := syn/lint/slang.f
MACROS   := fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeram7_64x256
TOP_SV   := $(wildcard rtl/top/bnc_top.sv)

# Shipped parameter sets of bnc_top
PARAMS_default := NUM_NODES=32 RRT_ENTRIES=128 EXD_SETS=8192 RLD_SETS=8192 DIR_BANKS=4 LB_ENTRIES=256 EVICT_ENTRIES=32
PARAMS_minimum := NUM_NODES=4 RRT_ENTRIES=16 EXD_SETS=512 RLD_SETS=512 DIR_BANKS=1 LB_ENTRIES=64 EVICT_ENTRIES=8
PARAMS_layout  := NUM_NODES=32 RRT_ENTRIES=128 EXD_SETS=512 RLD_SETS=512 DIR_BANKS=1 LB_ENTRIES=256 EVICT_ENTRIES=32

# Common cells checked on their own, as top:PARAM=value,...
CELL_SETS := bnc_ffs:N=1 bnc_ffs:N=37 bnc_rr_arb:N=1 bnc_rr_arb:N=5 \
             bnc_fifo:WIDTH=8,DEPTH=1 bnc_fifo:WIDTH=8,DEPTH=2 bnc_fifo:WIDTH=64,DEPTH=5 \
             bnc_secded_enc:DATA_W=8 bnc_secded_dec:DATA_W=53 bnc_secded_dec:DATA_W=64 \
             bnc_crc32c:DATA_W=256 bnc_sp_ram:DEPTH=64,WIDTH=64 bnc_sp_ram:DEPTH=8192,WIDTH=960 \
             bnc_sp_ram:DEPTH=512,WIDTH=960 bnc_sp_ram:DEPTH=300,WIDTH=40 bnc_sp_ram:DEPTH=64,WIDTH=512

.PHONY: help lint test elab model mutants list-tests FORCE
.PRECIOUS: $(TEST_OUT)/%.result

help:
	@echo "targets: lint test elab model mutants list-tests test-<name>"

# ---------------------------------------------------------------------------
# Tests
#
# Every dv/unit/<unit>/test.mk and dv/top/test.mk adds its tests like this:
#
#   TESTS += <unit>_<case>
#   <unit>_<case>_CMD = $(BNC_VBUILD) --top-module <tb> <tb files> && $(BNC_VRUN) <plusargs>
#   MUTANT_TEST_<unit> := <unit>_<case>
#
# A test name is unique, lowercase, and starts with its unit's name. The
# _CMD variable is recursive (=, never :=) because BNC_VBUILD and BNC_VRUN
# refer to the test being run. It is one shell command, run from the
# repository root, that builds and runs exactly that test, writes only under
# $(BNC_TEST_DIR), and exits 0 only on a pass. The log must hold the line
# "PASS <name>" and no line beginning "FAIL ". Warnings do not stop a test
# build, because make lint holds the RTL to -Wall. Each test has its own build,
# so tests never share generated files. BNC_VBUILD already reads the RTL
# list, the checkers with their binds and the lint waivers. BNC_VRUN passes
# +test=<name>, the seed and random initial state. MUTANT_TEST_<unit> names
# the test that the unit's mutants run.
#
# make test-<name> runs one test. Its log is $(TEST_OUT)/<name>.log.
# ---------------------------------------------------------------------------

TESTS :=
BNC_TEST_DIR = $(TEST_OUT)/$*
BNC_VFLAGS   = --binary --timing --assert -Wall -Wno-fatal -j $(VL_JOBS) --x-assign unique --x-initial unique \
               $(WAIVERS) -f $(RTL_F) -f $(CHK_F)
BNC_VBUILD   = verilator $(BNC_VFLAGS) --Mdir $(BNC_TEST_DIR)/obj -o Vtb
BNC_VRUN     = $(BNC_TEST_DIR)/obj/Vtb +test=$* +verilator+seed+$(SEED) +verilator+rand+reset+2

include $(sort $(wildcard dv/unit/*/test.mk)) $(wildcard dv/top/test.mk)

RESULTS := $(patsubst %,$(TEST_OUT)/%.result,$(TESTS))

$(TEST_OUT):
	@mkdir -p $@

$(TEST_OUT)/%.result: FORCE | $(TEST_OUT)
	$(file >$(TEST_OUT)/$*.sh,$(if $(value $*_CMD),$($*_CMD),echo "FAIL $*: no $*_CMD"; exit 1))
	@scripts/run_test.sh $* $(TEST_OUT) $(TEST_TIMEOUT) || true

test-%: $(TEST_OUT)/%.result
	@grep -q "^PASS" $<

test:
	@echo "running $(words $(TESTS)) tests, $(JOBS) at a time, logs in $(TEST_OUT)"
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(RESULTS) || true
	@scripts/run_test.sh --summary $(TEST_OUT) dv/known_fail.txt $(TESTS)

list-tests:
	@printf '%s\n' $(TESTS)

print-%:
	@echo '$($*)'

# ---------------------------------------------------------------------------
# Lint
# ---------------------------------------------------------------------------

lint:
	@mkdir -p $(BUILD)/lint
	@grep '^rtl/common/' $(RTL_F) > $(BUILD)/lint/common.f
	@set -e; for entry in $(CELL_SETS); do \
	  top=$${entry%%:*}; params=$$(tr ',' ' ' <<< "$${entry#*:}"); \
	  for view in sim SYNTHESIS; do \
	    defines=""; files="-f $(BUILD)/lint/common.f"; \
	    if [ $$view = SYNTHESIS ]; then defines="-DSYNTHESIS"; files="$$files -f $(MACROS_F)"; fi; \
	    echo "lint $$top $$params ($$view)"; \
	    verilator --quiet --lint-only -Wall --Mdir $(BUILD)/lint/obj $$defines $(WAIVERS) $$files --top-module $$top \
	      $$(printf -- '-G%s ' $$params); \
	    slang -q $$defines $$files --top $$top $$(printf -- '-G %s ' $$params) -f $(SLANG_F); \
	  done; \
	done
ifneq ($(TOP_SV),)
	@set -e; for set in default minimum layout; do \
	  case $$set in default) params="$(PARAMS_default)";; minimum) params="$(PARAMS_minimum)";; \
	    layout) params="$(PARAMS_layout)";; esac; \
	  echo "lint bnc_top $$set"; \
	  verilator --quiet --lint-only -Wall --Mdir $(BUILD)/lint/obj $(WAIVERS) -f $(RTL_F) --top-module bnc_top \
	    $$(printf -- '-G%s ' $$params); \
	  slang -q -f $(RTL_F) --top bnc_top $$(printf -- '-G %s ' $$params) -f $(SLANG_F); \
	done
else
	@echo "lint: rtl/top/bnc_top.sv is not present, so only the common cells were linted"
endif
	@echo "lint passed"

# ---------------------------------------------------------------------------
# Elaboration checks
#
# read_slang turns a variable that nothing assigns into a constant x, which
# Yosys check cannot see, so slang's own driver analysis runs first.
# ---------------------------------------------------------------------------

ELAB_READ  = read_slang -f $(RTL_F) -f $(MACROS_F) $(addprefix --blackboxed-module ,$(MACROS))
ELAB_SLANG = slang -q -DSYNTHESIS -f $(RTL_F) -f $(MACROS_F) -Wnone -Wunassigned-variable -Wundriven-port -Werror
ELAB_CELLS = $(filter bnc_sp_ram:% bnc_fifo:% bnc_rr_arb:%,$(CELL_SETS))
ELAB_TOPS  = $(if $(TOP_SV),bnc_top:$(subst $(space),$(comma),$(PARAMS_default)) \
                            bnc_top:$(subst $(space),$(comma),$(PARAMS_minimum)))
space     := $(subst ,, )
comma     := ,

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for entry in $(ELAB_CELLS) $(ELAB_TOPS); do \
	  top=$${entry%%:*}; params=$$(tr ',' ' ' <<< "$${entry#*:}"); \
	  log=$(BUILD)/elab/$$(tr ':,=' '___' <<< "$$entry").log; \
	  echo "elab $$top $$params"; \
	  $(ELAB_SLANG) --top $$top $$(printf -- '-G %s ' $$params); \
	  TMPDIR=/tmp yosys -q -l $$log -p "$(ELAB_READ) --top $$top $$(printf -- '-G %s ' $$params); script syn/elab.ys" \
	    > /dev/null || { grep -iE -B2 -A4 'warning|error' $$log | head -40; exit 1; }; \
	  grep -E '^ +[0-9]+ +cells$$' $$log | tail -1 | sed 's/^ */  /'; \
	done
	$(if $(TOP_SV),,@echo "elab: rtl/top/bnc_top.sv is not present, so only the common cells were elaborated")
	@echo "elab passed"

# ---------------------------------------------------------------------------
# Protocol models and mutants
# ---------------------------------------------------------------------------

model:
	$(MAKE) -C model

mutants:
	@python3 scripts/mutants.py run --jobs $(JOBS) --timeout $(TEST_TIMEOUT)
