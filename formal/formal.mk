# Formal proofs, one SymbiYosys job per .sby file in formal/. Every task of
# a job runs on its own, JOBS at a time in the slots of the job pool, with
# FORMAL_TIMEOUT from its start, and a job passes only when every task passes.

BUILD ?= build
SLOT ?= dv/mz_slot.sh
FORMAL_DIR := formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
# The divisor proof takes about 7 minutes alone since P takes the squares of
# the filtered symbols, and up to 15 on a loaded machine
FORMAL_TIMEOUT ?= 3600
FORMAL_PROGRAMS := sby yosys yosys-smtbmc yices-smt2 bitwuzla timeout flock

# Longest proofs first, so that none of them starts last
FORMAL_FIRST := mz_nlms_divisor mz_rx_schedule mz_tcs_pm_spread
FORMAL_ORDER := $(filter $(FORMAL_FIRST),$(FORMAL_JOBS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_JOBS))

.PHONY: formal

formal:
	@for program in $(FORMAL_PROGRAMS); do \
	  command -v $$program > /dev/null || { echo "formal: $$program is not on PATH"; exit 1; }; \
	done
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no .sby file in $(FORMAL_DIR)"; exit 1; }
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@build=$$(cd $(FORMAL_BUILD) && pwd); \
	for job in $(FORMAL_ORDER); do \
	  tasks=$$(awk '/^\[tasks\]/ { t = 1; next } /^\[/ { t = 0 } t && NF && !/^#/ { print $$1 }' \
	    "$(FORMAL_DIR)/$$job.sby"); \
	  if [ -n "$$tasks" ]; then \
	    for task in $$tasks; do echo "$$job $$task"; done; \
	  else \
	    echo "$$job"; \
	  fi; \
	done > "$$build/runs"; \
	echo "formal: $$(wc -l < $$build/runs) proofs of $(words $(FORMAL_JOBS)) jobs on $(JOBS) cores"; \
	{ FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) xargs -r -P $(JOBS) -L 1 $(SLOT) $(FORMAL_DIR)/mz_formal_run.sh "$$build" \
	    < "$$build/runs" || true; } | tee "$$build/results" | sed -u 's/^/formal: proof /'; \
	passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  runs=$$(awk -v job=$$job '$$1 == job' "$$build/runs" | wc -l); \
	  done_ok=$$(awk -v job=$$job '{ split($$2, label, ":") } label[1] == job && $$1 == "PASS"' \
	    "$$build/results" | wc -l); \
	  seconds=$$(awk -v job=$$job '{ split($$2, label, ":") } label[1] == job { s += $$3 } END { print s + 0 }' \
	    "$$build/results"); \
	  if [ "$$runs" -gt 0 ] && [ "$$done_ok" -eq "$$runs" ]; then \
	    echo "formal: PASS $$job ($$seconds s)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "formal: FAIL $$job ($$done_ok of $$runs proofs passed, $$seconds s, logs $(FORMAL_BUILD)/$$job*.log)"; \
	    cat "$$build/$$job"*.log | grep -E 'failed assertion|ERROR|Assert failed' | head -n 5 || true; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee "$$build/summary.txt"; \
	test "$$failed" -eq 0
