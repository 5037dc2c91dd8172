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

PROTOCOL  := $(BUILD_DIR)/chf_cache_protocol
TWO_RAY   := $(BUILD_DIR)/chf_cache_protocol_two_ray
OLD_FLAG  := $(BUILD_DIR)/chf_cache_protocol_old_flag
LOOSE     := $(BUILD_DIR)/chf_cache_protocol_loose_hold
NO_FIRST  := $(BUILD_DIR)/chf_cache_protocol_no_priority
EDGE      := $(BUILD_DIR)/chf_cache_protocol_edge_request
LANES     := $(BUILD_DIR)/chf_cache_protocol_other_lane
OLD_REC   := $(BUILD_DIR)/chf_cache_protocol_old_record
REPLAY    := $(BUILD_DIR)/chf_cache_protocol_replay_pin
EDGE_HANG := $(BUILD_DIR)/chf_cache_protocol_edge_drain
PIPELINE  := $(BUILD_DIR)/chf_cache_pipeline

PROTOCOL_RUNS := protocol-four-ray protocol-two-ray protocol-old-flag \
                 protocol-loose-hold protocol-no-priority protocol-edge-request \
                 protocol-other-lane protocol-old-record protocol-replay-pin \
                 protocol-edge-drain

.PHONY: all protocol $(PROTOCOL_RUNS) pipeline clean

all: protocol pipeline

# ----------------------------------------------------------------------------
# Generate and compile
# ----------------------------------------------------------------------------

define generate
	@mkdir -p $(BUILD_DIR)
	@command -v $(RUMUR) >/dev/null || { echo "$(RUMUR) not found (Debian package rumur)"; exit 1; }
	$(RUMUR) --threads $(THREADS) --quiet $(RUMUR_FLAGS) --output $@ $<
endef

# Each variant is the model with some constants changed. A constant that
# is not found fails the build, so a renamed constant cannot leave a run
# checking the wrong model.
define variant
	@mkdir -p $(BUILD_DIR)
	cp $< $@
	@for pair in $(1); do \
	  name=$${pair%%:*}; value=$${pair#*:}; \
	  grep -q "^  $$name  *: " $@ || { echo "$$name not found in $<"; exit 1; }; \
	  sed -i "s/^\(  $$name  *: \)[^;]*;/\1$$value;/" $@; \
	done
endef

$(BUILD_DIR)/%.c: %.m
	$(generate)

$(BUILD_DIR)/%.c: $(BUILD_DIR)/%.m
	$(generate)

# Four rays with one step per ray slot, searched to the end on one thread
# with the drain check. The abort and the invalidate are left out, because
# with either of them the search does not finish inside the limit.
$(BUILD_DIR)/chf_cache_protocol.c: THREADS = 1
$(BUILD_DIR)/chf_cache_protocol.m: chf_cache_protocol.m Makefile
	$(call variant,STEP_LIMIT:1 ABORT_ONCE:false INVALIDATES:false)

$(BUILD_DIR)/chf_cache_protocol.c: $(BUILD_DIR)/chf_cache_protocol.m
	$(generate)

# Two rays with every event, searched to the end without the drain check
$(TWO_RAY).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 DRAIN_CHECK:false)

# The starved flag cleared at every issue, as the owner's flag once was
$(OLD_FLAG).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 FLAG_KEPT_IN_FLIGHT:false COVERS:false DRAIN_CHECK:false)

# No hold, with a third slot in set 0 for another ray to take its way again.
# Invalidates and the abort are left out, because with them the search
# does not reach the counterexample inside the time limit.
$(LOOSE).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 SLOT_COUNT:5 HOLD_KEPT:false INVALIDATES:false ABORT_ONCE:false COVERS:false DRAIN_CHECK:false)

# The holder waits for an MSHR in the round-robin with the other rays
$(NO_FIRST).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 PRIORITY_RESERVATION:false COVERS:false DRAIN_CHECK:false)

# The holder's request taken on its rising edge, so an MSHR already free
# when it rises is missed
$(EDGE).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 REQUEST_LEVEL:false COVERS:false DRAIN_CHECK:false)

# A second lane that merges while the first waits, and hit lanes that
# replay, with the rule as written
$(LANES).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 OTHER_LANE:true HIT_REPLAY:true DRAIN_CHECK:false)

# A wait of the served lane that meets the holder's record from before its
# turn is not recorded
$(OLD_REC).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 OTHER_LANE:true RECORD_REPLACED:false COVERS:false DRAIN_CHECK:false)

# A pin kept through every group in which a hit lane replays
$(REPLAY).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 HIT_REPLAY:true REPLAY_KEEP_ONCE:false COVERS:false DRAIN_CHECK:false)

# The edge request again, with the drain check and without the invariant
# that names the missed MSHR. Deadlock detection is turned off, because the
# hang is a stuck state that it would report first, and the run must show
# that the liveness property fails.
$(BUILD_DIR)/chf_cache_protocol_edge_drain.c: RUMUR_FLAGS = --deadlock-detection off
$(EDGE_HANG).m: chf_cache_protocol.m Makefile
	$(call variant,RAY_COUNT:2 STEP_LIMIT:1 REQUEST_LEVEL:false MISSED_CHECK:false COVERS:false)

$(PROTOCOL) $(TWO_RAY) $(OLD_FLAG) $(LOOSE) $(NO_FIRST) $(EDGE) $(LANES) $(OLD_REC) $(REPLAY) $(EDGE_HANG) $(PIPELINE): %: %.c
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

# A run with a part of the rule taken out must stop on the named property,
# and nothing else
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

protocol-four-ray: $(PROTOCOL)
	$(run_model)

protocol-two-ray: $(TWO_RAY)
	$(run_model)

protocol-old-flag: $(OLD_FLAG)
	$(call run_failing_model,starved ray passed over twice by one slot)

protocol-loose-hold: $(LOOSE)
	$(call run_failing_model,holder issued more pass groups than its bound)

protocol-no-priority: $(NO_FIRST)
	$(call run_failing_model,MSHR reserved past the holder)

protocol-edge-request: $(EDGE)
	$(call run_failing_model,free MSHR reaches the holder's request)

protocol-other-lane: $(LANES)
	$(run_model)

protocol-old-record: $(OLD_REC)
	$(call run_failing_model,served lane's fill without the holder as a waiter)

protocol-replay-pin: $(REPLAY)
	$(call run_failing_model,filled line pinned past two groups of its waiter)

protocol-edge-drain: $(EDGE_HANG)
	$(call run_failing_model,liveness property .unit drains. violated)

pipeline: $(PIPELINE)
	$(run_model)

clean:
	rm -rf $(BUILD_DIR)
