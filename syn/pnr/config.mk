# DESIGN
HII_PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
HII_ROOT := $(abspath $(HII_PNR_DIR)/../..)

export DESIGN_NAME = hii_dsp_top
export DESIGN_NICKNAME = hii_dsp_top
export PLATFORM = ihp-sg13g2

# The netlist of the project's synthesis; the flow's own synthesis is skipped
HII_NETLIST ?= $(HII_ROOT)/build/syn/hii_dsp_top/hii_dsp_top.v
export SYNTH_NETLIST_FILES = $(HII_NETLIST)
export SDC_FILE = $(HII_PNR_DIR)/hii_pnr.sdc

# SRAM MACROS
# Every single-port macro that the RAM wrapper may choose, at the three corners
PDK_ROOT ?= /opt/pdk
HII_SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
HII_SRAM_NAMES := $(sort $(basename $(notdir $(wildcard $(HII_SRAM_DIR)/lef/RM_IHPSG13_1P_*.lef))))

export ADDITIONAL_LEFS = $(foreach name,$(HII_SRAM_NAMES),$(HII_SRAM_DIR)/lef/$(name).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach name,$(HII_SRAM_NAMES),$(HII_SRAM_DIR)/lib/$(name)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach name,$(HII_SRAM_NAMES),$(HII_SRAM_DIR)/lib/$(name)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach name,$(HII_SRAM_NAMES),$(HII_SRAM_DIR)/lib/$(name)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach name,$(HII_SRAM_NAMES),$(HII_SRAM_DIR)/gds/$(name).gds)

# CORNERS
# Setup is signed off at the slow corner (1.08 V, 125 C) and hold at the fast
# one (1.32 V)
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
# Repair after clock tree and global route aims 0.5 ns above the clock, because
# detailed routing took back up to 0.75 ns on the X-stage paths of the data unit
export SETUP_SLACK_MARGIN = 0.5

# FLOORPLAN
# Six 1024x64 banks fit across a shelf at this width, so the default top puts
# twelve of its sixteen DTCM banks next to the logic. The middle band between
# the shelves holds the standard cells.
HII_DIE_WIDTH ?= 5200
HII_DIE_HEIGHT ?= 3020
HII_BAND_LOW ?= 780
HII_BAND_HIGH ?= 1960
export DIE_AREA = 0 0 $(HII_DIE_WIDTH) $(HII_DIE_HEIGHT)
export CORE_AREA = 20 20 $(shell echo $$(($(HII_DIE_WIDTH) - 20))) $(shell echo $$(($(HII_DIE_HEIGHT) - 20)))
export MACRO_PLACEMENT_TCL = $(HII_PNR_DIR)/macro_place.tcl
export TAPCELL_TCL = $(HII_PNR_DIR)/cut_rows.tcl
export PDN_TCL = $(HII_PNR_DIR)/pdn.tcl

# Ports go on the side edges of the middle band, clear of the shelves
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:* \
  -exclude left:0-$(HII_BAND_LOW) -exclude left:$(HII_BAND_HIGH)-$(HII_DIE_HEIGHT) \
  -exclude right:0-$(HII_BAND_LOW) -exclude right:$(HII_BAND_HIGH)-$(HII_DIE_HEIGHT)

# PLACEMENT
export PLACE_DENSITY = 0.55

# ROUTING
# Only Metal5 runs over the macros below TopMetal1, and it runs across, so the
# wires of the outer shelves could reach the middle only through the gaps of
# the inner shelves. TopMetal1 carries them over the macros instead.
export MAX_ROUTING_LAYER = TopMetal1

# Reset pins are timed again from repair after global placement on
export PRE_RESIZE_TCL = $(HII_PNR_DIR)/time_resets.tcl
export PRE_CTS_TCL = $(HII_PNR_DIR)/time_resets.tcl

# FINISH
# Slack, area, counts and routing state of each corner for the summary
export POST_FINAL_REPORT_TCL = $(HII_PNR_DIR)/final_summary.tcl

# No IR drop analysis is run
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
