# ============================================================================
# config.mk : full-size design, full build, synthesis only
# ============================================================================

CHF_BUILD = full

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

export DESIGN_NAME     = chf_top
export DESIGN_NICKNAME = chf_full

# ============================================================================
# Hierarchy
# ============================================================================

# Modules above the platform's keep size stay whole, so ABC maps pieces of
# unit size and every cell path starts with its unit instance for timing.
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1
export CHF_UNITS             = chf_regs chf_epoch chf_mem chf_rayq chf_box chf_xform \
                               chf_bcache chf_trilin chf_fold chf_cone chf_result
