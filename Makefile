SHELL := bash
BUILDS := central standalone
JOBS ?= $(shell nproc)
PYTHON ?= python3
MACRO_MODELS := rtl/common/sim/fakeram.f

.PHONY: all lint test test-long mutants mutants-draw
all: lint test elab

include tools/tools.mk
include tools/pnr.mk
include formal/formal.mk
include dv/mutants/equivalence/equivalence.mk

# LINT
FORMAT_FILES = $(shell find rtl dv/checkers -name '*.v' -o -name '*.sv' | sort)

lint:
	@mkdir -p build/lint
	@status=0; \
	for build in $(BUILDS); do \
	  log=build/lint/verilator_$$build.log; \
	  if verilator --lint-only -Wall --top-module gctp_$$build -f rtl/$$build.f \
	       -f $(MACRO_MODELS) rtl/lint/waivers.vlt > $$log 2>&1; then \
	    echo "PASS lint verilator $$build"; \
	  else \
	    echo "FAIL lint verilator $$build (see $$log)"; \
	    grep -E '^%(Warning|Error)' $$log | head -20; \
	    status=1; \
	  fi; \
	  log=build/lint/slang_$$build.log; \
	  if slang --quiet --top gctp_$$build -f rtl/$$build.f -f $(MACRO_MODELS) \
	       -f rtl/lint/slang_waivers.f -Wextra -Werror > $$log 2>&1; then \
	    echo "PASS lint slang $$build"; \
	  else \
	    echo "FAIL lint slang $$build (see $$log)"; \
	    grep -E '(warning|error):' $$log | head -20; \
	    status=1; \
	  fi; \
	done; \
	unformatted=""; \
	for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || unformatted="$$unformatted $$file"; \
	done; \
	if [ -z "$$unformatted" ]; then \
	  echo "PASS format"; \
	else \
	  echo "FAIL format:$$unformatted"; \
	  status=1; \
	fi; \
	exit $$status

# TESTS
# CI runs the seeds given by seed= in the test list. The long run adds those given by long= and
# keeps its logs apart.
TEST_LOGS ?= build/test
LONG_LOGS ?= build/test-long

test:
	@$(PYTHON) dv/run_tests.py --jobs $(JOBS) --logs $(TEST_LOGS)

test-long:
	@$(PYTHON) dv/run_tests.py --long --jobs $(JOBS) --logs $(LONG_LOGS)

test-long-%:
	@$(PYTHON) dv/run_tests.py --long --logs $(LONG_LOGS) $*

test-%:
	@$(PYTHON) dv/run_tests.py --logs $(TEST_LOGS) $*

# TARGETS OF THE SPECIFICATION
.PHONY: prescale-accuracy
prescale-accuracy:
	@$(PYTHON) dv/run_tests.py --logs $(TEST_LOGS) prescale_accuracy
	@grep '^segment' $(TEST_LOGS)/prescale_accuracy.log

# MUTANTS
# Draws add rows to the table and never change existing ones.
MUTANT_COUNT ?= 30
MUTANT_SEED ?= 1
MUTANT_FILES ?= .

mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS)

mutants-draw:
	@$(PYTHON) dv/mutants/draw.py --count $(MUTANT_COUNT) --seed $(MUTANT_SEED) \
	  --files '$(MUTANT_FILES)'

# COVERAGE
# Lines and branches come from the runs of dv/coverage/runs.list, and the model's cover goals from
# the last make test, which must have run first in the same TEST_LOGS.
.PHONY: coverage
coverage:
	@$(PYTHON) dv/coverage/run.py --jobs $(JOBS) --test-logs $(TEST_LOGS)
