# Equivalence proofs of the mutants listed in dv/mutants/equivalent.tsv, and the planted faults they must refute

.PHONY: mutant-proofs

mutant-proofs:
	@mkdir -p $(BUILD)/mutants
	@python3 dv/mutants/mz_mutants.py prove --planted | tee $(BUILD)/mutants/proofs.txt
