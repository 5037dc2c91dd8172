# ============================================================================
# config.mk : one unit as top, synthesis only
# ============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)_$(CHF_BUILD)
