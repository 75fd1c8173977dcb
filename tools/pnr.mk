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
PNR_EQ_WALL ?= 600
PNR_EQ_MEMORY ?= 4
PNR_EQ_RESET_CYCLES ?= 4
PNR_SIM_LIMIT ?= 1200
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
	  --reports $(PNR_DIR)/reports/asap7/gctp/$* --units $(PNR_UNITS_$*)

# SYNTHESIS
# The netlist keeps the units of gctp_core, and the parts of the readout builder, apart with the
# ports of the RTL, so that each can be proved alone. It keeps every register and writes its
# stages. An SDC line that synthesis cannot apply (SDC-002), flops that no clock reaches (SDC-003)
# and a relaxed clock (FLOW-042) fail the step.
PNR_UNITS_COMMON = gctp_regs gctp_timing gctp_aligner gctp_generators gctp_cal_arbiter gctp_matrix \
  gctp_bunch_group gctp_prescaler gctp_veto gctp_readout gctp_readout_queue gctp_readout_slots \
  gctp_readout_reader gctp_counters gctp_histogram gctp_bunch_tav gctp_monitor gctp_mon_axi \
  gctp_hot_items
PNR_UNITS_standalone = $(PNR_UNITS_COMMON) gctp_slave_if gctp_pattern_gen
PNR_UNITS_central = $(PNR_UNITS_COMMON)

# Units that lie inside another unit, which their proofs keep
PNR_UNIT_PARENT_gctp_readout_queue = gctp_readout
PNR_UNIT_PARENT_gctp_readout_slots = gctp_readout
PNR_UNIT_PARENT_gctp_readout_reader = gctp_readout

pnr-synth-%:
	@mkdir -p $(PNR_DIR)/$*/synth
	@set -o pipefail; \
	SYNTH_STAGES=1 SYNTH_UNITS="$(PNR_UNITS_$*)" gatesyn tools/synth.tcl gctp_core rtl/$*.f \
	  syn/pnr/gctp_pnr.sdc $(PNR_DIR)/$*/synth $(PNR_CORES) $(PNR_PARAMS_$*) 2>&1 | \
	  tee $(PNR_DIR)/$*/synth.log | grep '^synthesis'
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
# Two kinds of proof, which together make the routed netlist equal to the RTL at the same
# parameters, with macros compared at their pins:
# - unit: for each unit kept apart, the synthesized netlist against a reference of the RTL, both
#   with every other unit as a black box whose pins are compared, so that each job holds the
#   top-level logic, the unit and any unit around it. A single job of a flat netlist against the
#   RTL gave no answer in 3,600 s. The jobs start from a reset of rst_n and ref_rst_n held for
#   PNR_EQ_RESET_CYCLES cycles in mode replace, guided by the stages of synthesis. At the reduced
#   sizes the RTL reads past the end of two arrays in the matrix's host read path, where simulation
#   gives x; the reference keeps those x and the netlist may hold any value there
#   (golden_x dont_care).
# - routed: the routed netlist against the synthesized one, register by register. The layout
#   flattens the units, and sizes, buffers and clones cells, but keeps every register.
# Every job lists both clocks, so crossings and glitches are not judged (control_rule off). Each job
# has PNR_EQ_WALL seconds; only exit 0 passes, and 2 (no answer) fails. One result line of each job
# goes to eq.txt for the report.
PNR_EQ_LIBS = $(shell echo $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS) | sed 's/ /, /g')

# The lines that every job shares, for the shell; $$1 names the job.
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
	  echo "budget_rss_gb: $(PNR_EQ_MEMORY)"; \
	}; \
	from_reset() { \
	  echo "mode: replace"; \
	  echo "reset: {rst_n: 0, ref_rst_n: 0}"; \
	  echo "reset_cycles: $(PNR_EQ_RESET_CYCLES)"; \
	}

# Runs the job $$1.yaml in the folder $$2 and replaces the line of proof $$3 in eq.txt.
PNR_EQ_RUN = run() { \
	  (cd $$2 && eqcheck --config $$1.yaml > $$1.txt 2>&1); \
	  status=$$?; \
	  touch $(PNR_DIR)/$*/eq.txt; \
	  grep -v "^equivalence $* $$3 exit " $(PNR_DIR)/$*/eq.txt > $(PNR_DIR)/$*/eq.txt.new; \
	  mv $(PNR_DIR)/$*/eq.txt.new $(PNR_DIR)/$*/eq.txt; \
	  echo "equivalence $* $$3 exit $$status" | tee -a $(PNR_DIR)/$*/eq.txt; \
	  test $$status = 0; \
	}

pnr-eq-%:
	@rm -f $(PNR_DIR)/$*/eq.txt
	@status=0; \
	$(MAKE) --no-print-directory pnr-eq-rtl-$* || status=1; \
	$(MAKE) --no-print-directory pnr-eq-routed-$* || status=1; \
	exit $$status

# One job a unit, in eq/unit/UNIT with its inputs in eq/unit/UNIT/in. The boxes are every unit but
# the one proved and the unit around it.
PNR_EQ_PARENT = parent() { \
	  case $$1 in \
	    $(foreach unit,$(PNR_UNITS_$*),$(if $(PNR_UNIT_PARENT_$(unit)),$(unit)$(rparen) \
	      echo $(PNR_UNIT_PARENT_$(unit));;)) \
	  esac; \
	}
rparen = )

pnr-eq-rtl-%:
	@rm -rf $(PNR_DIR)/$*/eq/unit
	@$(PNR_EQ_COMMON); $(PNR_EQ_RUN); $(PNR_EQ_PARENT); \
	status=0; \
	for unit in $(PNR_UNITS_$*); do \
	  job=$(PNR_DIR)/$*/eq/unit/$$unit; \
	  mkdir -p $$job/in; \
	  boxes=$$(echo $(PNR_UNITS_$*) | tr ' ' '\n' | grep -vx -e $$unit -e "$$(parent $$unit)"); \
	  $(PYTHON) syn/pnr/unit_netlist.py $(PNR_DIR)/$*/synth/netlist.v $$job/in/netlist.v \
	    --boxes $$boxes && \
	  gatesyn ref --top gctp_core $(addprefix -G ,$(PNR_PARAMS_$*)) \
	    $$(echo $$boxes | sed 's/\([^ ]*\)/--blackbox \1/g') \
	    $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) -o $$job/in/ref.v \
	    --findings $$job/findings.txt -f rtl/$*.f > $$job/ref.log 2>&1 && \
	  cp -rl $(PNR_DIR)/$*/synth/stages $$job/in/stages || \
	  { echo "FAIL pnr reference $* $$unit (see $$job)"; status=1; continue; }; \
	  { \
	    echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/netlist.v', 'in/ref.v.boxes']"; \
	    common rtl; \
	    from_reset; \
	    echo "golden_x: dont_care"; \
	    echo "hints: ['in/stages']"; \
	  } > $$job/rtl.yaml; \
	  run rtl $$job unit:$$unit || status=1; \
	done; \
	exit $$status

pnr-eq-routed-%:
	@rm -rf $(PNR_DIR)/$*/eq/routed && mkdir -p $(PNR_DIR)/$*/eq/routed/in
	@cp $(PNR_DIR)/$*/synth/netlist.v $(PNR_DIR)/$*/eq/routed/in/synthesized.v
	@cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/eq/routed/in/routed.v
	@$(PNR_EQ_COMMON); $(PNR_EQ_RUN); \
	{ \
	  echo "input_paths:"; \
	  echo "  - ['in/synthesized.v']"; \
	  echo "  - ['in/routed.v']"; \
	  common routed; \
	  echo "registers: paired"; \
	} > $(PNR_DIR)/$*/eq/routed/routed.yaml; \
	run routed $(PNR_DIR)/$*/eq/routed routed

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
