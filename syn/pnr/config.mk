# ============================================================================
# config.mk  OpenROAD flow settings of one NPU unit (UNIT=module)
# ============================================================================
PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

ifeq ($(UNIT),)
  $(error UNIT is not set)
endif

export PLATFORM          = asap7
export DESIGN_NAME       = $(UNIT)
export DESIGN_NICKNAME   = $(UNIT)
export SDC_FILE          = $(PNR_CONFIG_DIR)cpr_unit.sdc

# ============================================================================
# Corners
# ============================================================================
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Memory macros
# ============================================================================
# The macros have one Liberty view, which both corners take.
MACROS_cpr_cmd           = fakeregfile_32x46
MACROS_cpr_acc           = fakeregfile_32x46
MACROS_cpr_ppa           = fakeregfile_32x46
MACROS_cpr_gbuf          = fakeram7_256x256

UNIT_MACROS              = $(MACROS_$(UNIT))
ifneq ($(UNIT_MACROS),)
  export ADDITIONAL_LEFS = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
  export ADDITIONAL_LIBS = $(foreach m,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
  export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*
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
