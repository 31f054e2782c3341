PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME = pln_top

# PNR_BUILD is small or large, from the command line.
export DESIGN_NICKNAME = pln_$(PNR_BUILD)
export SDC_FILE = $(PROJECT_DIR)/syn/constraints.sdc

# MACROS
# Every RAM model in rtl/macros is a platform macro of the same name.
MACRO_NAMES = $(basename $(notdir $(wildcard $(PROJECT_DIR)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)

# The macros have no layout of their own in the platform.
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# Setup is signed off at the slow corner and hold at the fast one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# The platform's 10 um halo would take far more area than the 64 small
# register files themselves. The power grid keeps 2 um around each macro, and
# the placement halo matches it.
export MACRO_PLACE_HALO = 2 2

# PLACEMENT
export PLACE_DENSITY = 0.55
