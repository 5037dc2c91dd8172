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

.PHONY: ci lint test elab model perf top clean

# ============================================================================
# CI
# ============================================================================

ci: lint test elab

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

# ============================================================================
# Elaboration
# ============================================================================

elab: $(addprefix elab-,$(SHIPPED_BUILDS))

elab-%:
	scripts/elab.sh $*

# ============================================================================
# Models and housekeeping
# ============================================================================

model:
	$(MAKE) -C model

clean:
	rm -rf build
