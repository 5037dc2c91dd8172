// ============================================================================
// chf_tests_cache.svh : overfilled-set scene test
// ============================================================================

// ============================================================================
// Overfilled sets
// ============================================================================

// A baked scene whose bricks fall into a few cache sets. On top of the
// scoreboard's turn checks, the test needs a count of turns and times every
// ray step against W.
class chf_cache_turn_test extends chf_scene_test;
  int min_turns;

  function new(string name);
    super.new(name);
    budget = 6000000;
  endfunction

  virtual task run();
    if (!$value$plusargs("min_turns=%d", min_turns)) min_turns = -1;
    super.run();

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
    if (chf_turn_log::step_so_far() > chf_turn_log::wait_bound) begin
      tb_error($sformatf(
               "slot %0d took %0d cycles for a ray step, above W = %0d (%s)",
               chf_turn_log::longest_step_slot,
               chf_turn_log::step_so_far(),
               chf_turn_log::wait_bound,
               chf_turn_log::figures()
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
