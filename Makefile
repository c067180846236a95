# Barrage-NC build and check targets

SHELL := /bin/bash
.DEFAULT_GOAL := help

BUILD    := build
TEST_OUT := $(BUILD)/tests
NPROC    := $(shell nproc 2>/dev/null || echo 2)

# Each test build runs verilator with VL_JOBS threads, so run about
# NPROC / VL_JOBS builds at once, at most 8
VL_JOBS      ?= 2
JOBS         ?= $(shell n=$$(( $(NPROC) / $(VL_JOBS) )); echo $$(( n < 1 ? 1 : (n > 8 ? 8 : n) )))

# Wall-clock limits of one simulation and of a whole test, whose build may
# wait in the queue for a build slot
TEST_TIMEOUT ?= 2400
TEST_LIMIT   ?= 7200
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

.PHONY: help lint test test-long coverage coverage-merge elab formal formal-long formal-run model mutants list-tests FORCE
.PRECIOUS: $(TEST_OUT)/%.result

help:
	@echo "targets: lint test test-long coverage coverage-merge elab formal model mutants list-tests test-<name>"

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
# build, because make lint holds the RTL to -Wall. Tests whose build
# commands are the same share one build under $(TEST_OUT)/shared, and their
# own obj directories link to it. BNC_VBUILD already reads the RTL list, the
# checkers with their binds and the lint waivers. BNC_VRUN passes
# +test=<name>, the seed and random initial state. BNC_SHARED_VBUILD (see
# below) names a shared build explicitly.
# MUTANT_TEST_<unit> names the test that the unit's mutants run.
#
# make test-<name> runs one test. Its log is $(TEST_OUT)/<name>.log.
# ---------------------------------------------------------------------------

# Build without the DFG optimizer and compile the C++ at -O0. The unit tests
# run for seconds, and on the remote request tracker's testbench this cut the
# build from 199 to 108 s CPU while its run grew from 1.6 to 6.4 s.
VL_CFLAGS ?= -O0

# The shared builds in VL_HARNESS_KEYS run tests that take far longer than
# their build, so they are compiled at VL_HARNESS_CFLAGS. On the testbench
# self-tests' build, -O1 took the build from 171 to 213 s CPU and the run of
# top_selftest_fnode from 280 to 37 s.
# The small four-node build stays at VL_CFLAGS. At -O1 with coverage on, its
# testbench module alone, one C++ file of 11 MB, had taken 2,099 s of CPU
# time without finishing when its compile was stopped, on 8 cores at a load of
# about 27, against about 1,500 s for the whole build at -O0 without coverage.
VL_HARNESS_KEYS   ?= top_selftest
VL_HARNESS_CFLAGS ?= -O1

# Keep every generated C++ file apart. Verilator otherwise joins them into as
# many files as -j asks for, which left the four-node build two files of 50 MB
# each for its eight build jobs, and made every mutant recompile its whole
# model.

# Compile through ccache where it is installed. A mutant's build differs from
# the unchanged one in one or two C++ files and takes the rest from the cache.
# Verilator writes its headers just before the compile, so their times are
# not checked.
OBJCACHE := $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime

# With COVERAGE=1 a test build also counts RTL lines, branches and the
# checkers' cover properties, and every run writes its counts beside its log.
# make coverage runs the tests so in a build folder of its own, because the
# shared builds are not keyed by these flags. dv/coverage.vlt keeps the
# testbench and checker code out of the line counts.
# Only the tests of COVERAGE_TESTS count, so make test COVERAGE=1 leaves
# the four-node builds as they are.
COVERAGE ?= 0
BNC_COVERAGE_ON    = $(and $(filter 1,$(COVERAGE)),$(filter $*,$(COVERAGE_TESTS)))
BNC_COVERAGE_FLAGS = $(if $(BNC_COVERAGE_ON),--coverage-line --coverage-user dv/coverage.vlt)
BNC_COVERAGE_RUN   = $(if $(BNC_COVERAGE_ON),+verilator+coverage+file+$(TEST_OUT)/$*/coverage.dat)

TESTS :=
LONG_TESTS :=
BNC_TEST_DIR = $(TEST_OUT)/$*
BNC_VFLAGS   = --binary --timing --assert -Wall -Wno-fatal -j $(VL_JOBS) --x-assign unique --x-initial unique \
               -fno-dfg --output-groups 0 $(BNC_CFLAGS) $(BNC_COVERAGE_FLAGS) \
               $(WAIVERS) -f $(RTL_F) -f $(CHK_F)
BNC_CFLAGS   = -CFLAGS $(if $(filter $(VL_HARNESS_KEYS),$(1)),$(VL_HARNESS_CFLAGS),$(VL_CFLAGS)) \
               $(if $(OBJCACHE),-MAKEFLAGS OBJCACHE=$(OBJCACHE))
BNC_VBUILD   = scripts/shared_build.sh --keyed $(TEST_OUT)/shared $(BNC_TEST_DIR)/obj verilator $(BNC_VFLAGS)
BNC_VRUN     = timeout $(TEST_TIMEOUT) $(BNC_TEST_DIR)/obj/Vtb +test=$* +verilator+seed+$(SEED) +verilator+rand+reset+2 \
               $(BNC_COVERAGE_RUN)

# Tests that run one testbench with different plusargs share its build:
#   <name>_CMD = $(call BNC_SHARED_VBUILD,<key>) <files> && $(call BNC_SHARED_VRUN,<key>) <plusargs>
BNC_SHARED_DIR    = $(TEST_OUT)/shared/$(1)
BNC_SHARED_VBUILD = scripts/shared_build.sh $(BNC_SHARED_DIR) verilator $(BNC_VFLAGS)
BNC_SHARED_VRUN   = timeout $(TEST_TIMEOUT) $(BNC_SHARED_DIR)/obj/Vtb +test=$* +verilator+seed+$(SEED) \
                    +verilator+rand+reset+2 $(BNC_COVERAGE_RUN)

include $(sort $(wildcard dv/unit/*/test.mk)) $(sort $(wildcard dv/top/*.mk))

# Top-level tests come first, so that their long builds take the first build
# slots
RESULTS := $(patsubst %,$(TEST_OUT)/%.result,$(filter top_%,$(TESTS)) $(filter-out top_%,$(TESTS)))

$(TEST_OUT):
	@mkdir -p $@

$(TEST_OUT)/%.result: FORCE | $(TEST_OUT)
	$(file >$(TEST_OUT)/$*.sh,$(if $(value $*_CMD),$($*_CMD),echo "FAIL $*: no $*_CMD"; exit 1))
	@scripts/run_test.sh $* $(TEST_OUT) $(TEST_LIMIT) || true

test-%: $(TEST_OUT)/%.result
	@grep -q "^PASS" $<

# Every test starts at once and waits for its build, and at most JOBS builds
# run at a time, so a test that waits for a shared build holds no build slot.
# The waiting tests hold every slot of make's job server, so each build runs
# outside it (scripts/shared_build.sh) and compiles with its own -j, the
# four-node and self-test harnesses with --build-jobs $(NPROC). Built so under
# make -j3 with three self-tests, the self-test harness took 297 s, not 421 s
# with one compile job, at 227 and 213 s of CPU time, on 8 cores at a load of
# 31 to 35. Alone on that machine the four-node harness took 2,066 s, and 2,030
# of its 2,189 s of CPU time were the compile, which one job runs in series.
test:
	@echo "running $(words $(TESTS)) tests, $(JOBS) builds at a time, logs in $(TEST_OUT)"
	@BNC_BUILD_SLOTS=$(JOBS) $(MAKE) --no-print-directory -k -j$(words $(TESTS)) $(RESULTS) || true
	@scripts/run_test.sh --summary $(TEST_OUT) dv/known_fail.txt $(TESTS)

# Tests whose builds or runs are too long for every run, with limits that
# let the full lengths finish
LONG_TEST_TIMEOUT ?= 14400
LONG_TEST_LIMIT   ?= 21600

test-long:
	@$(MAKE) --no-print-directory test TESTS="$(LONG_TESTS)" TEST_TIMEOUT=$(LONG_TEST_TIMEOUT) \
	  TEST_LIMIT=$(LONG_TEST_LIMIT)

# make coverage runs the tests with coverage on under $(COVERAGE_BUILD), then
# merges the counts of the tests that passed. It runs every test a second
# time, so CI counts coverage in its test step and only merges. The test step's own lines go to
# $(COVERAGE_OUT)/test.log, and only failed tests and the count are printed.
# The default set is every unit and one-controller test. Name four-node
# tests in COVERAGE_TESTS to add them.
COVERAGE_TESTS ?= $(filter-out top_%,$(TESTS)) $(filter top_one_%,$(TESTS))
COVERAGE_BUILD := $(BUILD)/coverage-run
COVERAGE_OUT   := $(BUILD)/coverage

coverage:
	@mkdir -p $(COVERAGE_OUT)
	@started=$$(date +%s); \
	echo "coverage: running $(words $(COVERAGE_TESTS)) tests with coverage on, logs in $(COVERAGE_BUILD)/tests"; \
	$(MAKE) --no-print-directory test BUILD=$(COVERAGE_BUILD) COVERAGE=1 TESTS="$(COVERAGE_TESTS)" 2>&1 | \
	  tee $(COVERAGE_OUT)/test.log | grep -E '^(FAIL|TIMEOUT) |^[0-9]+ passed'; \
	python3 scripts/coverage.py --tests $(COVERAGE_BUILD)/tests --out $(COVERAGE_OUT) \
	  --exclude dv/coverage_exclusions.txt --plan doc/verification.rst --known-fail dv/known_fail.txt \
	  --started $$started $(COVERAGE_TESTS)

# make coverage-merge merges the counts that make test COVERAGE=1 left beside
# each test's log, without running the tests again. .ci/run uses it, because
# its test step counts coverage.
coverage-merge:
	@python3 scripts/coverage.py --tests $(TEST_OUT) --out $(COVERAGE_OUT) \
	  --exclude dv/coverage_exclusions.txt --plan doc/verification.rst --known-fail dv/known_fail.txt \
	  $(COVERAGE_TESTS)

list-tests:
	@printf '%s\n' $(TESTS)

print-%:
	@echo '$($*)'

# ---------------------------------------------------------------------------
# Lint
# ---------------------------------------------------------------------------

# Every cell set and every parameter set of the top is one job, so they run in
# parallel and the full-size top sets the time of make lint. Lint runs without
# Verilator's DFG optimizer, whose cycle breaking took 905 of 1055 s on the
# full-size top; the loops it would have broken are split or waived in
# $(WAIVERS), and make elab still fails on a real combinational loop.
LINT_VFLAGS := --quiet --lint-only -Wall -fno-dfg
LINT_CELLS := $(addprefix lint-cell-,$(shell seq $(words $(CELL_SETS))))
LINT_TOPS  := $(if $(TOP_SV),lint-top-default lint-top-minimum lint-top-layout)

lint:
	@mkdir -p $(BUILD)/lint
	@grep '^rtl/common/' $(RTL_F) > $(BUILD)/lint/common.f
	@$(MAKE) --no-print-directory -k -j$(NPROC) --output-sync=target $(LINT_TOPS) $(LINT_CELLS)
	$(if $(TOP_SV),,@echo "lint: rtl/top/bnc_top.sv is not present, so only the common cells were linted")
	@echo "lint passed"

lint-cell-%: FORCE
	@set -e; entry='$(word $*,$(CELL_SETS))'; top=$${entry%%:*}; params=$$(tr ',' ' ' <<< "$${entry#*:}"); \
	for view in sim SYNTHESIS; do \
	  defines=""; files="-f $(BUILD)/lint/common.f"; \
	  if [ $$view = SYNTHESIS ]; then defines="-DSYNTHESIS"; files="$$files -f $(MACROS_F)"; fi; \
	  echo "lint $$top $$params ($$view)"; \
	  verilator $(LINT_VFLAGS) --Mdir $(BUILD)/lint/$@-$$view $$defines $(WAIVERS) $$files \
	    --top-module $$top $$(printf -- '-G%s ' $$params); \
	  slang -q $$defines $$files --top $$top $$(printf -- '-G %s ' $$params) -f $(SLANG_F); \
	done

lint-top-%: FORCE
	@set -e; start=$$SECONDS; echo "lint bnc_top $*"; \
	verilator $(LINT_VFLAGS) --Mdir $(BUILD)/lint/$@ $(WAIVERS) -f $(RTL_F) --top-module bnc_top \
	  $(addprefix -G,$(PARAMS_$*)); \
	slang -q -f $(RTL_F) --top bnc_top $(addprefix -G ,$(PARAMS_$*)) -f $(SLANG_F); \
	echo "lint bnc_top $* done in $$((SECONDS - start)) s"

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
# Formal proofs
#
# Each run is <sby file>:<task> of formal/. A run passes only when SymbiYosys
# ends with PASS. A failed, undecided or timed-out run fails the target,
# unless formal/known_fail.txt lists it, it failed without timing out, and
# every failing line of its log and its model's design.log (an error, a
# failed assertion or an unreached cover) matches the listed pattern. Runs
# are started FORMAL_JOBS at a time, and each takes one core.
# ---------------------------------------------------------------------------

FORMAL_RUNS := bnc_fifo:depth1 bnc_fifo:depth2 bnc_fifo:depth3 bnc_fifo:depth4 bnc_fifo:depth5 \
               bnc_fifo:depth8 bnc_fifo:cover bnc_lbp_alloc:prove bnc_lbp_alloc:cover \
               bnc_fpl_link:prove bnc_fpl_link:progress bnc_fpl_link:cover \
               bnc_sla_credit:bmc bnc_sla_credit:prove bnc_sla_credit:cover \
               bnc_rrt:own bnc_rrt:cover bnc_ht_pick:prove bnc_ht_pick:cover \
               bnc_exd_sharers:prove bnc_exd_sharers:cover
FORMAL_TIMEOUT ?= 600

# Runs too long for every make formal, run by make formal-long
FORMAL_LONG_RUNS := bnc_ht:chain bnc_ht:cover
FORMAL_JOBS    ?= $(NPROC)
FORMAL_KNOWN   := formal/known_fail.txt

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@start=$$SECONDS; \
	echo "formal: $(words $(FORMAL_RUNS)) runs, $(FORMAL_JOBS) at a time, limit $(FORMAL_TIMEOUT) s each"; \
	printf '%s\n' $(FORMAL_RUNS) | xargs -P $(FORMAL_JOBS) -I{} $(MAKE) --no-print-directory formal-run FORMAL_RUN={}; \
	failed=""; known=""; \
	for run in $(FORMAL_RUNS); do \
	  result=$$(cat $(BUILD)/formal/$$(tr ':' '_' <<< $$run).result 2>/dev/null || echo MISSING); \
	  pattern=$$(awk -F' [|] ' -v run=$$run '$$1 == run { print $$2 }' $(FORMAL_KNOWN)); \
	  reason=$$(awk -F' [|] ' -v run=$$run '$$1 == run { print $$3 }' $(FORMAL_KNOWN)); \
	  log=$(BUILD)/formal/$$(tr ':' '_' <<< $$run); \
	  case "$$result" in \
	    PASS*) [ -n "$$reason" ] && echo "known failing run now passes: $$run";; \
	    FAIL*) failing=$$(grep -hsE 'error:|Assert failed|[Uu]nreached' $$log.log $$log/model/design.log); \
	           other=2; \
	           if [ -n "$$pattern" ] && [ -n "$$reason" ] && [ -n "$$failing" ]; then \
	             grep -Evq -- "$$pattern" <<< "$$failing"; other=$$?; \
	           fi; \
	           if [ $$other -eq 1 ]; then \
	             known="$$known $$run"; echo "known failing: $$run: $$reason"; \
	           else failed="$$failed $$run"; \
	             [ -n "$$reason" ] && echo "$$run fails, but not with the listed failure $$pattern"; fi;; \
	    *) failed="$$failed $$run"; [ -n "$$reason" ] && echo "$$run: $$result, not the listed failure";; \
	  esac; \
	done; \
	echo "formal: $$((SECONDS - start)) s in all"; \
	if [ -n "$$failed" ]; then echo "formal failed:$$failed"; exit 1; fi; \
	echo "formal passed$${known:+, apart from the known failures:$$known}"

formal-long:
	@$(MAKE) --no-print-directory formal FORMAL_RUNS="$(FORMAL_LONG_RUNS)" FORMAL_TIMEOUT=2400

formal-run:
	@mkdir -p $(BUILD)/formal
	@run=$(FORMAL_RUN); file=$${run%%:*}; task=$${run#*:}; \
	dir=$(abspath $(BUILD))/formal/$${file}_$$task; \
	echo "formal $$file $$task: running"; \
	run_start=$$SECONDS; \
	(cd formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$file.sby $$task) > $$dir.log 2>&1; \
	status=$$?; took=$$((SECONDS - run_start)); \
	if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $$dir.log; then \
	  echo "PASS $$took s" > $$dir.result; \
	  echo "PASS formal $$file $$task ($$took s)"; \
	elif [ $$status -eq 124 ]; then \
	  echo "TIMEOUT $$took s" > $$dir.result; \
	  echo "TIMEOUT formal $$file $$task, time limit of $(FORMAL_TIMEOUT) s reached, see $$dir.log"; \
	else \
	  echo "FAIL $$took s" > $$dir.result; \
	  grep -E 'summary: +(failed|counterexample|engine)|Assert failed|unreached' $$dir.log | head -8; \
	  echo "FAIL formal $$file $$task ($$took s), see $$dir.log"; \
	fi

# ---------------------------------------------------------------------------
# Protocol models and mutants
# ---------------------------------------------------------------------------

model:
	$(MAKE) -C model

# Each mutant builds its own test with one job, so run one mutant per core
MUTANT_JOBS    ?= $(NPROC)
MUTANT_TIMEOUT ?= 900

mutants:
	@python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --set VL_JOBS=1

# ---------------------------------------------------------------------------
# Synthesis and timing
#
# make synth TOP=<module> PARAMS="<name>=<value> ..." synthesizes one module
# to the ASAP7 RVT cells of the slow corner and checks setup and hold at the
# slow (SS) and fast (FF) corners, with the RAM macros as black boxes that
# keep their Liberty timing. Interface ports of the module become flat ports.
# Maximum port delays come from syn/<module>.sdc, as for bnc_top, or else
# from the module's rows in syn/port_budgets.tsv, as for every unit. A module
# in neither gets SYN_IO_PERCENT of the period. Minimum port delays are 0 ps,
# as in syn/bnc_top.sdc. abc maps to SYN_ABC_PS, the period less the
# flip-flop clock to output and setup times. Without TOP, bnc_top is taken at
# its default parameters. With SYN_KEEP_UNITS=1, the default for bnc_top,
# each instance in the top is optimized and mapped on its own and the
# netlist is flattened after mapping. The units are then mapped in separate Yosys runs,
# SYN_JOBS at a time, and joined into one netlist for timing.
# SYN_ABC_SIZE_ITERATIONS bounds the gate sizing steps of abc, whose default
# is 1000.
# ---------------------------------------------------------------------------

TOP            ?= bnc_top
PARAMS         ?= $(if $(filter bnc_top,$(TOP)),$(PARAMS_default))
SYN_CLOCK_PS   ?= 1667
SYN_ABC_PS     ?= $(shell echo $$(( $(SYN_CLOCK_PS) - 150 )))
SYN_IO_PERCENT ?= 30
SYN_PATHS      ?= 40
SYN_KEEP_UNITS ?= $(if $(filter bnc_top,$(TOP)),1,0)
SYN_JOBS       ?= 2
SYN_ABC_SIZE_ITERATIONS ?= 1000
SYN_DIR        := $(BUILD)/syn/$(TOP)$(subst $(space),,$(subst =,_,$(addprefix _,$(PARAMS))))
ASAP7_NLDM     := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_GZ_LIBS    := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
SYN_FAST_GZ_LIBS := AO_RVT_FF_nldm_211120 INVBUF_RVT_FF_nldm_220122 OA_RVT_FF_nldm_211120 SIMPLE_RVT_FF_nldm_211120
SYN_LIB_FILES  := $(patsubst %,$(BUILD)/syn/lib/asap7sc7p5t_%.lib,$(SYN_GZ_LIBS) $(SYN_FAST_GZ_LIBS))
SYN_ENV         = SYN_TOP=$(TOP) SYN_PARAMS="$(PARAMS)" SYN_OUT=$(SYN_DIR) SYN_CLOCK_PS=$(SYN_CLOCK_PS) SYN_ABC_PS=$(SYN_ABC_PS) \
                  SYN_IO_PERCENT=$(SYN_IO_PERCENT) SYN_PATHS=$(SYN_PATHS) SYN_MACROS="$(MACROS)" SYN_KEEP_UNITS=$(SYN_KEEP_UNITS) \
                  SYN_ABC_SIZE_ITERATIONS=$(SYN_ABC_SIZE_ITERATIONS) \
                  SYN_STD_LIBS="$(patsubst %,$(BUILD)/syn/lib/asap7sc7p5t_%.lib,$(SYN_GZ_LIBS)) \
                                $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" \
                  SYN_FAST_LIBS="$(patsubst %,$(BUILD)/syn/lib/asap7sc7p5t_%.lib,$(SYN_FAST_GZ_LIBS)) \
                                 $(ASAP7_NLDM)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib" \
                  SYN_MACRO_LIBS="$(patsubst %,$(ASAP7_NLDM)/%.lib,$(MACROS))"

$(BUILD)/syn/lib/asap7sc7p5t_%.lib:
	@test -d "$(ASAP7_NLDM)" || { echo "synth: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
	@mkdir -p $(@D)
	@gunzip -c $(ASAP7_NLDM)/asap7sc7p5t_$*.lib.gz > $@.tmp$$$$ && mv $@.tmp$$$$ $@

.PHONY: synth

synth: $(SYN_LIB_FILES)
	@mkdir -p $(SYN_DIR)
	@set -e; export $(SYN_ENV) TERM=xterm TMPDIR=/tmp SYN_START=$$(date +%s); \
	if [ "$(SYN_KEEP_UNITS)" = 1 ]; then \
	  SYN_STAGE=split yosys -q -l $(SYN_DIR)/synth.log -c syn/synth.tcl; \
	  echo "synth: units written after $$(( $$(date +%s) - SYN_START )) s, mapping $(SYN_JOBS) at a time"; \
	  cut -d' ' -f1 $(SYN_DIR)/units.txt | xargs -P $(SYN_JOBS) -I{} bash -c \
	    'SYN_STAGE=unit SYN_UNIT={} yosys -q -l $(SYN_DIR)/unit_{}.log -c syn/synth.tcl && \
	     echo "synth: unit {} mapped after $$(( $$(date +%s) - SYN_START )) s"'; \
	  SYN_STAGE=join yosys -q -l $(SYN_DIR)/join.log -c syn/synth.tcl; \
	else \
	  SYN_STAGE=all yosys -q -l $(SYN_DIR)/synth.log -c syn/synth.tcl; \
	fi; \
	echo "synth: netlist written after $$(( $$(date +%s) - SYN_START )) s"
	set -o pipefail; $(SYN_ENV) sta -no_init -exit syn/sta.tcl | tee $(SYN_DIR)/sta.log

# make sta TOP=<module> times the netlist of the last make synth run again,
# for example after a change to the module's SDC
.PHONY: sta

sta: $(SYN_LIB_FILES)
	@test -s $(SYN_DIR)/netlist.v || { echo "sta: no netlist in $(SYN_DIR), run make synth first"; exit 1; }
	set -o pipefail; $(SYN_ENV) sta -no_init -exit syn/sta.tcl | tee $(SYN_DIR)/sta.log
