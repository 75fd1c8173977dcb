# SIMULATOR
# The test scripts set files, seed and plusargs for each run. The design under test (dut) starts
# from a random two-state value in every flop and memory, drawn from the seed. Each run takes one
# thread, because the runners already start one run per core and extra threads cost CPU time
# without saving wall time. No compile cache is given, because Poppy ignores --cache under
# --two-state and every test sets a dut.
SIM_RUN = poppy sim -f "$$files" --top tb --seed "$$seed" --threads 1 --build-threads 1 \
  $${dut:+--two-state=random:"$$seed" --two-state-module "$$dut"} $$plusargs
SIM_BUILD = poppy sim -f "$$files" --top tb --lint-only
export SIM_RUN SIM_BUILD

# ELABORATION
# The macro models are read as trusted cells, so their behavioural code is not judged as RTL.
ELAB_MACROS = $(addprefix --ours ,$(shell cat $(MACRO_MODELS)))

.PHONY: elab
elab:
	@mkdir -p build/elab
	@status=0; \
	for build in $(BUILDS); do \
	  log=build/elab/$$build.log; \
	  if gatesyn lint --top gctp_$$build --rules chip --no-latches $(ELAB_MACROS) \
	       -f rtl/$$build.f > $$log 2>&1 && ! grep -Eq '^(Warning|Error)' $$log; then \
	    echo "PASS elab $$build"; \
	  else \
	    echo "FAIL elab $$build (see $$log)"; \
	    grep -E '^(Warning|Error)' $$log | head -20; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# SYNTHESIS
# Slow corner at the core clock. PARAMS="NAME=VALUE ..." overrides parameters of the top, and
# SYNTH_DIR moves the results out of build/synth.
# Synthesis only warns of an SDC line that it cannot apply (SDC-002) and of flops that no clock
# reaches (SDC-003), and relaxes the whole clock when one path misses it by far (FLOW-042). All
# three fail here, as does negative slack.
SYNTH_THREADS ?= $(JOBS)
SYNTH_DIR ?= build/synth

# A unit is read from the central file list unless only the stand-alone one has it.
synth_list = $(if $(shell grep -l '/$(1)\.v$$' rtl/central.f),rtl/central.f,rtl/standalone.f)

define run_synth
	@mkdir -p $(SYNTH_DIR)/$(1)
	@set -o pipefail; \
	gatesyn tools/synth.tcl $(1) $(2) $(3) $(SYNTH_DIR)/$(1) $(SYNTH_THREADS) $(PARAMS) \
	  2>&1 | tee $(SYNTH_DIR)/$(1)/log.txt
	@if grep -E 'SDC-00[23]|FLOW-042|^Error' $(SYNTH_DIR)/$(1)/log.txt; then \
	  echo "FAIL synth $(1) (see $(SYNTH_DIR)/$(1)/log.txt)"; \
	  exit 1; \
	fi
	@if ! grep -Eq '^synthesis $(1)( |:).*worst setup slack' $(SYNTH_DIR)/$(1)/log.txt; then \
	  echo "FAIL synth $(1): no summary line (see $(SYNTH_DIR)/$(1)/log.txt)"; \
	  exit 1; \
	fi
	@if grep -Eq '^synthesis $(1)( |:).*worst setup slack -' $(SYNTH_DIR)/$(1)/log.txt; then \
	  echo "FAIL synth $(1): negative setup slack (see $(SYNTH_DIR)/$(1)/paths.txt)"; \
	  exit 1; \
	fi
endef

# The two builds run one after the other, because the central one alone peaked at 11.4 GB in
# make synth-central, and at 9.8 GB in make synth-central JOBS=2 (two threads).
.PHONY: synth synth-central synth-standalone
synth:
	$(call run_synth,gctp_standalone,rtl/standalone.f,syn/gctp.sdc)
	$(call run_synth,gctp_central,rtl/central.f,syn/gctp.sdc)

synth-central:
	$(call run_synth,gctp_central,rtl/central.f,syn/gctp.sdc)

synth-standalone:
	$(call run_synth,gctp_standalone,rtl/standalone.f,syn/gctp.sdc)

synth-%:
	$(call run_synth,$*,$(call synth_list,$*),syn/unit.sdc)
