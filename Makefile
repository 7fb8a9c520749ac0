# Musanze-EC checks

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.NOTPARALLEL:

BUILD := build
JOBS ?= $(shell nproc)

# Design, and the models of the PDK macros that synthesis keeps as black boxes
TOP := mz_top
RTL_F := rtl/mz_rtl.f
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_F := rtl/mz_sim_models.f
MACRO_MODELS := $(if $(wildcard $(MACRO_F)),$(shell cat $(MACRO_F)))
BLACKBOXES := $(basename $(notdir $(MACRO_MODELS)))

# Shipped builds and their parameters
BUILDS := full reduced
PARAMS_full := NUM_PAIRS=4 LANES=16
PARAMS_reduced := NUM_PAIRS=1 LANES=16

# Testbenches: the top level, and each unit folder under dv/unit with a tb.f.
# A unit bench dv/unit/U has its top mz_U_tb around mz_U, unless DUT_U names
# another module, and its tests in dv/unit/U/tests.list.
BENCHES := top b2b $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f)))
FILES_top := $(RTL_F) $(wildcard $(MACRO_F)) rtl/mz_checkers.f dv/tb.f
TB_TOP_top := mz_tb
DUT_top := $(TOP)
DUT_viterbi := mz_tcs_viterbi
TESTS_top := dv/tests/tests.list

# Two chips back to back through the loop channel
FILES_b2b := $(RTL_F) $(wildcard $(MACRO_F)) rtl/mz_checkers.f dv/b2b/tb.f
TB_TOP_b2b := mz_b2b_tb
DUT_b2b := $(TOP)
TESTS_b2b := dv/b2b/tests.list
SOURCES_b2b := dv/b2b/mz_b2b_channel.c dv/b2b/mz_b2b_float.c dv/b2b/mz_b2b_flip.c
# Back-to-back runs at the specification's lengths, for a release (make link)
FILES_link := $(FILES_b2b)
TB_TOP_link := $(TB_TOP_b2b)
DUT_link := $(DUT_b2b)
TESTS_link := dv/b2b/link.list
SOURCES_link := $(SOURCES_b2b)
# A link run is about 150,000 frames, which can take hours on a loaded machine
LINK_TIMEOUT ?= 21600

bench_files = $(or $(FILES_$(1)),dv/unit/$(1)/tb.f)
bench_tests = $(or $(TESTS_$(1)),dv/unit/$(1)/tests.list)
bench_top = $(or $(TB_TOP_$(1)),mz_$(1)_tb)
bench_dut = $(or $(DUT_$(1)),mz_$(1))
bench_env = TB_FILELISTS="$(call bench_files,$(1))" TB_TOP=$(call bench_top,$(1)) \
  TB_SOURCES="$(TB_SOURCES) $(SOURCES_$(1))" \
  DUT=$(call bench_dut,$(1)) SIM_CACHE=$(BUILD)/test/$(1)/cache

TB_SOURCES := dv/model/mz_model.c
KNOWN_FAILURES := dv/tests/known_failures.list
# Each test's cycle budget stops a hung test. The wall-clock limit only stops
# a stuck simulator, so it leaves room for a loaded or small machine.
TEST_TIMEOUT ?= 3600

# Macro models fill their memories with random words in the random-start pass
RANDOM_START_DEFINES := MZ_RAM_RANDOM_INIT
export TB_SOURCES TEST_TIMEOUT RANDOM_START_DEFINES

# Every run of the long steps takes one of JOBS slots in make ci
SLOT := dv/mz_slot.sh

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include formal/formal.mk
include dv/mutants/proofs/proofs.mk

# Programs that the checks call
PROGRAMS := verilator slang gcc python3 shuf timeout xargs awk flock $(TOOL_PROGRAMS)

COUNT_LINE := ^[0-9]+ passed, [0-9]+ failed$$
TEST_LIST = sed -e 's/\#.*//' -e '/^[[:space:]]*$$/d'

.PHONY: ci check-tools lint elab selftest test coverage mutants link loops b2b-model b2b-duplex-model clean

# The short steps run first, one after another. The long steps then run side
# by side, and their runs share one pool of JOBS slots, so that the machine
# stays busy until the last run ends and no run's time limit starts before
# it has a core. A step fails when it exits with an error, even if its count
# line shows no failure, and a step that keeps a summary fails without one.
CI := $(BUILD)/ci
CI_FIRST := lint selftest
CI_STEPS := mutants formal test coverage elab
CI_SUMMARY_selftest := $(BUILD)/selftest/summary.txt
CI_SUMMARY_test := $(BUILD)/test/summary.txt
CI_SUMMARY_coverage := $(BUILD)/coverage/summary.txt
CI_SUMMARY_formal := $(BUILD)/formal/summary.txt
CI_SUMMARY_mutants := $(BUILD)/mutants/summary.txt

# Step $$step with its output in $(CI)/STEP.log and its exit status and time in $(CI)/STEP.status
CI_RUN = start=$$(date +%s); \
  status=0; \
  $(MAKE) --no-print-directory $$step 2>&1 | tee $(CI)/$$step.log | sed -u "s/^/[$$step] /" || status=$$?; \
  echo "$$status $$(( $$(date +%s) - start ))" > $(CI)/$$step.status

ci: check-tools
	@rm -rf $(CI) $(foreach step,$(CI_FIRST) $(CI_STEPS),$(CI_SUMMARY_$(step)))
	@mkdir -p $(CI)/slots
	@echo $(JOBS) > $(CI)/slots/count
	@for step in $(CI_FIRST); do \
	  $(CI_RUN); \
	  [ "$$status" -eq 0 ] || { echo "ci: $$step failed, so no other step is run"; exit 1; }; \
	done
	@echo "ci: $(CI_STEPS) side by side in $(JOBS) slots"
	@export MZ_SLOTS=$$(cd $(CI)/slots && pwd); \
	for step in $(CI_STEPS); do \
	  { $(CI_RUN); } & \
	done; \
	wait
	@for step in $(CI_FIRST) $(CI_STEPS); do \
	  read -r status seconds < $(CI)/$$step.status || { status=1; seconds=0; }; \
	  case $$step in \
	    selftest) summary=$(CI_SUMMARY_selftest) ;; \
	    test) summary=$(CI_SUMMARY_test) ;; \
	    coverage) summary=$(CI_SUMMARY_coverage) ;; \
	    formal) summary=$(CI_SUMMARY_formal) ;; \
	    mutants) summary=$(CI_SUMMARY_mutants) ;; \
	    *) summary= ;; \
	  esac; \
	  if [ -z "$$summary" ]; then \
	    count="$$(( status == 0 )) passed, $$(( status != 0 )) failed"; \
	  else \
	    count=$$(grep -E '$(COUNT_LINE)' $$summary 2> /dev/null | tail -n 1 || true); \
	  fi; \
	  echo "$$step $$status $$seconds $${count:-none}"; \
	done | awk ' \
	  { p = $$4 + 0; f = $$6 + 0; note = "" } \
	  $$4 == "none" { f = 1; note = ", no count line" } \
	  $$2 != 0 && f == 0 { f = 1; note = ", exit status " $$2 } \
	  { printf "ci: %-8s %5d s  %d passed, %d failed%s\n", $$1, $$3, p, f, note; passed += p; failed += f } \
	  END { printf "ci: %d passed, %d failed\n", passed, failed; exit failed > 0 }'

check-tools:
	@for program in $(PROGRAMS); do \
	  command -v $$program > /dev/null || { echo "check-tools: $$program is not on PATH"; exit 1; }; \
	done
	@echo "check-tools: $(PROGRAMS) found"

# Verilator and slang on each shipped build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "lint: Verilator, $* build ($(PARAMS_$*))"
	verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(PARAMS_$*)) \
	  $(LINT_WAIVERS) -f $(RTL_F) $(MACRO_MODELS)
	@echo "lint: slang, $* build ($(PARAMS_$*))"
	slang -q --top $(TOP) $(addprefix -G,$(PARAMS_$*)) -Wextra -Werror -f $(RTL_F) $(MACRO_MODELS)

# Synthesis reads each shipped build
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "elab: synthesis lint, $* build ($(PARAMS_$*))"
	$(SLOT) $(call SYNTH_LINT,$(RTL_F),$(PARAMS_$*))

# Results of the runs listed in $(1)/runs, from $(1)/results and the error messages
# kept in the log folders $(2), into $(1)/summary.txt. A failed run of a listed test
# is reported but not counted when it ended normally and each of its errors is a
# check listed for it. A run with no result fails.
COUNT_RUNS = python3 dv/mz_count_runs.py --known $(or $(wildcard $(KNOWN_FAILURES)),/dev/null) \
	  $(1)/runs $(1)/results $(2) | tee $(1)/summary.txt

# Every line of every bench's list from random initial state, and the first
# seed of each test also from the simulator's unknown initial state. The
# back-to-back runs take minutes each, so they run from random state only.
RANDOM_ONLY_BENCHES := b2b link

# The back-to-back runs are the longest, so their bench starts first
test: $(addprefix test-,$(filter b2b,$(BENCHES)) $(filter-out b2b,$(BENCHES)))
	@cat $(addsuffix /runs,$(addprefix $(BUILD)/test/,$(BENCHES))) > $(BUILD)/test/runs
	@cat $(addsuffix /results,$(addprefix $(BUILD)/test/,$(BENCHES))) > $(BUILD)/test/results
	@$(call COUNT_RUNS,$(BUILD)/test,$(addsuffix /logs,$(addprefix $(BUILD)/test/,$(BENCHES))))

test-%:
	@rm -rf $(BUILD)/test/$*
	@mkdir -p $(BUILD)/test/$*
	@grep -rqE '^\s*module\s+$(call bench_dut,$*)\b' rtl \
	  || { echo "test: no module $(call bench_dut,$*) in rtl/ to start from random state"; exit 1; }
	@$(TEST_LIST) $(call bench_tests,$*) > $(BUILD)/test/$*/list
	@awk '!seen[$$1]++' $(BUILD)/test/$*/list > $(BUILD)/test/$*/first
	@sed 's/^/$(SIM_RANDOM_START) /' $(BUILD)/test/$*/list \
	  | cat $(if $(filter $*,$(RANDOM_ONLY_BENCHES)),,$(BUILD)/test/$*/first) - > $(BUILD)/test/$*/runs
	@touch $(BUILD)/test/$*/results
	@echo "test: building the $* testbench"
	@$(call bench_env,$*) $(SLOT) $(call SIM_BUILD,$(BUILD)/test/$*) | tee $(BUILD)/test/$*/build.txt
	@if grep -q '^BUILT' $(BUILD)/test/$*/build.txt; then \
	  echo "test: $$(wc -l < $(BUILD)/test/$*/runs) runs of the $* testbench on $(JOBS) cores"; \
	  { $(call bench_env,$*) xargs -r -P $(JOBS) -L 1 $(SLOT) $(SIM_RUN) $(BUILD)/test/$* \
	      < $(BUILD)/test/$*/runs || true; } | tee $(BUILD)/test/$*/results; \
	else \
	  cat $(BUILD)/test/$*/logs/build.log; \
	fi

# The back-to-back tests at full length, outside make ci
link:
	@$(MAKE) --no-print-directory test-link TEST_TIMEOUT=$(LINK_TIMEOUT)
	@$(call COUNT_RUNS,$(BUILD)/test/link,$(BUILD)/test/link/logs)

# Line, branch and cover-point coverage of the RTL with Verilator, on the tests of
# dv/tests/coverage.list, the benches side by side. Any failed run, missing data,
# figure under target or cover point never hit (unless listed as known) fails the
# target.
COVERAGE := $(BUILD)/coverage
COVERAGE_LIST := dv/tests/coverage.list
COVERAGE_BENCHES = $(sort $(shell $(TEST_LIST) $(COVERAGE_LIST) | awk '{ print $$1 }'))
COVERAGE_EXCLUSIONS := dv/mz_coverage_exclusions.tsv
KNOWN_UNCOVERED := dv/tests/known_uncovered.list

coverage:
	@rm -rf $(COVERAGE)
	@mkdir -p $(COVERAGE)
	@test -n "$(COVERAGE_BENCHES)" || { echo "coverage: FAIL no tests in $(COVERAGE_LIST)"; exit 1; }
	@for bench in $(COVERAGE_BENCHES); do \
	  { $(MAKE) --no-print-directory coverage-$$bench; echo $$? > $(COVERAGE)/$$bench.status; } & \
	done; \
	wait; \
	status=0; \
	for bench in $(COVERAGE_BENCHES); do \
	  [ "$$(cat $(COVERAGE)/$$bench.status 2> /dev/null)" = 0 ] || { echo "coverage: $$bench failed"; status=1; }; \
	done; \
	echo "coverage: merging $(COVERAGE_BENCHES)"; \
	python3 dv/mz_coverage_report.py --exclusions $(COVERAGE_EXCLUSIONS) --known $(KNOWN_UNCOVERED) \
	  --out $(COVERAGE)/report.txt $(COVERAGE)/*/data/*.dat || status=1; \
	grep -E '^(line|branch|cover)' $(COVERAGE)/report.txt > $(COVERAGE)/summary.txt || status=1; \
	awk -v failed=$$status 'END { printf "%d passed, %d failed\n", 1 - failed, failed }' /dev/null \
	  | tee -a $(COVERAGE)/summary.txt; \
	exit $$status

coverage-%:
	@mkdir -p $(COVERAGE)
	@$(TEST_LIST) $(COVERAGE_LIST) | awk '$$1 == "$*" { $$1 = ""; sub(/^ /, ""); print }' \
	  > $(COVERAGE)/$*.list
	@JOBS=$(JOBS) KNOWN_FAILURES=$(KNOWN_FAILURES) TB_SOURCES="$(TB_SOURCES) $(SOURCES_$*)" \
	  dv/mz_coverage.sh $(COVERAGE)/$* $(call bench_top,$*) $(COVERAGE)/$*.list \
	  $(call bench_files,$*)

# Known-answer checks of the C model
selftest:
	@mkdir -p $(BUILD)/selftest
	gcc -O2 -Wall -Wextra -Werror -std=c99 -Idv/model -o $(BUILD)/selftest/mz_model_selftest \
	  dv/model/mz_model_selftest.c dv/model/mz_model.c
	@$(BUILD)/selftest/mz_model_selftest 2> $(BUILD)/selftest/stderr.log | tee $(BUILD)/selftest/summary.txt

# Data mode of the C model back to back on a test loop. B2B_MODEL_PROGRAM=timing
# runs the timing loop study of the floating-point chain instead.
B2B_MODEL_LOOP ?= short
B2B_MODEL_ARGS ?=
B2B_MODEL_PROGRAM ?= link
b2b-model:
	@mkdir -p $(BUILD)/b2b-model
	gcc -O2 -Wall -Wextra -Werror -std=c99 -D_DEFAULT_SOURCE -Idv/model -Idv/b2b \
	  -o $(BUILD)/b2b-model/mz_b2b_model_$(B2B_MODEL_PROGRAM) dv/b2b/mz_b2b_model_$(B2B_MODEL_PROGRAM).c \
	  dv/b2b/mz_b2b_harness.c dv/model/mz_model.c dv/b2b/mz_b2b_channel.c -lm
	@$(BUILD)/b2b-model/mz_b2b_model_$(B2B_MODEL_PROGRAM) -loop $(B2B_MODEL_LOOP) $(B2B_MODEL_ARGS) \
	  | tee $(BUILD)/b2b-model/$(subst link_,,$(B2B_MODEL_PROGRAM)_)$(B2B_MODEL_LOOP).txt

# Full-duplex training of b2b_duplex_* on the C model alone, with the ERLE of both ends
b2b-duplex-model:
	@mkdir -p $(BUILD)/b2b-model
	gcc -O2 -Wall -Wextra -Werror -std=c99 -D_DEFAULT_SOURCE -Idv/model -Idv/b2b \
	  -o $(BUILD)/b2b-model/mz_b2b_model_duplex dv/b2b/mz_b2b_model_duplex.c dv/b2b/mz_b2b_harness.c \
	  dv/model/mz_model.c dv/b2b/mz_b2b_channel.c -lm
	@$(BUILD)/b2b-model/mz_b2b_model_duplex -loop $(B2B_MODEL_LOOP) $(B2B_MODEL_ARGS) \
	  | tee $(BUILD)/b2b-model/duplex_$(B2B_MODEL_LOOP).txt

# Test loop tables in dv/tests/cases, with the generator's checks
loops:
	python3 dv/loops/mz_loops.py --b2b

# Deliberate one-line faults in copies of the RTL, each run against its test.
# MUTANT_ARGS passes options such as --unit to the runner.
# The baseline runs keep their own compiled images, because make test clears
# its own while both run in make ci.
mutants:
	@mkdir -p $(BUILD)/mutants
	@{ $(foreach b,$(BENCHES),echo '$(call bench_tests,$(b))|$(call bench_env,$(b)) SIM_CACHE=$(BUILD)/mutants/cache/$(b)';) } \
	  > $(BUILD)/mutants/benches
	@python3 dv/mutants/mz_mutants.py run --jobs $(JOBS) --runner $(SIM_RUN) \
	  --benches $(BUILD)/mutants/benches $(MUTANT_ARGS) | tee $(BUILD)/mutants/summary.txt

clean:
	rm -rf $(BUILD)
