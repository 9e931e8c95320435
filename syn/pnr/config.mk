# ============================================================================
# config.mk  OpenROAD flow settings of one NPU unit or top level
# ============================================================================
PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

ifeq ($(UNIT),)
  $(error UNIT is not set)
endif

export PLATFORM          = asap7
export DESIGN_NAME       = $(UNIT)
export DESIGN_NICKNAME   = $(UNIT)

# The top level takes the constraints of synthesis, the units their own.
SDC_cpr_npu              = $(PNR_CONFIG_DIR)../cpr_npu.sdc
export SDC_FILE          = $(or $(SDC_$(UNIT)),$(PNR_CONFIG_DIR)cpr_unit.sdc)

# ============================================================================
# Reset timing
# ============================================================================
# The reset input fans out to every register and is buffered only by the
# repair after global placement. Floorplan and placement therefore time the
# data inputs alone, and the constraints are read again before the clock tree.
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)data_pins.tcl
export PRE_CTS_TCL       = $(PNR_CONFIG_DIR)all_pins.tcl

# ============================================================================
# Corners
# ============================================================================
export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Memory macros
# ============================================================================
# The macros have one Liberty view, which both corners take.
MACROS_cpr_cmd           = fakeregfile_32x46
MACROS_cpr_acc           = fakeregfile_32x46
MACROS_cpr_red           = fakeregfile_32x46
MACROS_cpr_ppa           = fakeregfile_32x46
MACROS_cpr_gbuf          = fakeram7_256x256
MACROS_cpr_npu           = fakeram7_256x256 fakeregfile_32x46

UNIT_MACROS              = $(MACROS_$(UNIT))
ifneq ($(UNIT_MACROS),)
  export ADDITIONAL_LEFS = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
  export ADDITIONAL_LIBS = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
  export GDS_ALLOW_EMPTY = fake.*
  export MACRO_PLACE_HALO = 2 2
endif

# ============================================================================
# Floorplan and placement
# ============================================================================
UTILIZATION_default      = 50
DENSITY_default          = 0.60

# The 64 bank macros with their halos fill most of a core at 50 %.
UTILIZATION_cpr_gbuf     = 30

export CORE_UTILIZATION  = $(or $(UTILIZATION_$(UNIT)),$(UTILIZATION_default))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(or $(DENSITY_$(UNIT)),$(DENSITY_default))

# ============================================================================
# Timing repair
# ============================================================================
# Detailed routing of the top level took 76 ps off the worst setup slack
# that repair after global routing had left, so repair aims at a margin.
SETUP_MARGIN_cpr_npu     = 80
# cpr_cmd ended 5.8 ps short at WC on a path from the ring configuration
# input into the command fetch, with no repair margin
SETUP_MARGIN_cpr_cmd     = 30

export SETUP_SLACK_MARGIN = $(or $(SETUP_MARGIN_$(UNIT)),0)

# Detailed routing of cpr_ppa took the last picoseconds off the hold slack
# of a rescale product stage at the fast corner (-1.5 ps), so hold repair
# there aims at a margin as well.
HOLD_MARGIN_cpr_ppa      = 10

export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(UNIT)),0)
