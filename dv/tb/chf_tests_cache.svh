// ============================================================================
// chf_tests_cache.svh : priority turn log and overfilled-set scene test
// ============================================================================

// ============================================================================
// Turn log
// ============================================================================

class chf_turn_log;
  localparam int SLOTS = chf_pkg::MAX_SLOTS;

  static longint turns;
  static longint faults;
  static bit     held;
  static bit     landing;
  static int     holder;
  static longint started;
  static longint longest_turn;
  static int     longest_turn_slot;
  static longint step_from         [SLOTS];
  static bit     step_open         [SLOTS];
  static longint longest_step;
  static int     longest_step_slot;

  static function void clear();
    turns             = 0;
    faults            = 0;
    held              = 0;
    holder            = -1;
    longest_turn      = 0;
    longest_turn_slot = -1;
    longest_step      = 0;
    longest_step_slot = -1;
    foreach (step_open[i]) step_open[i] = 0;
  endfunction

  static function void fault(string message);
    faults++;
    if (faults <= 10) tb_error($sformatf("turn probe: %s", message));
  endfunction

  // Called once a cycle by the probe, before the units update
  static function void clock(bit reset, bit turn_start, bit turn_end, int turn_slot,
                             bit admit_valid, int admit_slot, bit writeback_valid,
                             int writeback_slot, bit writeback_step, bit writeback_done);
    if (reset) begin
      held = 0;
      foreach (step_open[i]) step_open[i] = 0;
      return;
    end

    // Turns
    if (turn_end) begin
      if (!held) fault("a turn ends while no slot holds one");
      else if (now_cycle - started > longest_turn) begin
        longest_turn      = now_cycle - started;
        longest_turn_slot = holder;
      end
      held    = 0;
      landing = 0;
    end else if (held && landing) begin
      // The holder's slot shows from the cycle after the landing
      holder  = turn_slot;
      landing = 0;
    end else if (held && turn_slot != holder) begin
      fault($sformatf("turn slot moves from %0d to %0d within a turn", holder, turn_slot));
      holder = turn_slot;
    end
    if (turn_start) begin
      if (held)
        fault($sformatf("a turn lands for slot %0d while slot %0d holds one", turn_slot, holder));
      turns++;
      held    = 1;
      landing = 1;
      holder  = turn_slot;
      started = now_cycle;
    end

    // Steps, from admission or the previous step to the next step or the result
    if (admit_valid) begin
      step_open[admit_slot] = 1;
      step_from[admit_slot] = now_cycle;
    end
    if (writeback_valid && (writeback_step || writeback_done) && step_open[writeback_slot]) begin
      if (now_cycle - step_from[writeback_slot] > longest_step) begin
        longest_step      = now_cycle - step_from[writeback_slot];
        longest_step_slot = writeback_slot;
      end
      step_from[writeback_slot] = now_cycle;
      if (writeback_done) step_open[writeback_slot] = 0;
    end
  endfunction

  // A turn still held counts up to now
  static function longint turn_so_far();
    return held && now_cycle - started > longest_turn ? now_cycle - started : longest_turn;
  endfunction

  // So does a step still open
  static function longint step_so_far();
    longint longest;
    longest = longest_step;
    foreach (step_open[i]) begin
      if (step_open[i] && now_cycle - step_from[i] > longest) longest = now_cycle - step_from[i];
    end
    return longest;
  endfunction
endclass

// ============================================================================
// Overfilled sets
// ============================================================================

// A baked scene whose bricks fall into a few cache sets. Every result is
// checked against the model by the scene loader, every turn against T and
// every ray step against W, the bounds of the priority turn for the build.
class chf_cache_turn_test extends chf_scene_test;
  int min_turns;

  function new(string name);
    super.new(name);
    budget = 6000000;
  endfunction

  // The scenes of this test run at the default memory latency of 200 cycles
  function void bounds(output longint turn_bound, output longint wait_bound);
    chf_turn_bound_pkg::turn_terms_t terms;
    terms = chf_turn_bound_pkg::turn_terms(
        int'(env.config_word[8:0]) + int'(env.config_word[24:22]),
        chf_turn_bound_pkg::step_loop(env.smooth), 200);
    turn_bound = terms.turn;
    wait_bound = terms.wait_cycles;
  endfunction

  virtual task run();
    longint turn_bound;
    longint wait_bound;
    if (!$value$plusargs("min_turns=%d", min_turns)) min_turns = -1;
    chf_turn_log::clear();
    super.run();
    bounds(turn_bound, wait_bound);

    // Two ways a set make the turn common, eight make it rare
    if (min_turns < 0) min_turns = env.config_word[8:0] <= 64 ? 2000 : 1;

    // One commit adds W1 to the wait, which W covers many times over here
    tb_metric("longest_turn", real'(chf_turn_log::turn_so_far()));
    tb_metric("longest_step", real'(chf_turn_log::step_so_far()));
    tb_info($sformatf(
            "%0d turns, longest %0d cycles (slot %0d), longest ray step %0d cycles (slot %0d)",
            chf_turn_log::turns,
            chf_turn_log::turn_so_far(),
            chf_turn_log::longest_turn_slot,
            chf_turn_log::step_so_far(),
            chf_turn_log::longest_step_slot
            ));
    if (chf_turn_log::turn_so_far() > turn_bound) begin
      tb_error($sformatf(
               "a turn lasted %0d cycles, above T = %0d", chf_turn_log::turn_so_far(), turn_bound));
    end
    if (chf_turn_log::step_so_far() > wait_bound) begin
      tb_error($sformatf(
               "a ray step took %0d cycles, above W = %0d", chf_turn_log::step_so_far(), wait_bound
               ));
    end
    if (chf_turn_log::turns < min_turns) begin
      tb_error($sformatf(
               "%0d turns taken, the test needs at least %0d", chf_turn_log::turns, min_turns));
    end
  endtask
endclass

function automatic chf_test create_cache_test(string name);
  case (name)
    "cache_turns": begin
      chf_cache_turn_test test;
      test = new(name);
      return test;
    end
    default: return null;
  endcase
endfunction
