// ============================================================================
// chf_tests.svh : directed and random top-level tests
// ============================================================================

class chf_test;
  chf_env env;
  string  name;
  longint budget;

  function new(string name);
    this.name = name;
    budget    = 300000;
  endfunction

  virtual task run();
  endtask

  // ==========================================================================
  // Shared sequences
  // ==========================================================================

  task default_params(bit [15:0] limit = 48, real blend = 0.25);
    env.set_params(16'd1024, 16'd262, limit, 16'd29491);
    if (blend > 0.0) env.set_blend(blend);
  endtask

  task setup_scene(int instances = 8, int log2 = 2, bit rotate = 1, bit [15:0] limit = 48,
                   int ring_log2 = 4);
    env.standard_setup(ring_log2);
    env.build_random_scene(instances, log2, rotate);
    env.load_instances();
    default_params(limit);
    env.commit_now();
  endtask

  task run_jobs(chf_job jobs[$], longint timeout = 0);
    foreach (jobs[i]) env.post(jobs[i]);
    env.advance_tail();
    env.enable(1);
    env.wait_done(timeout);
  endtask

  function chf_job scene_job(int count, int max_count = 8, int pad = -1);
    chf_job job;
    job = env.new_job(count, env.epochs.current_seq());
    env.gen_scene_rays(job, max_count, pad);
    return job;
  endfunction

  task require(bit condition, string what);
    if (!condition) tb_error($sformatf("%s: stimulus did not reach %s", name, what));
  endtask
endclass

`include "chf_tests_basic.svh"
`include "chf_tests_epoch.svh"
`include "chf_tests_fault.svh"
`include "chf_tests_perf.svh"
`include "chf_tests_jobs.svh"
`include "chf_tests_protocol.svh"
`include "chf_tests_review.svh"
`include "chf_tests_stress.svh"
`include "chf_tests_cover.svh"
`include "chf_tests_blend.svh"
`include "chf_tests_cache.svh"

// ============================================================================
// Test selection
// ============================================================================

function automatic chf_test create_test(string name);
  chf_test test;
  test = create_basic_test(name);
  if (test == null) test = create_epoch_test(name);
  if (test == null) test = create_fault_test(name);
  if (test == null) test = create_perf_test(name);
  if (test == null) test = create_many_jobs_test(name);
  if (test == null) test = create_protocol_test(name);
  if (test == null) test = create_review_test(name);
  if (test == null) test = create_stress_test(name);
  if (test == null) test = create_cover_test(name);
  if (test == null) test = create_blend_test(name);
  if (test == null) test = create_cache_test(name);
  if (test == null && name == "scene") begin
    chf_scene_test scene;
    scene = new(name);
    test  = scene;
  end
  return test;
endfunction
