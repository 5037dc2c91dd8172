# ============================================================================
# config.mk : layout build through routing, slow and fast corners
# ============================================================================

CHF_BUILD = layout

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME     = chf_top
export DESIGN_NICKNAME = chf_layout

# ============================================================================
# Corners
# ============================================================================

export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================

export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2
