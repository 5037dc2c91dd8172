# ============================================================================
# config.mk : full-size design, full build, synthesis only
# ============================================================================

CHF_BUILD = full

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME     = chf_top
export DESIGN_NICKNAME = chf_full
