# ============================================================================
# config.mk : layout build through routing, slow and fast corners
# ============================================================================

CHF_BUILD = layout

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# The whole top is laid out when UNIT is empty, otherwise one unit as top.
# Both share this file and the constraints.
UNIT ?=

export DESIGN_NAME     = $(if $(UNIT),$(UNIT),chf_top)
export DESIGN_NICKNAME = $(DESIGN_NAME)_layout
export FLOW_VARIANT    = pnr

# ============================================================================
# Corners
# ============================================================================

export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired slightly past zero because the final parasitics come from
# extraction after routing, not from the estimates the repair used.
export HOLD_SLACK_MARGIN = 20

# ============================================================================
# Floorplan
# ============================================================================

export CORE_UTILIZATION  = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55
export MACRO_PLACE_HALO  = 2 2
