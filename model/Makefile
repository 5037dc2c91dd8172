# ============================================================================
# Makefile : generate, compile and run the Murphi models
# ============================================================================

ROOT      := $(abspath $(CURDIR)/..)
BUILD_DIR := $(ROOT)/build/model
RUMUR     ?= rumur
THREADS   ?= 2
CC        := gcc
CFLAGS    ?= -O2 -mcx16
TIME_OUT  ?= 300

PROTOCOL := $(BUILD_DIR)/chf_cache_protocol
ONE_WAY  := $(BUILD_DIR)/chf_cache_protocol_one_way
OLD_TURN := $(BUILD_DIR)/chf_cache_protocol_old_turn
HELD     := $(BUILD_DIR)/chf_cache_protocol_held_hold
OLD_FLAG := $(BUILD_DIR)/chf_cache_protocol_old_flag
TWO_PASS := $(BUILD_DIR)/chf_cache_protocol_two_pass
RELEASED := $(BUILD_DIR)/chf_cache_protocol_released_record
PIPELINE := $(BUILD_DIR)/chf_cache_pipeline

PROTOCOL_RUNS := protocol-two-way protocol-one-way protocol-old-turn \
                 protocol-held-hold protocol-old-flag protocol-two-pass \
                 protocol-released-record

.PHONY: all protocol $(PROTOCOL_RUNS) pipeline clean

all: protocol pipeline

# ----------------------------------------------------------------------------
# Generate and compile
# ----------------------------------------------------------------------------

define generate
	@mkdir -p $(BUILD_DIR)
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found (Debian package rumur)"; exit 1; }
	$(RUMUR) --threads $(THREADS) --quiet --output $@ $<
endef

$(BUILD_DIR)/%.c: %.m
	$(generate)

$(BUILD_DIR)/%.c: $(BUILD_DIR)/%.m
	$(generate)

# The protocol model also runs with one way per set, the only size at which a
# primary miss can find every way held by a live MSHR. Two slots are enough
# to exhaust one way, and the third is left out to keep the run short.
$(ONE_WAY).m: chf_cache_protocol.m
	@mkdir -p $(BUILD_DIR)
	sed -e 's/^\(  WAY_COUNT  *: \)2;/\11;/' -e 's/^\(  SLOT_COUNT  *: \)3;/\12;/' $< > $@
	@grep -q '^  WAY_COUNT  *: 1;' $@ || { echo "WAY_COUNT not found in $<"; exit 1; }
	@grep -q '^  SLOT_COUNT  *: 2;' $@ || { echo "SLOT_COUNT not found in $<"; exit 1; }

# The one-way run again with the earlier turn rule, under which an owner's
# turn ends when its pass group finds the MSHR file full, and with exact
# round-robin pointers
$(OLD_TURN).m: $(ONE_WAY).m
	sed -e 's/^\(  OWNER_KEEPS_TURN  *: \)true;/\1false;/' \
	    -e 's/^\(  EXACT_ROUND_ROBIN  *: \)false;/\1true;/' $< > $@
	@grep -q '^  OWNER_KEEPS_TURN  *: false;' $@ || { echo "OWNER_KEEPS_TURN not found in $<"; exit 1; }
	@grep -q '^  EXACT_ROUND_ROBIN  *: true;' $@ || { echo "EXACT_ROUND_ROBIN not found in $<"; exit 1; }

# The one-way run again with the hold taken from the start of the cycle in
# which the owner's turn ends
$(HELD).m: $(ONE_WAY).m
	sed -e 's/^\(  HOLD_RELEASED_AT_TURN_END  *: \)true;/\1false;/' $< > $@
	@grep -q '^  HOLD_RELEASED_AT_TURN_END  *: false;' $@ || { echo "HOLD_RELEASED_AT_TURN_END not found in $<"; exit 1; }

# The one-way run again with the owner's flag set by a pass in the cycle of
# its grant. The flagged owner must be woken by a way given back to issue
# that pass.
$(OLD_FLAG).m: $(ONE_WAY).m
	sed -e 's/^\(  RESERVED_PASS_SETS_FLAG  *: \)false;/\1true;/' \
	    -e 's/^\(  FLAGGED_OWNER_WOKEN  *: \)false;/\1true;/' $< > $@
	@grep -q '^  RESERVED_PASS_SETS_FLAG  *: true;' $@ || { echo "RESERVED_PASS_SETS_FLAG not found in $<"; exit 1; }
	@grep -q '^  FLAGGED_OWNER_WOKEN  *: true;' $@ || { echo "FLAGGED_OWNER_WOKEN not found in $<"; exit 1; }

# Pass groups of two passes, which a ray's record can meet before the last
# pass. Two slots, no error fills, no abort and no drain check keep the run
# inside its limit.
$(TWO_PASS).m: chf_cache_protocol.m
	@mkdir -p $(BUILD_DIR)
	sed -e 's/^\(  LANE_COUNT  *: \)1;/\12;/' -e 's/^\(  SLOT_COUNT  *: \)3;/\12;/' \
	    -e 's/^\(  ERROR_FILLS  *: \)true;/\1false;/' -e 's/^\(  ABORT_ONCE  *: \)true;/\1false;/' \
	    -e 's/^\(  DRAIN_CHECK  *: \)true;/\1false;/' $< > $@
	@for name in LANE_COUNT:2 SLOT_COUNT:2 ERROR_FILLS:false ABORT_ONCE:false DRAIN_CHECK:false; do \
	  grep -q "^  $${name%%:*}  *: $${name#*:};" $@ || { echo "$${name%%:*} not found in $<"; exit 1; }; \
	done

# The two-pass run again with a met record released at the last pass
$(RELEASED).m: $(TWO_PASS).m
	sed -e 's/^\(  KEEP_MET_RECORD  *: \)true;/\1false;/' $< > $@
	@grep -q '^  KEEP_MET_RECORD  *: false;' $@ || { echo "KEEP_MET_RECORD not found in $<"; exit 1; }

$(PROTOCOL) $(ONE_WAY) $(OLD_TURN) $(HELD) $(OLD_FLAG) $(TWO_PASS) $(RELEASED) $(PIPELINE): %: %.c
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

# A run with an earlier rule must stop on the named property, and nothing
# else
define run_failing_model
	@echo "model $(notdir $<): running, must fail, limit $(TIME_OUT) s"
	@start=$$(date +%s); \
	timeout $(TIME_OUT) $< > $<.log 2>&1; status=$$?; \
	end=$$(date +%s); \
	if [ $$status -ne 1 ] || ! grep -q "$(1)" $<.log; then \
	  echo "model $(notdir $<): did not fail as expected, exit $$status, log $<.log"; \
	  exit 1; \
	fi; \
	echo "model $(notdir $<): failed as expected in $$((end - start)) s"
endef

protocol: $(PROTOCOL_RUNS)

protocol-two-way: $(PROTOCOL)
	$(run_model)

protocol-one-way: $(ONE_WAY)
	$(run_model)

protocol-old-turn: $(OLD_TURN)
	$(call run_failing_model,way waiter passed over by a second turn of a ray)

protocol-held-hold: $(HELD)
	$(call run_failing_model,invariant \"parked ray has a waker\" failed)

protocol-old-flag: $(OLD_FLAG)
	$(call run_failing_model,way owner reserved twice)

protocol-two-pass: $(TWO_PASS)
	$(run_model)

protocol-released-record: $(RELEASED)
	$(call run_failing_model,invariant \"parked ray has a waker\" failed)

pipeline: $(PIPELINE)
	$(run_model)

clean:
	rm -rf $(BUILD_DIR)
