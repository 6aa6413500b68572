# =============================================================================
# config.mk : layout settings for the stock flow on IHP SG13G2
# =============================================================================
# The netlist comes from the project's synthesis step. PNR_TOP names the
# block or unit laid out. The plot extractor's units (pk_plx_*) take
# pk_plx.sdc, the clutter map (pk_cmap*) pk_cmap.sdc, and both every macro
# family of the RAM wrapper. The detector's units take pk_cfar.sdc and the
# macros of the sweep buffer.

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

PNR_TOP     ?= pk_ing
PNR_NETLIST ?= $(error PNR_NETLIST must name the synthesized netlist)
PDK_ROOT    ?= $(error PDK_ROOT must name the folder of the IHP SG13G2 kit)

export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_TOP)
export PLATFORM            = ihp-sg13g2
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

PLX_TOP  := $(filter pk_plx%,$(PNR_TOP))
CMAP_TOP := $(filter pk_cmap%,$(PNR_TOP))

# -----------------------------------------------------------------------------
# Corners and SRAM macros
# -----------------------------------------------------------------------------
# Every corner times with the kit's Liberty files, the ones synthesis reads,
# in place of the older copies in the flow's platform folder.
CELL_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib
SRAM_DIR     = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

ifneq ($(PLX_TOP)$(CMAP_TOP),)
PNR_SDC    = $(SYN_DIR)/$(if $(PLX_TOP),pk_plx,pk_cmap).sdc
SRAM_CELLS = RM_IHPSG13_1P_256x48_c2_bm_bist  RM_IHPSG13_1P_512x64_c2_bm_bist \
             RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist \
             RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist
else
PNR_SDC    = $(SYN_DIR)/pk_cfar.sdc
SRAM_CELLS = RM_IHPSG13_1P_4096x16_c3_bm_bist RM_IHPSG13_1P_4096x8_c3_bm_bist
endif

export CORNERS              = slow fast
export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_CELLS),$(SRAM_DIR)/gds/$(m).gds)

export SLOW_LIB_FILES       = $(CELL_LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib $(ADDITIONAL_SLOW_LIBS)
export FAST_LIB_FILES       = $(CELL_LIB_DIR)/sg13g2_stdcell_fast_1p32V_m40C.lib $(ADDITIONAL_FAST_LIBS)
export TYP_LIB_FILES        = $(CELL_LIB_DIR)/sg13g2_stdcell_typ_1p20V_25C.lib $(ADDITIONAL_TYP_LIBS)

# The hold repair of pk_plx_asc after the clock tree stops at the router's
# buffer limit, and at 0.2 ns of margin an input path was left 0.010 ns short
# of hold at the slow corner after routing. A margin of 0.3 ns closes it.
HOLD_MARGIN_pk_plx_asc = 0.3

export HOLD_SLACK_MARGIN    = $(or $(HOLD_MARGIN_$(PNR_TOP)),0.2)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# Units with the sweep buffer get a fixed die holding two rows of macros, one
# per bank, with the logic in the channel between them and to their right.
# Other units with macros get a fixed die each (width and height in um), with
# the macros in rows at its bottom. Units with many macros (MACRO_COLUMNS) get
# them in columns along both sides instead, because routes from the channels
# between stacked rows had to squeeze between the macros. In rows, the third
# row of the clutter map left only gaps of 40 to 50 um for those routes, and
# its global route failed on congestion there.
MACRO_DIE_pk_plx_in  = 1400 700
MACRO_DIE_pk_plx_fin = 800 800
MACRO_DIE_pk_plx_asc = 2700 1900
MACRO_DIE_pk_cmap    = 2000 1800
MACRO_COLUMNS        = pk_plx_asc pk_cmap

ifneq ($(filter pk_cfar pk_ing,$(PNR_TOP)),)
export DIE_AREA            = 0 0 1500 1560
export CORE_AREA           = 20 20 1480 1540
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl
export MACRO_PLACE_HALO    = 40 40
else ifneq ($(MACRO_DIE_$(PNR_TOP)),)
export DIE_AREA            = 0 0 $(MACRO_DIE_$(PNR_TOP))
export CORE_AREA          := 20 20 $(foreach size,$(MACRO_DIE_$(PNR_TOP)),$(shell echo $$(( $(size) - 20 ))))
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_$(if $(filter $(PNR_TOP),$(MACRO_COLUMNS)),columns,rows).tcl
export MACRO_PLACE_HALO    = 40 40
else
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
endif

export PLACE_DENSITY       = 0.60
export PDN_TCL             = $(SYN_DIR)/pdn.tcl

# Resets reach thousands of flops unbuffered until repair after placement,
# so the steps before it time data pins only. The constraints that the
# floorplan writes carry that setting into every later step, so the
# floorplan turns recovery and removal checks and the clear and preset arcs
# on again before it writes them.
export PRE_FLOORPLAN_TCL            = $(SYN_DIR)/data_timing.tcl
export POST_FLOORPLAN_TCL           = $(SYN_DIR)/reset_timing.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(SYN_DIR)/data_timing.tcl
export PRE_IO_PLACEMENT_TCL         = $(SYN_DIR)/data_timing.tcl
export PRE_GLOBAL_PLACE_TCL         = $(SYN_DIR)/data_timing.tcl

export USE_FILL = 1
