# Layout of one unit (PNR_UNIT, see units.mk) in the stock flow's variables

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

include $(PNR_HOME)/../syn/settings.mk
include $(PNR_HOME)/units.mk

ifeq ($(UNIT_$(PNR_UNIT)),)
  $(error PNR_UNIT names no unit of pnr/units.mk: '$(PNR_UNIT)')
endif

export DESIGN_NAME     = $(word 1,$(UNIT_$(PNR_UNIT)))
export DESIGN_NICKNAME = $(PNR_UNIT)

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
# A unit with a DIE_ entry gets that die with the core 25 um inside it, which
# leaves room for the power ring. The others get a square core sized by
# utilization with the same margin.
ifneq ($(DIE_$(PNR_UNIT)),)
  die_width  := $(word 1,$(DIE_$(PNR_UNIT)))
  die_height := $(word 2,$(DIE_$(PNR_UNIT)))
  export DIE_AREA  = 0 0 $(die_width) $(die_height)
  export CORE_AREA = 25 25 $(shell echo $$(($(die_width) - 25))) $(shell echo $$(($(die_height) - 25)))
else
  export CORE_UTILIZATION  = 45
  export CORE_ASPECT_RATIO = 1
  export CORE_MARGIN       = 25
endif
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macros.tcl
export MACRO_PLACE_HALO    = 20 20
export TAPCELL_TCL         = $(PNR_HOME)/rows.tcl
export PDN_TCL             = $(PNR_HOME)/pdn.tcl

# Ports
# Macro rows line the top and bottom edges of a unit with macros, so its ports
# go on the left and right. Two layers in each direction give the many ports
# of the tracker room on its edges.
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
# A unit with a PINS_ entry keeps its ports between those two heights, next to
# its centre band, so that no port wire has to find a gap in the macro rows.
ifneq ($(MACROS_$(PNR_UNIT)),)
  export MACRO_ROWS      = $(MACROS_$(PNR_UNIT))
  export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
  ifneq ($(PINS_$(PNR_UNIT)),)
    pins_low  := $(word 1,$(PINS_$(PNR_UNIT)))
    pins_high := $(word 2,$(PINS_$(PNR_UNIT)))
    PLACE_PINS_ARGS += $(foreach edge,left right,-exclude $(edge):0-$(pins_low) -exclude $(edge):$(pins_high)-$(die_height))
  endif
endif

# Placement and repair
export PLACE_DENSITY     = $(or $(DENSITY_$(PNR_UNIT)),0.62)
export GPL_TIMING_DRIVEN = 0

# Clock tree
# Left to itself the tree builder spent up to 1.7 ns of skew in the units with
# macros, mostly by clocking the macros late. Their inputs then wanted up to
# 2 ns of hold cells, which the setup paths into them could not spare.
export CTS_ARGS = -max_skew 0.25

# The SDC already holds 0.10 ns of hold uncertainty, so the repair margin on top
# is kept small to avoid padding every short register-to-register path.
export HOLD_SLACK_MARGIN = 0.1

# Finish
# Fill with filler cells alone, because the decap cells break rule M1.b of the
# kit's DRC deck.
export FILL_CELLS            = sg13g2_fill_1 sg13g2_fill_2
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/final_checks.tcl
