# FORMAL
# Every default task of every proof job runs in its own folder under FORMAL_LOGS, FORMAL_PARALLEL
# at a time, and FORMAL_ONLY picks tasks by a pattern on "JOB TASK". A task passes only when the
# prover exits 0 and reports PASS. A counterexample, an error or an undecided proof fails it, and so
# does a process of it that takes more than FORMAL_CPU_LIMIT CPU seconds or a task that takes more
# than FORMAL_TIMEOUT seconds. A whole run over FORMAL_CPU_BUDGET CPU minutes fails too. formal.log
# holds a line a task and the summary.
FORMAL_JOBS ?= $(sort $(wildcard formal/*/*.sby))
FORMAL_LOGS ?= build/formal
FORMAL_CPU_LIMIT ?= 420
FORMAL_TIMEOUT ?= 3600
FORMAL_PARALLEL ?= $(JOBS)
FORMAL_ONLY ?= .
FORMAL_CPU_BUDGET ?= 34

.PHONY: formal planted
formal:
	@rm -rf $(FORMAL_LOGS) && mkdir -p $(FORMAL_LOGS)
	@set -o pipefail; start=$$(date +%s); \
	for job in $(FORMAL_JOBS); do \
	  tasks=$$(sby --dumpdefaults $$job) || { echo "$$job default"; continue; }; \
	  for task in $${tasks:-default}; do echo "$$job $$task"; done; \
	done | grep -E '$(FORMAL_ONLY)' > $(FORMAL_LOGS)/tasks.txt; \
	xargs -P $(FORMAL_PARALLEL) -L 1 bash formal/run_task.sh $(FORMAL_LOGS) \
	  $(FORMAL_CPU_LIMIT) $(FORMAL_TIMEOUT) \
	  < $(FORMAL_LOGS)/tasks.txt | tee $(FORMAL_LOGS)/formal.log; \
	awk -F '\t' -v tasks=$$(wc -l < $(FORMAL_LOGS)/tasks.txt) -v budget=$(FORMAL_CPU_BUDGET) \
	  -v wall=$$(($$(date +%s) - start)) ' \
	  { cpu += $$6; if ($$1 == "PASS") passed++ } \
	  END { \
	    failed = tasks - passed; \
	    over = cpu / 60 > budget; \
	    printf "%s formal: %d tasks, %d passed, %d failed, %.1f CPU minutes (budget %d), %.1f minutes\n", \
	      (failed || over || !tasks) ? "FAIL" : "PASS", tasks, passed, failed, cpu / 60, budget, wall / 60; \
	    exit (failed || over || !tasks) \
	  }' $(FORMAL_LOGS)/results.tsv | tee -a $(FORMAL_LOGS)/formal.log

# Deliberate test bugs of formal/planted.tsv, each applied to a copy of the tree. Outside CI.
PLANTED_LOGS ?= build/planted

planted:
	@$(PYTHON) formal/planted.py --work $(PLANTED_LOGS) $(PLANTED_ONLY)
