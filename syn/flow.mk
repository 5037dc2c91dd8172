# ============================================================================
# flow.mk : ORFS settings shared by every target
# ============================================================================

CHF_SYN  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
CHF_ROOT := $(abspath $(CHF_SYN)/..)

CHF_BUILD  ?= full
CHF_MACROS := $(basename $(notdir $(filter %.sv,$(shell cat $(CHF_ROOT)/rtl/macros.f))))

# ============================================================================
# Sources
# ============================================================================

# Only the core list is read. The macro models stay out because the
# macros come in as black boxes from their Liberty views.
export PLATFORM           = asap7
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export VERILOG_FILES     := $(shell $(CHF_SYN)/files.sh $(CHF_ROOT)/rtl/chf_core.f)
export VERILOG_DEFINES    = -D CHF_BUILD_$(shell echo $(CHF_BUILD) | tr a-z A-Z)
export SDC_FILE           = $(CHF_SYN)/constraints.sdc

# ============================================================================
# Macros
# ============================================================================

export ADDITIONAL_LEFS = $(foreach macro,$(CHF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CHF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ============================================================================
# Corner and mapping
# ============================================================================

export CORNER         = WC
export ADDER_MAP_FILE =
