# DESIGN
# The make target gives GCTP_LAYOUT (the build), GCTP_NETLIST (its synthesized netlist) and
# GCTP_UTILIZATION.
GCTP_PNR_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

export PLATFORM = asap7
export DESIGN_NAME = gctp_core
export DESIGN_NICKNAME = gctp
export FLOW_VARIANT = $(GCTP_LAYOUT)

export SYNTH_NETLIST_FILES = $(GCTP_NETLIST)
export SDC_FILE = $(GCTP_PNR_DIR)/gctp_pnr.sdc

# CORNERS
# Setup and hold are repaired and reported at both corners, the slow one leading.
export CORNER = WC
export CORNERS = WC BC

# MACROS
# Every RAM macro that the RAM wrapper can pick.
GCTP_MACROS = fakeram_512x8 fakeram7_256x32 fakeram7_256x34 fakeram_256x64 fakeram7_128x64 \
  fakeram_256x128 fakeram7_256x256 fakeram7_2048x39 fakeram_32x46 fakeram_64x20 fakeram7_64x21 \
  fakeram_64x22 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach macro,$(GCTP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GCTP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# The macros have no layout of their own beyond their LEF abstracts.
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= $(GCTP_UTILIZATION)
export PLACE_DENSITY ?= 0.60

# Hold is repaired to 20 ps above zero, because the routed fast corner lost up to 10 ps against
# the estimate that the repair saw.
export HOLD_SLACK_MARGIN = 20

# The reset ports are timed again once placement has buffered them.
export PRE_CTS_TCL = $(GCTP_PNR_DIR)/time_resets.tcl
export POST_FINAL_REPORT_TCL = $(GCTP_PNR_DIR)/signoff_report.tcl
