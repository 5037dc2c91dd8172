// ============================================================================
// chf_turn_bound_pkg.sv : priority turn bounds T and W for a build
// ============================================================================

package chf_turn_bound_pkg;

  // ==========================================================================
  // Terms
  // ==========================================================================

  typedef struct {
    longint slots;
    longint groups;
    longint picks_ahead;
    longint ready_wait;
    longint loop;
    longint pick_to_allocate;
    longint woken_pass;
    longint holder_pass;
    longint fill;
    longint error_free;
    longint unpin;
    longint mshr_wait;
    longint way_wait;
    longint own_fill;
    longint round;
    longint lane_rounds;
    longint turn;
    longint hand_over;
    longint wait_cycles;
    longint commit_cost;
  } turn_terms_t;

  localparam int PICK_TO_ALLOCATE = 3 + 15 + 1 + 11 + 6;
  localparam int BANK_BEAT_CYCLES = 3 * 16 * 16 + 36 * 16 + 2;

  // Step loop latency of the design: 107 cycles with blending, 100 without
  function automatic int step_loop(bit smooth_blend);
    return smooth_blend ? 107 : 100;
  endfunction

  function automatic turn_terms_t turn_terms(int slots, int loop_latency, int latency);
    turn_terms_t t;
    t.slots            = slots;
    t.groups           = (slots + 15) / 16;
    t.picks_ahead      = 15 + 16 * (t.groups - 1);
    t.ready_wait       = 2 * t.picks_ahead + 32;
    t.loop             = loop_latency + 1;
    t.pick_to_allocate = PICK_TO_ALLOCATE;
    t.woken_pass       = t.loop + t.ready_wait + t.pick_to_allocate;
    t.holder_pass      = t.woken_pass + 1;
    t.fill             = 4 + 2 * latency + BANK_BEAT_CYCLES;
    t.error_free       = 2 * t.loop + t.ready_wait + (slots - 1) + latency + 2;
    t.unpin            = 2 * t.woken_pass > t.error_free ? 2 * t.woken_pass : t.error_free;
    t.mshr_wait        = t.fill + t.unpin + 2 + t.woken_pass + t.holder_pass;
    t.way_wait         = t.fill + t.unpin + t.holder_pass;
    t.own_fill         = t.fill + t.holder_pass;
    t.round            = 2 * t.mshr_wait + t.way_wait + t.own_fill;
    t.lane_rounds      = t.holder_pass + 2 * t.round + t.mshr_wait + t.way_wait;
    t.turn             = 8 * t.lane_rounds + t.loop;
    t.hand_over        = 2 + (slots - 1);
    t.wait_cycles      = slots * (t.turn + t.hand_over);
    t.commit_cost      = t.lane_rounds + 16;
    return t;
  endfunction

endpackage
