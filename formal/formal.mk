# Formal proofs, one SymbiYosys job per .sby file in formal/. A job with
# tasks runs them JOBS at a time, with FORMAL_TIMEOUT for each round, and
# passes only when every task passes.

BUILD ?= build
FORMAL_DIR := formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS := $(sort $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby))))
# The divisor proof takes about 7 minutes alone since P takes the squares of
# the filtered symbols, and up to 15 on a loaded machine
FORMAL_TIMEOUT ?= 1800
FORMAL_PROGRAMS := sby yosys yosys-smtbmc yices-smt2 bitwuzla timeout

.PHONY: formal

formal:
	@for program in $(FORMAL_PROGRAMS); do \
	  command -v $$program > /dev/null || { echo "formal: $$program is not on PATH"; exit 1; }; \
	done
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no .sby file in $(FORMAL_DIR)"; exit 1; }
	@rm -rf $(FORMAL_BUILD)
	@mkdir -p $(FORMAL_BUILD)
	@build=$$(cd $(FORMAL_BUILD) && pwd); \
	passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  echo "formal: $$job running"; \
	  start=$$(date +%s); \
	  rc=0; \
	  tasks=$$(awk '/^\[tasks\]/ { t = 1; next } /^\[/ { t = 0 } t && NF && !/^#/ { print $$1 }' \
	    "$(FORMAL_DIR)/$$job.sby"); \
	  if [ -n "$$tasks" ]; then \
	    rounds=$$(( ($$(echo $$tasks | wc -w) + $(JOBS) - 1) / $(JOBS) )); \
	    ( cd $(FORMAL_DIR) && timeout $$(( $(FORMAL_TIMEOUT) * rounds )) \
	      sby -f -j $(JOBS) --prefix "$$build/$$job" "$$job.sby" ) > "$$build/$$job.log" 2>&1 || rc=$$?; \
	    dirs=$$(for task in $$tasks; do echo "$$build/$${job}_$$task"; done); \
	  else \
	    ( cd $(FORMAL_DIR) && timeout $(FORMAL_TIMEOUT) sby -f -d "$$build/$$job" "$$job.sby" ) \
	      > "$$build/$$job.log" 2>&1 || rc=$$?; \
	    dirs="$$build/$$job"; \
	  fi; \
	  seconds=$$(( $$(date +%s) - start )); \
	  status=PASS; \
	  for dir in $$dirs; do \
	    task_status=$$(head -n 1 "$$dir/status" 2>/dev/null | cut -d ' ' -f 1 || true); \
	    [ "$$task_status" = "PASS" ] || status="$${task_status:-NONE} in $$(basename $$dir)"; \
	  done; \
	  if [ "$$rc" -eq 0 ] && [ "$$status" = "PASS" ]; then \
	    echo "formal: PASS $$job ($$seconds s)"; \
	    passed=$$((passed + 1)); \
	  else \
	    echo "formal: FAIL $$job (exit $$rc, status '$$status', $$seconds s, log $(FORMAL_BUILD)/$$job.log)"; \
	    grep -E 'failed assertion|ERROR|Assert failed' "$$build/$$job.log" | head -n 5 || true; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee "$$build/summary.txt"; \
	test "$$failed" -eq 0
