# LAYOUT
# Synthesis (gatesyn), then OpenROAD-flow-scripts on ASAP7 with laypnr as the router, then the
# equivalence check (eqcheck) of the routed netlist against the RTL at the same parameters, then
# two simulations (Poppy) of the synthesized netlist: a start from unknown values and one top-level
# test against the model. Each build is laid out at the reduced size of syn/pnr/sizes.mk.
# syn/pnr/report.py prints the figures and fails on a missed rule or a missing or unreadable report.
include syn/pnr/sizes.mk

PNR_DIR ?= build/pnr
PNR_CORES ?= 4
PNR_ROUTER ?= $(shell which laypnr)
PNR_EQ_WALL ?= 3600
PNR_EQ_RESET_CYCLES ?= 4
PNR_EQ_PROOFS ?= routed rtl
PNR_SIM_LIMIT ?= 3600
PNR_BUILDS = standalone central
PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS = $(addprefix $(PNR_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS = $(sort $(wildcard $(PNR_LIB_DIR)/fakeram*.lib))
PNR_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# The flow's results of one build, as the flow names them.
pnr_results = $(CURDIR)/$(PNR_DIR)/results/asap7/gctp/$(1)

# The steps run one after the other, one build at a time, to bound the memory. A failed check
# still lets the later steps and the report run, so that every figure is printed before the
# target fails.
.PHONY: pnr
pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-$$build || status=1; \
	done; \
	exit $$status

pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-layout-$*
	@-$(MAKE) --no-print-directory pnr-eq-$*
	@-$(MAKE) --no-print-directory pnr-xstart-$*
	@-$(MAKE) --no-print-directory pnr-gate-test-$*
	@$(PYTHON) syn/pnr/report.py --build $* --work $(PNR_DIR)/$* \
	  --reports $(PNR_DIR)/reports/asap7/gctp/$*

# SYNTHESIS
# An SDC line that synthesis cannot apply (SDC-002), flops that no clock reaches (SDC-003) and a
# relaxed clock (FLOW-042) fail the step.
pnr-synth-%:
	@mkdir -p $(PNR_DIR)/$*/synth
	@set -o pipefail; \
	SYNTH_STAGES=1 gatesyn tools/synth.tcl gctp_core rtl/$*.f syn/pnr/gctp_pnr.sdc $(PNR_DIR)/$*/synth \
	  $(PNR_CORES) $(PNR_PARAMS_$*) 2>&1 | tee $(PNR_DIR)/$*/synth.log | grep '^synthesis'
	@if grep -E 'SDC-00[23]|FLOW-042|^ERROR' $(PNR_DIR)/$*/synth.log; then \
	  echo "FAIL pnr synthesis $* (see $(PNR_DIR)/$*/synth.log)"; \
	  exit 1; \
	fi

# PLACE AND ROUTE
# The flow takes the netlist as it is and redoes every stage on each call.
pnr-layout-%:
	@rm -rf $(call pnr_results,$*) $(CURDIR)/$(PNR_DIR)/logs/asap7/gctp/$* \
	  $(CURDIR)/$(PNR_DIR)/reports/asap7/gctp/$* $(CURDIR)/$(PNR_DIR)/objects/asap7/gctp/$*
	@set -o pipefail; \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) GCTP_LAYOUT=$* \
	  GCTP_NETLIST=$(CURDIR)/$(PNR_DIR)/$*/synth/netlist.v \
	  GCTP_UTILIZATION=$(PNR_UTILIZATION_$*) finish > $(PNR_DIR)/$*/layout.log 2>&1 || \
	  { echo "FAIL pnr layout $* (see $(PNR_DIR)/$*/layout.log)"; tail -20 $(PNR_DIR)/$*/layout.log; \
	    exit 1; }

# EQUIVALENCE
# Two proofs, which together make the routed netlist equal to the RTL at the same parameters, with
# macros compared at their pins:
# - rtl: the synthesized netlist against a reference of the RTL, guided by the stages of
#   synthesis. Synthesis merges and moves registers, so both designs are compared from a reset of
#   rst_n and ref_rst_n held for PNR_EQ_RESET_CYCLES cycles; without it eqcheck finds no relation
#   between the registers and ends with no answer. At the reduced sizes the RTL reads past the end
#   of two arrays in the matrix's host read path, where simulation gives x; the reference keeps
#   those x and the netlist may hold any value there (golden_x dont_care).
# - routed: the routed netlist against the synthesized one, register by register. The layout
#   sizes, buffers and clones cells but keeps every register.
# Both clocks are listed, so crossings and glitches are not judged (control_rule off). Only exit 0
# passes; one result line of each proof goes to eq.txt for the report.
PNR_EQ_LIBS = $(shell echo $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS) | sed 's/ /, /g')

# The lines that both jobs share, for the shell; $$1 names the job.
PNR_EQ_COMMON = common() { \
	  echo "verilog_design1_top: gctp_core"; \
	  echo "verilog_design2_top: gctp_core"; \
	  echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
	  echo "coarse_cells: true"; \
	  echo "clock: [clk, ref_clk]"; \
	  echo "control_rule: off"; \
	  echo "report_json: $$1.json"; \
	  echo "log_file: $$1.log"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	}

pnr-eq-%:
	@rm -rf $(PNR_DIR)/$*/eq $(PNR_DIR)/$*/eq.txt && mkdir -p $(PNR_DIR)/$*/eq/in
	@cp $(PNR_DIR)/$*/synth/netlist.v $(PNR_DIR)/$*/eq/in/synthesized.v
	@cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/eq/in/routed.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@gatesyn ref --top gctp_core $(addprefix -G ,$(PNR_PARAMS_$*)) \
	  $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) -o $(PNR_DIR)/$*/eq/in/ref.v \
	  --findings $(PNR_DIR)/$*/eq/findings.txt -f rtl/$*.f > $(PNR_DIR)/$*/eq/ref.log 2>&1 || \
	  { echo "FAIL pnr reference $* (see $(PNR_DIR)/$*/eq/ref.log)"; exit 1; }
	@$(PNR_EQ_COMMON); \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/synthesized.v', 'in/ref.v.boxes']"; \
	  common rtl; \
	  echo "mode: replace"; \
	  echo "golden_x: dont_care"; \
	  echo "reset: {rst_n: 0, ref_rst_n: 0}"; \
	  echo "reset_cycles: $(PNR_EQ_RESET_CYCLES)"; \
	  echo "hints: ['in/stages']"; \
	} > $(PNR_DIR)/$*/eq/rtl.yaml; \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/synthesized.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  common routed; \
	  echo "registers: paired"; \
	} > $(PNR_DIR)/$*/eq/routed.yaml
	@for proof in $(PNR_EQ_PROOFS); do \
	  (cd $(PNR_DIR)/$*/eq && eqcheck --config $$proof.yaml > $$proof.txt 2>&1); \
	  echo "equivalence $* $$proof exit $$?" | tee -a $(PNR_DIR)/$*/eq.txt; \
	done
	@! grep -v ' exit 0$$' $(PNR_DIR)/$*/eq.txt > /dev/null

# START FROM UNKNOWN VALUES
# The synthesized netlist in four states with the kit's cell models, timing paths and checks off
# (-nospecify). The testbench fails on an unknown control output after reset.
pnr-xstart-%:
	@rm -rf $(PNR_DIR)/$*/xstart $(PNR_DIR)/$*/xstart.txt && mkdir -p $(PNR_DIR)/$*/xstart
	@{ \
	  echo $(PNR_DIR)/$*/synth/netlist.v; \
	  echo $(PNR_CELL_MODELS) | tr ' ' '\n'; \
	  echo -f rtl/common/sim/fakeram.f; \
	  echo syn/pnr/gctp_xstart_tb.v; \
	} > $(PNR_DIR)/$*/xstart/files.f
	@timeout $(PNR_SIM_LIMIT) poppy sim -f $(PNR_DIR)/$*/xstart/files.f --top gctp_xstart_tb \
	  --seed 1 -nospecify \
	  $(addprefix -G ,$(filter IN_PORTS=% TW_PORTS=%,$(PNR_PARAMS_$*))) \
	  > $(PNR_DIR)/$*/xstart/sim.log 2>&1; \
	status=$$?; \
	if [ $$status = 0 ] && grep -q '^xstart: every control output known' $(PNR_DIR)/$*/xstart/sim.log; \
	then result=known; else result=failed; fi; \
	echo "xstart $* $$result" | tee $(PNR_DIR)/$*/xstart.txt; \
	test $$result = known

# GATE-LEVEL TOP-LEVEL TEST
# The top-level testbench of the build at its reduced size (GCTP_PNR_STANDALONE or GCTP_PNR_CENTRAL)
# on the synthesized netlist (GCTP_NETLIST), in four states, then the model on its logs. The
# testbench sources are those of the build's own file list, without the RTL and the checkers,
# which bind to RTL modules.
PNR_GATE_TEST_DIR_standalone = dv/top/standalone
PNR_GATE_TEST_DIR_central = dv/top
PNR_GATE_SCENARIO_standalone = gate_level
PNR_GATE_SCENARIO_central = gate_level
PNR_GATE_DEFINE_standalone = GCTP_PNR_STANDALONE
PNR_GATE_DEFINE_central = GCTP_PNR_CENTRAL

pnr-gate-test-%:
	@rm -rf $(PNR_DIR)/$*/gate_test $(PNR_DIR)/$*/gate_test.txt && mkdir -p $(PNR_DIR)/$*/gate_test
	@{ \
	  grep -E '^\+(timescale|incdir|define)' $(PNR_GATE_TEST_DIR_$*)/files.f; \
	  echo +define+GCTP_NETLIST; \
	  echo +define+$(PNR_GATE_DEFINE_$*); \
	  echo $(PNR_DIR)/$*/synth/netlist.v; \
	  echo $(PNR_CELL_MODELS) | tr ' ' '\n'; \
	  echo -f rtl/common/sim/fakeram.f; \
	  grep -E '^dv/top/' $(PNR_GATE_TEST_DIR_$*)/files.f; \
	} > $(PNR_DIR)/$*/gate_test/files.f
	@work=$(PNR_DIR)/$*/gate_test; \
	timeout $(PNR_SIM_LIMIT) poppy sim -f $$work/files.f --top tb --seed 1 -nospecify \
	  +scenario=$(PNR_GATE_SCENARIO_$*) +test_dir=$$work > $$work/sim.log 2>&1 && \
	! grep -qE 'ERROR|FATAL' $$work/sim.log && \
	bash $(PNR_GATE_TEST_DIR_$*)/run.sh $$work 1 > $$work/model.log 2>&1 && \
	grep -q 'TEST PASSED' $$work/model.log; \
	status=$$?; \
	if [ $$status = 0 ]; then result=passed; else result=failed; fi; \
	echo "gate_test $* $(PNR_GATE_SCENARIO_$*) $$result" | tee $(PNR_DIR)/$*/gate_test.txt; \
	test $$result = passed
