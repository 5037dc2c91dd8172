# ============================================================================
# config.mk : one unit as top, synthesis only
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(CHF_BUILD)

# ============================================================================
# Hierarchy
# ============================================================================

export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1
export CHF_UNITS             = $(UNIT)
