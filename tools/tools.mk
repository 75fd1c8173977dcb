# SIMULATOR
# The test scripts set files, seed and plusargs for each run.
SIM_RUN = poppy sim -f "$$files" --top tb --seed "$$seed" $$plusargs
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
# Slow corner at the core clock. PARAMS="NAME=VALUE ..." overrides parameters of the top.
# An SDC line that synthesis cannot apply is only a warning there (SDC-002), so it fails here.
SYNTH_THREADS ?= $(JOBS)

define run_synth
	@mkdir -p build/synth/$(1)
	@set -o pipefail; \
	gatesyn tools/synth.tcl $(1) rtl/central.f $(2) build/synth/$(1) $(SYNTH_THREADS) $(PARAMS) \
	  2>&1 | tee build/synth/$(1)/log.txt
	@if grep -E 'SDC-002|^Error' build/synth/$(1)/log.txt; then \
	  echo "FAIL synth $(1) (see build/synth/$(1)/log.txt)"; \
	  exit 1; \
	fi
endef

.PHONY: synth
synth:
	$(call run_synth,gctp_central,syn/gctp.sdc)

synth-%:
	$(call run_synth,$*,syn/unit.sdc)
