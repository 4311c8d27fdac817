# Layout of one unit of the small build

# Pick the unit
export PLATFORM = asap7
export DESIGN_NAME ?= mr_wqe_decode
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Take the unit's netlist from synthesis
MR_PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MR_SYN_DIR ?= $(MR_ROOT)/build/syn
export SYNTH_NETLIST_FILES = $(MR_SYN_DIR)/$(DESIGN_NAME)/$(DESIGN_NAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(MR_PNR_DIR)mr_unit.sdc

# Use regular and low Vt, as synthesis does
export ASAP7_USE_VT = RVT LVT

# Add the register-file macros. The 128-row abstract is read from a copy
# whose M4 supply stripes stop 96 nm short of the macro edge, as those of the
# 64-row one do. In the platform's copy they stop at 48 nm, 24 nm from the end
# of a signal pin on the same track, which breaks the 40 nm end-to-end rule of
# M4 wherever that pin is connected.
include $(MR_PNR_DIR)../macros.mk
MR_PNR_LEF_DIR ?= $(MR_ROOT)/build/pnr/lef
export ADDITIONAL_LEFS = $(MR_PNR_LEF_DIR)/fakeregfile_128x64.lef \
  $(filter-out %/fakeregfile_128x64.lef,$(MR_MACRO_LEFS))
export ADDITIONAL_LIBS = $(MR_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# A register file has its signal pins, about 270 on the 128-row one, on M4
# along one long edge, so every escape runs through the channel beside it.
# The halo is 10 um in x, along the rows, beside that edge, and 2 um in y, to
# give the channel room.
export MACRO_PLACE_HALO = 10 2

# Time the slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Units with register files, and the packer's sub-units alike, get room for
# the halos
MR_MACRO_UNITS := mr_sq_fetch mr_commit mr_wqe_store mr_rx_parser \
  mr_reliability mr_resp_build mr_resp_land mr_tx_queues mr_tx_form \
  mr_tx_build mr_payload_fetch mr_tx_out mr_atomic
ifneq ($(filter $(DESIGN_NAME),$(MR_MACRO_UNITS)),)
export CORE_UTILIZATION = 25
endif

# Units whose port count sets the die: pins one track apart, and a die large
# enough to take them all
MR_PORT_BOUND_UNITS := mr_axi_port mr_wqe_decode
ifneq ($(filter $(DESIGN_NAME),$(MR_PORT_BOUND_UNITS)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_UTILIZATION = 12
endif

# Repair with a little setup margin and full hold repair
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10
export TNS_END_PERCENT = 100

# Keep setup slack in hand while padding hold on the transmit buffer, whose
# input paths share their last gates with long paths into the same registers,
# so padding placed there at the placement estimate missed setup after routing
export HOLD_REPAIR_SETUP_MARGIN ?= 0
ifeq ($(DESIGN_NAME),mr_tx_out)
export HOLD_REPAIR_SETUP_MARGIN = 60
endif

# Leave out the IR drop analysis of the final report, which is not part of
# the unit sign-off
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =

# Hooks
export POST_MACRO_PLACE_TCL = $(MR_PNR_DIR)macro_align.tcl
export PRE_CTS_TCL = $(MR_PNR_DIR)reset_timing.tcl
export POST_CTS_TCL = $(MR_PNR_DIR)hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(MR_PNR_DIR)unit_report.tcl
