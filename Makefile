# ============================================================================
# Makefile : lint, simulation, elaboration and CI targets
# ============================================================================

SHELL := /bin/bash

JOBS    ?= $(shell nproc)
TIMEOUT ?= 600
TEST    ?=
SEED    ?= 1
BUILD   ?= full
PLUSARGS ?=

SHIPPED_BUILDS := full stripped
VLT_WAIVERS    := rtl/lint/verilator.vlt
REGRESS        := python3 scripts/regress.py --jobs $(JOBS) --timeout $(TIMEOUT)

SOAK_TIMEOUT ?= 3600

.PHONY: ci lint test elab formal model perf soak top mutants clean

# ============================================================================
# CI
# ============================================================================

CI_STEPS := lint elab coverage formal mutants

# Each step runs on its own, so that the log gives the cost of each. The
# mutant step takes its unmutated runs from the coverage step just before it.
ci:
	@set -e; for step in $(CI_STEPS); do \
	  TIMEFORMAT="ci: step $$step wall %R s, user %U s, sys %S s"; \
	  time $(MAKE) --no-print-directory $$step MUTANT_BASELINE=build/cov/regress.log; \
	done

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(SHIPPED_BUILDS))

lint-%:
	@test -f rtl/chf_$*.f || { echo "lint: rtl/chf_$*.f is missing"; exit 1; }
	@mkdir -p build/lint/$*
	verilator --lint-only -Wall --Mdir build/lint/$* $(VLT_WAIVERS) \
	  -f rtl/chf_$*.f --top-module chf_top
	slang -Werror -f rtl/chf_$*.f --top chf_top

# ============================================================================
# Simulation
# ============================================================================

test:
	$(REGRESS)

test-%:
	$(REGRESS) --unit $*

top:
	@test -n "$(TEST)" || { echo "top: set TEST=<name>"; exit 1; }
	$(REGRESS) --top $(TEST) --seed $(SEED) --build $(BUILD) --plusargs "$(PLUSARGS)"

perf:
	$(REGRESS) --perf --seed $(SEED) --build $(BUILD) --plusargs "$(PLUSARGS)"

soak:
	python3 scripts/regress.py --jobs $(JOBS) --timeout $(SOAK_TIMEOUT) --list soak.list

# ============================================================================
# Coverage
# ============================================================================

COV_TIMEOUT ?= 1200

# The instrumented top-level build took over 1,800 s of wall time on a loaded host
COV_COMPILE_TIMEOUT ?= 3600

.PHONY: coverage

coverage:
	rm -rf build/cov/log
	@mkdir -p build/cov
	set -o pipefail; python3 scripts/regress.py --jobs $(JOBS) --timeout $(COV_TIMEOUT) \
	  --compile-timeout $(COV_COMPILE_TIMEOUT) --coverage \
	  | tee build/cov/regress.log
	python3 scripts/coverage.py

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix elab-,$(SHIPPED_BUILDS))

elab-%:
	scripts/elab.sh $*

# ============================================================================
# Formal
# ============================================================================

FORMAL_JOBS ?= $(shell j=$(JOBS); echo $$((j < 4 ? j : 4)))

formal:
	JOBS=$(FORMAL_JOBS) scripts/formal.sh

# ============================================================================
# Mutation check
# ============================================================================

MUTANT_TIMEOUT  ?= 300
MUTANT_BASELINE ?=

mutants:
	python3 scripts/mutants.py --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  $(if $(MUTANT_BASELINE),--baseline-log $(MUTANT_BASELINE))

# ============================================================================
# Models and housekeeping
# ============================================================================

model:
	$(MAKE) -C model

clean:
	rm -rf build

# ============================================================================
# Synthesis and layout
# ============================================================================

SYN_HOME  := $(CURDIR)/build/syn
SYN_CORES := $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))
UNIT      ?=

# Units of the layout build, smallest first
PNR_UNITS := chf_regs chf_mem chf_fold chf_rayq chf_result chf_epoch \
             chf_trilin chf_box chf_cone chf_xform chf_bcache

# Layout modules as module:unit, in the order they are run. A unit above
# 40,000 cells is laid out as its sub-modules, a repeated lane once.
PNR_COVER := chf_rayq_admit:chf_rayq \
             chf_rayq_jobs:chf_rayq \
             chf_regs:chf_regs \
             chf_mem:chf_mem \
             chf_result:chf_result \
             chf_epoch:chf_epoch \
             chf_trilin_lane:chf_trilin \
             chf_box_lane:chf_box \
             chf_box_floor:chf_box \
             chf_box_fifo:chf_box \
             chf_box_tables:chf_box \
             chf_rayq_sched:chf_rayq \
             chf_rayq_prefetch:chf_rayq \
             chf_xform_lane:chf_xform \
             chf_cone_seed:chf_cone \
             chf_cone_quotient:chf_cone \
             chf_cone_recip:chf_cone \
             chf_cone_sqrt:chf_cone \
             chf_fold:chf_fold \
             chf_bcache_outcome:chf_bcache \
             chf_bcache_fill:chf_bcache \
             chf_bcache_waiters:chf_bcache \
             chf_bcache_mshr:chf_bcache \
             chf_bcache_ind:chf_bcache \
             chf_bcache_brick:chf_bcache
PNR_MODULES = $(foreach pair,$(PNR_COVER),$(firstword $(subst :, ,$(pair))))
PNR_UNIT_OF = $(lastword $(subst :, ,$(filter $(1):%,$(PNR_COVER))))

ORFS       = env TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             WORK_HOME=$(SYN_HOME) NUM_CORES=$(SYN_CORES)
SYN_TIMING = RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing run
PNR_CHECK  = RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff run
NETLIST    = $(SYN_HOME)/results/asap7/chf_top_layout/base/1_2_yosys.v

.PHONY: synth synth-unit pnr pnr-report netlist netlist-check flow-check

flow-check:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "syn: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }

synth: flow-check
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/full/config.mk synth
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/full/config.mk $(SYN_TIMING)

synth-unit: flow-check
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT=<chf_unit>"; exit 1; }
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk UNIT=$(UNIT) CHF_BUILD=$(BUILD) synth
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk UNIT=$(UNIT) CHF_BUILD=$(BUILD) $(SYN_TIMING)

# UNIT=<module> lays out one module of the list, or any module of the core
# as its own top. Without UNIT every module of the list is laid out in turn.
ifeq ($(UNIT),)
pnr: flow-check
	@failed=""; \
	for module in $(PNR_MODULES); do \
	  $(MAKE) --no-print-directory pnr UNIT=$$module || failed="$$failed $$module"; \
	done; \
	$(MAKE) --no-print-directory pnr-report || exit 1; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }
else
pnr: flow-check
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk UNIT=$(UNIT) finish
	$(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/layout/config.mk UNIT=$(UNIT) $(PNR_CHECK)
	python3 scripts/pnr_report.py $(SYN_HOME) $(UNIT):$(or $(call PNR_UNIT_OF,$(UNIT)),$(UNIT))
endif

pnr-report:
	python3 scripts/pnr_report.py $(SYN_HOME) $(PNR_COVER) --out $(SYN_HOME)/pnr_modules.txt

# Whole layout build with the unit hierarchy kept, timed per unit
NETLIST_FLOW = $(ORFS) DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk UNIT=chf_top \
               CHF_BUILD=layout CHF_UNITS="$(PNR_UNITS)"
NETLIST_TEST ?= single_job

netlist: flow-check
	$(NETLIST_FLOW) synth
	$(NETLIST_FLOW) $(SYN_TIMING)

netlist-check: flow-check
	$(NETLIST_FLOW) synth
	syn/netlist_reset.sh $(NETLIST) $(CURDIR)/build/netlist/reset
	JOBS=$(shell j=$(JOBS); echo $$((j < 3 ? j : 3))) CHF_UNITS="$(PNR_UNITS)" \
	  syn/netlist_test.sh $(NETLIST) $(CURDIR)/build/netlist/test $(NETLIST_TEST) $(SEED)
	@echo "netlist-check: PASS, reset check and $(NETLIST_TEST) seed $(SEED) on the layout netlist"
