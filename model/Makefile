# ============================================================================
# Makefile : generate, compile and run the Murphi models
# ============================================================================

ROOT      := $(abspath $(CURDIR)/..)
BUILD_DIR := $(ROOT)/build/model
RUMUR     ?= rumur
CC        := gcc
CFLAGS    ?= -O2 -mcx16
TIME_OUT  ?= 300

PROTOCOL := $(BUILD_DIR)/chf_cache_protocol
ONE_WAY  := $(BUILD_DIR)/chf_cache_protocol_one_way
PIPELINE := $(BUILD_DIR)/chf_cache_pipeline

.PHONY: all protocol protocol-two-way protocol-one-way pipeline clean

all: protocol pipeline

# ----------------------------------------------------------------------------
# Generate and compile
# ----------------------------------------------------------------------------

define generate
	@mkdir -p $(BUILD_DIR)
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found (Debian package rumur)"; exit 1; }
	$(RUMUR) --quiet --output $@ $<
endef

$(BUILD_DIR)/%.c: %.m
	$(generate)

$(BUILD_DIR)/%.c: $(BUILD_DIR)/%.m
	$(generate)

# The protocol model also runs with one way per set, the only size at which a
# primary miss can find every way held by a live MSHR.
$(ONE_WAY).m: chf_cache_protocol.m
	@mkdir -p $(BUILD_DIR)
	sed 's/^\(  WAY_COUNT  *: \)2;/\11;/' $< > $@
	@grep -q '^  WAY_COUNT  *: 1;' $@ || { echo "WAY_COUNT not found in $<"; exit 1; }

$(PROTOCOL) $(ONE_WAY) $(PIPELINE): %: %.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------

# The verifier exits non-zero on an error, a deadlock or an unmet cover or
# liveness property. The log must also close with a clean status, so that a
# verifier that dies or is cut off by the time-out never counts as a pass.
define run_model
	@echo "model $(notdir $<): running, limit $(TIME_OUT) s"
	@start=$$(date +%s); \
	timeout $(TIME_OUT) $< > $<.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	grep -E '^[[:space:]]+[0-9]+ states,' $<.log || true; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $<.log; then \
	  echo "model $(notdir $<): FAILED, exit $$status after $$((end - start)) s, log $<.log"; \
	  exit 1; \
	fi; \
	echo "model $(notdir $<): passed in $$((end - start)) s"
endef

protocol: protocol-two-way protocol-one-way

protocol-two-way: $(PROTOCOL)
	$(run_model)

protocol-one-way: $(ONE_WAY)
	$(run_model)

pipeline: $(PIPELINE)
	$(run_model)

clean:
	rm -rf $(BUILD_DIR)
