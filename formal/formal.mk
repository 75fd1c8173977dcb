# FORMAL
# Every default task of every proof job runs in its own folder under build/formal, FORMAL_PARALLEL
# at a time, and FORMAL_ONLY picks tasks by a pattern on "JOB TASK". A task passes only when the
# prover exits 0 and reports PASS; a counterexample, an error, an undecided proof or a time-out
# fails it.
FORMAL_JOBS ?= $(sort $(wildcard formal/*/*.sby))
FORMAL_TIMEOUT ?= 1200
FORMAL_PARALLEL ?= 2
FORMAL_ONLY ?= .

.PHONY: formal
formal:
	@mkdir -p build/formal
	@for job in $(FORMAL_JOBS); do \
	  tasks=$$(sby --dumpdefaults $$job); \
	  for task in $${tasks:-default}; do echo "$$job $$task"; done; \
	done | grep -E '$(FORMAL_ONLY)' | xargs -P $(FORMAL_PARALLEL) -L 1 sh -c 'bash formal/run_task.sh "$$0" "$$1" $(FORMAL_TIMEOUT)'
