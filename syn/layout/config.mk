# ============================================================================
# config.mk : layout build through routing, slow and fast corners
# ============================================================================

CHF_BUILD = layout

include $(dir $(lastword $(MAKEFILE_LIST)))../flow.mk

# The whole top is laid out when UNIT is empty, otherwise one module as top.
# A module of the core is named by itself. A sub-module whose instance sets
# parameters has a layout name of its own below, so that two instances of
# one module keep apart.
UNIT ?=

CHF_MODULE_chf_box_fifo      = chf_box_pass_fifo
CHF_MODULE_chf_box_tables    = chf_epoch_tables
CHF_MODULE_chf_box_floor     = chf_min2_tree
CHF_MODULE_chf_cone_sqrt     = chf_sqrt
CHF_MODULE_chf_cone_recip    = chf_recip
CHF_MODULE_chf_cone_seed     = chf_recip_seed
CHF_MODULE_chf_cone_quotient = chf_recip_quotient

export DESIGN_NAME     = $(or $(CHF_MODULE_$(UNIT)),$(UNIT),chf_top)
export DESIGN_NICKNAME = $(or $(UNIT),chf_top)_layout
export FLOW_VARIANT    = pnr

# ============================================================================
# Parameters
# ============================================================================

# Instances below chf_top of the layout build
CHF_INSTANCE_chf_regs           = u_regs
CHF_INSTANCE_chf_mem            = u_mem
CHF_INSTANCE_chf_result         = u_result
CHF_INSTANCE_chf_epoch          = u_epoch
CHF_INSTANCE_chf_fold           = u_fold
CHF_INSTANCE_chf_rayq_admit     = u_rayq.u_admit
CHF_INSTANCE_chf_rayq_jobs      = u_rayq.u_jobs
CHF_INSTANCE_chf_rayq_sched     = u_rayq.u_sched
CHF_INSTANCE_chf_rayq_prefetch  = u_rayq.u_prefetch
CHF_INSTANCE_chf_trilin_lane    = u_trilin.g_lane[0].u_lane
CHF_INSTANCE_chf_box_lane       = u_box.g_lane[0].u_lane
CHF_INSTANCE_chf_box_floor      = u_box.u_floor_tree
CHF_INSTANCE_chf_box_fifo       = u_box.u_pass_fifo
CHF_INSTANCE_chf_box_tables     = u_box.u_tables
CHF_INSTANCE_chf_xform_lane     = u_xform.g_lane[0].u_lane
CHF_INSTANCE_chf_cone_seed      = u_cone.u_next_seed
CHF_INSTANCE_chf_cone_quotient  = u_cone.u_y_quotient
CHF_INSTANCE_chf_cone_recip     = u_cone.u_aperture_recip
CHF_INSTANCE_chf_cone_sqrt      = u_cone.u_sqrt
CHF_INSTANCE_chf_bcache_outcome = u_bcache.u_outcome
CHF_INSTANCE_chf_bcache_fill    = u_bcache.u_fill
CHF_INSTANCE_chf_bcache_waiters = u_bcache.u_waiters
CHF_INSTANCE_chf_bcache_mshr    = u_bcache.u_mshr
CHF_INSTANCE_chf_bcache_ind     = u_bcache.u_ind
CHF_INSTANCE_chf_bcache_brick   = u_bcache.u_brick

# A module with an instance above takes its integer parameters from that
# instance. A flow top cannot take a type parameter or a value of a package
# type, so the script stops where one of these differs from the module
# default, as the view type of the chf_xform tables does. A module without
# an instance keeps its own defaults. The result is kept in the run folder
# because every flow step reads this file again.
CHF_INSTANCE     = $(CHF_INSTANCE_$(UNIT))
CHF_PARAMS_CACHE = $(WORK_HOME)/objects/$(PLATFORM)/$(DESIGN_NICKNAME)/$(FLOW_VARIANT)/layout_params.txt

ifneq ($(CHF_INSTANCE),)
ifeq ($(origin VERILOG_TOP_PARAMS),command line)
$(error $(UNIT): VERILOG_TOP_PARAMS is taken from chf_top.$(CHF_INSTANCE), not from the command line)
endif
export VERILOG_TOP_PARAMS := $(shell $(CHF_ROOT)/scripts/layout_params.py \
                               --cache $(CHF_PARAMS_CACHE) '$(CHF_INSTANCE)' $(DESIGN_NAME))
ifneq ($(.SHELLSTATUS),0)
$(error $(UNIT): the parameters of $(DESIGN_NAME) at chf_top.$(CHF_INSTANCE) cannot be read)
endif
else ifneq ($(CHF_MODULE_$(UNIT)),)
$(error $(UNIT): a layout name of its own needs the instance that it is taken from)
endif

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

CHF_UTILIZATION = 35
CHF_MARGIN      = 2
CHF_PIN_PITCH   = 0.048 0.064
CHF_PIN_TRACKS  = 2

export CORE_ASPECT_RATIO      = 1
export MACRO_PLACE_HALO       = 2 2

# The density target follows the utilization. On a die sized by its pins
# chf_mem spread into clumps with empty tiles between them, and its first
# detailed routing pass reached 6.7 GB at 40% of the die.
export PLACE_DENSITY_LB_ADDON = 0.20

# The die side is the side that the utilization gives, or the side whose
# edges hold every port bit two tracks apart on both pin layer pairs where
# that is larger. Every flow step reads this file again, so the floorplan
# step finds the synthesis figures.
CHF_STAT  = $(WORK_HOME)/reports/$(PLATFORM)/$(DESIGN_NICKNAME)/$(FLOW_VARIANT)/synth_stat.txt
CHF_FLOOR := $(shell $(CHF_SYN)/floorplan.py $(CHF_STAT) $(DESIGN_NAME) \
               --utilization $(CHF_UTILIZATION) --margin $(CHF_MARGIN) \
               --pin-pitch $(CHF_PIN_PITCH) --pin-tracks $(CHF_PIN_TRACKS))

# Synthesis runs before the statistics exist and needs no floorplan. A
# floorplan step without them stops on the missing die area.
ifeq ($(words $(CHF_FLOOR)),8)
export DIE_AREA  = $(wordlist 1,4,$(CHF_FLOOR))
export CORE_AREA = $(wordlist 5,8,$(CHF_FLOOR))
endif

# ============================================================================
# Pins
# ============================================================================

# Pins go on all four edges over two layer pairs, M4 and M6 on the left and
# right, M5 and M7 on the top and bottom, so that a module with a wide port
# list keeps a die near its utilization.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance $(CHF_PIN_TRACKS) -min_distance_in_tracks
