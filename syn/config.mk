# UNIT picks the module to lay out (car_regs, car_coarse, car_bin_list ..), so every unit shares these settings
UNIT ?= car_regs

export PLATFORM    = asap7
export DESIGN_NAME = $(UNIT)

# SOURCES
CAR_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))
CAR_RTL_DIR := $(abspath $(CAR_SYN_DIR)/../rtl)
# The binner's and the texture unit's units come from their own file lists
CAR_FILE_LIST := $(if $(filter car_bin_%,$(UNIT)),car_bin.f,$(if $(filter car_tex_%,$(UNIT)),car_tex.f,car.f))
export VERILOG_FILES        = $(addprefix $(CAR_RTL_DIR)/,$(filter %.sv,$(file < $(CAR_RTL_DIR)/$(CAR_FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(CAR_RTL_DIR)
export SDC_FILE             = $(CAR_SYN_DIR)/car_layout.sdc

# RAMs above 4,096 bits become RAM macros
export VERILOG_DEFINES += -DCAR_RAM_MACROS

# CORNERS
# The RAM macros are read at both corners; a unit without them leaves them unused.
CAR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(CAR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# A unit with many macros needs a larger core than its cells give, because the macros sit in rows
# 30 um inside the core edge with a 10 um channel beside each
CAR_MACRO_UNITS = car_order_group:15 car_bin_list:35 car_bin_replay:18 car_bin_axi_rd:12 car_bin_front:40
CAR_MACRO_UNITS += car_tex_data:18
CAR_UTILIZATION = $(or $(word 2,$(subst :, ,$(filter $(UNIT):%,$(CAR_MACRO_UNITS)))),45)
export CORE_UTILIZATION ?= $(CAR_UTILIZATION)

# A unit with more ports than the pin positions around a core sized by its cells gets a square
# die of the side given here, in um, with the core 1 um inside it
CAR_PIN_UNITS = car_tex_regs_group:170 car_tex_fill:190
CAR_DIE_SIDE = $(word 2,$(subst :, ,$(filter $(UNIT):%,$(CAR_PIN_UNITS))))
ifneq ($(CAR_DIE_SIDE),)
export CORE_UTILIZATION =
export DIE_AREA  = 0 0 $(CAR_DIE_SIDE) $(CAR_DIE_SIDE)
export CORE_AREA = 1 1 $(shell expr $(CAR_DIE_SIDE) - 1) $(shell expr $(CAR_DIE_SIDE) - 1)
endif
export PLACE_DENSITY_LB_ADDON ?= 0.10
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(CAR_SYN_DIR)/macro_place.tcl

# The clock tree of car_bin_list is far deeper than the ideal clock of placement, so its global
# placement times the ports with the tree's latency. Its tree is bounded in skew by the router's
# own option (tools/tools.mk).
ifeq ($(UNIT),car_bin_list)
export PRE_GLOBAL_PLACE_TCL = $(CAR_SYN_DIR)/place_latency.tcl
endif

# Recovery and removal of the reset are timed from clock tree synthesis on, when its buffer tree exists.
export PRE_CTS_TCL = $(CAR_SYN_DIR)/reset_timing.tcl
export POST_CTS_TCL = $(CAR_SYN_DIR)/cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(CAR_SYN_DIR)/corner_report.tcl

# TIMING REPAIR
export TNS_END_PERCENT = 100
# Setup and hold are repaired to margins after global routing, because detailed routing moves the
# slacks by up to about 20 ps and nothing repairs timing after it
export SETUP_SLACK_MARGIN = 20
export HOLD_SLACK_MARGIN = 40

# The block timing starts each unit's clock tree from an ideal edge at its clock pin, which at BC
# takes about 20 ps of hold from the outputs that meet the block's own ports. A unit whose such
# outputs kept less than that in its own layout is repaired to the margin given here, in ps.
CAR_HOLD_UNITS = car_tex_fill:70
ifneq ($(filter $(UNIT):%,$(CAR_HOLD_UNITS)),)
export HOLD_SLACK_MARGIN = $(word 2,$(subst :, ,$(filter $(UNIT):%,$(CAR_HOLD_UNITS))))
endif
