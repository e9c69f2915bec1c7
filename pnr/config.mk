# One unit of nd_top through the stock flow: PNR_UNIT names it (ctl, cq ..)
# and PNR_NETLIST gives its synthesized netlist.

PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

ifeq ($(strip $(PNR_UNIT)),)
  $(error PNR_UNIT is not set)
endif
ifeq ($(wildcard $(PNR_NETLIST)),)
  $(error PNR_NETLIST '$(PNR_NETLIST)' does not exist)
endif

export PLATFORM = asap7
export DESIGN_NAME = nd_$(PNR_UNIT)
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_DIR)/nd_unit.sdc

# slow corner for synthesis and repair, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM wrapper macros
PNR_MACROS := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
	fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
	fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan
export CORE_UTILIZATION ?= 40
# The walker's prefetch pool adds wide line multiplexers beside its list
# store, and at 40% global routing overflowed 11 gcell edges near them.
ifeq ($(PNR_UNIT),ptrwalk)
  export CORE_UTILIZATION = 35
endif
# nd_tags with the abort snapshot left 69 router faults, 29 of them shorts on
# M6, at 40%.
ifeq ($(PNR_UNIT),tags)
  export CORE_UTILIZATION = 35
endif
# With a vector per function on many ports nd_ctl has 5,180 pins, which need
# a perimeter of 249 um where 40% gives 205 um.
ifeq ($(PNR_UNIT),ctl)
  export CORE_UTILIZATION = 25
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Pins on every track, because nd_ctl has 777 ports on a die sized for its
# few hundred cells, and every second track gives only 608 positions.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corners.tcl
