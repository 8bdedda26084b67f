# Layout of hn at 32 KiB SLC and 1,024 filter entries, in the stock flow's variables

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

include $(PNR_HOME)/../syn/settings.mk

export DESIGN_NAME     = slh_hn_top
export DESIGN_NICKNAME = hn

# Cell views
# Standard cells take the stock platform's views, whose technology LEF has the
# router's pitch and spacing fixes for the top metals. The macros come from the
# kit, and their timing views join the cell libraries at every corner.
export TECH_LEF            = $(PLATFORM_DIR)/lef/sg13g2_tech.lef
export SC_LEF              = $(PLATFORM_DIR)/lef/sg13g2_stdcell.lef
export SLOW_LIB_FILES      = $(PLATFORM_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib $(ADDITIONAL_SLOW_LIBS)
export FAST_LIB_FILES      = $(PLATFORM_DIR)/lib/sg13g2_stdcell_fast_1p32V_m40C.lib $(ADDITIONAL_FAST_LIBS)
export ADDITIONAL_TYP_LIBS = $(foreach name,$(SRAM_NAMES),$(SG13G2)/sg13g2_sram/lib/$(name)_typ_1p20V_25C.lib)

# The reset tree exists from placement on, so recovery and removal are timed
export SLH_TIME_RESETS = 1

# Floorplan
# The 65 macros sit in five rows at the top and four at the bottom. The die
# is as wide as a row of eight SLC data macros with their halos needs.
export DIE_AREA            = 0 0 6800 5800
export CORE_AREA           = 25 25 6775 5775
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macros.tcl
export MACRO_PLACE_HALO    = 20 20
export TAPCELL_TCL         = $(PNR_HOME)/rows.tcl
export PDN_TCL             = $(PNR_HOME)/pdn.tcl

# Ports on the left and right edges, since macro rows line the other two
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*

# Placement and repair
# Global placement is not timing driven. On 870,000 instances its first
# virtual repair alone took some 20 minutes, while the netlist kept +2.8 ns of
# setup slack after the floorplan's repair, and the resize step after it
# repairs the design anyway.
export PLACE_DENSITY      = 0.62
export GPL_TIMING_DRIVEN  = 0

# The SDC already holds 0.10 ns of hold uncertainty, so the repair margin on top
# is kept small to avoid padding every short register-to-register path.
export HOLD_SLACK_MARGIN = 0.1

# Finish
# Fill with filler cells alone, because the decap cells break rule M1.b of the
# kit's DRC deck.
export FILL_CELLS            = sg13g2_fill_1 sg13g2_fill_2
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/final_checks.tcl
