# Layout of every unit on ASAP7

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= anm_cfar
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# The flow starts from our own synthesized netlist, so no sources are read
ifeq ($(strip $(SYNTH_NETLIST_FILES)),)
  $(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif
export SYNTH_NETLIST_FILES
export VERILOG_FILES =

# One set of constraints for the top and every unit
export SDC_FILE = $(SYN_DIR)/anm_cfar.sdc

# Signoff at the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
RAM_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_64x256 \
             fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have abstract views only
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Three units get a larger core. The threshold table of anm_regs sits in two
# 166.6 um tall macros, taller than the side of a square core at 40%. In
# anm_gather the four register files of the detection queue have pins inside
# the span of their own supply rails, and at 40% the router left spacing
# faults at two of them. At 35% it routed them clean until the record grew its
# BLANK field, after which 405 faults were left at one macro edge. At 30% two
# end-of-line faults on M5 were left, at 25% and at 30% with a halo of 5 um the
# macro edge faults came back, and at 31% it routed clean. When the stagger
# fields widened its logic, 31% left 378 faults, and 24% to 35%, other halos
# and an aspect ratio of 0.6 all left faults too. At 31% with a placement
# density of 0.45, which spreads the cells away from the macro pins, it routes
# clean. The hold of its matched-cell fields moved the cells again, and the
# same settings left 77 faults at a register file edge, and 1 at a density of
# 0.40. With its register files in columns, as in the angle units below, it
# routes clean. anm_ctl is small but takes the whole job word, about 1,600
# pins, which do not fit around a square core at 40%.
ifeq ($(DESIGN_NAME),anm_regs)
  export CORE_UTILIZATION = 30
endif
ifeq ($(DESIGN_NAME),anm_gather)
  export CORE_UTILIZATION = 31
  export PLACE_DENSITY = 0.45
endif
ifeq ($(DESIGN_NAME),anm_ctl)
  export CORE_UTILIZATION = 20
endif

# The calibration, transform and peak units of the angle block hold 8 or 16
# register files each, and anm_gather holds four. Their macros are placed in
# columns by our own script, with a 20 um channel of standard cells in front
# of every pin edge (see macro_columns.tcl), because the macro placer put them
# pin edge to pin edge and the router left spacing faults between them. A square core at 40% holds
# three of these 33.6 um macros a column in anm_angle_cal, and its 16 macros
# in six columns do not fit across it, so that unit gets a core at 28%.
ifneq ($(filter $(DESIGN_NAME),anm_gather anm_angle_cal anm_angle_fft anm_angle_peak),)
  export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_columns.tcl
  export ANM_MACRO_CHANNEL = 20
  export ANM_MACRO_GAP = 2
endif
ifeq ($(DESIGN_NAME),anm_angle_cal)
  export CORE_UTILIZATION = 28
endif

# Hold is repaired to 10 ps above zero, because detailed routing takes a few
# picoseconds off the hold slack that repair saw at global routing, which
# left the BC corner of anm_peak at -0.4 ps
export HOLD_SLACK_MARGIN = 10

# anm_dres kept -2.5 ps of hold at the fast corner after detailed routing
# with the 10 ps margin, so its repair aims higher
ifeq ($(DESIGN_NAME),anm_dres)
  export HOLD_SLACK_MARGIN = 20
endif

# The reset fans out to every control register and is buffered only at
# placement, so the floorplan repair leaves it untimed
export PRE_FLOORPLAN_TCL = $(SYN_DIR)/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(SYN_DIR)/reset_timed.tcl

# Slack of each corner and the unrouted count, read by the layout report
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/corner_slack.tcl
