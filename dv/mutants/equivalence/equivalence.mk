# MUTANT EQUIVALENCE
# Every proof job dv/mutants/equivalence/<id>.eqy proves its mutant equivalent to the design.
.PHONY: mutants-equivalence
mutants-equivalence:
	@$(PYTHON) dv/mutants/prove.py --jobs $(JOBS)
