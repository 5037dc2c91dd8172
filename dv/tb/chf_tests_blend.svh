// ============================================================================
// chf_tests_blend.svh : blend of two unselected box floors
// ============================================================================

class chf_blend_test extends chf_test;
  localparam int RAYS = 32;
  localparam real GAP_HALF = 3.0;
  localparam real RADIUS = 1.5;

  function new(string name);
    super.new(name);
  endfunction

  // Two spheres side by side on x, with margins below R / 4, so that a ray
  // down the gap keeps both boxes unselected while their floors sit within
  // the blend radius of each other. The fillet closes the gap to within
  // epsilon and a single floor steps through it. The two floors blend below
  // zero near the boxes, so these rays end there, ahead of the fillet.
  task blend_fillet();
    chf_asset asset;
    chf_job   jobs       [$];
    chf_job   job;
    int       differ;
    int       stepped;
    int       former_fit;
    env.standard_setup();
    asset = env.scene.bake_one(SHAPE_SPHERE, 1.3, 0.0, 0.0, 2, 2, 2);
    void'(env.scene.place(asset, 20.0 - GAP_HALF, 20.0, 20.0, 0.5, 0.0, 0.01));
    void'(env.scene.place(asset, 20.0 + GAP_HALF, 20.0, 20.0, 0.5, 0.0, 0.01));
    env.load_instances();
    env.set_params(16'd1024, 16'd262, 16'd64, 16'd29491);
    env.set_blend(RADIUS);
    env.commit_now();

    // Rays down the gap
    job = env.new_job(RAYS, env.epochs.current_seq());
    for (int i = 0; i < RAYS; i++) begin
      real origin   [3];
      real direction[3];
      int  list     [$];
      origin    = '{20.0 + 0.05 * ((i % 9) - 4), 19.0 + 0.25 * (i / 9), 8.0};
      direction = '{0.004 * ((i % 5) - 2), 0.003 * ((i % 3) - 1), 1.0};
      env.scene.write_ray(job.ray_address(i), origin, direction, 0.0, 24.0, 32'(i));
      list = (i % 2 == 0) ? '{0, 1} : '{1, 0};
      env.scene.write_list(job.list_address(i), 2, list);
    end
    jobs.push_back(job);
    run_jobs(jobs);

    // Same rays on the former single floor
    differ                 = 0;
    stepped                = 0;
    former_fit             = 0;
    env.model.single_floor = 1;
    foreach (job.predicted[i]) begin
      chf_ray_result former;
      former = env.model.predict(job.epoch, job.ray_address(i), job.list_address(i));
      if (former.value() != job.predicted[i].value()) begin
        differ++;
        tb_debug($sformatf(
                 "ray %0d: %s, single floor %s", i, job.predicted[i].image(), former.image()));
      end
      if (job.predicted[i].status == ST_SHADOW && former.status != ST_SHADOW) stepped++;
      if (job.results.exists(i) && job.results[i] == former.value()) former_fit++;
    end
    env.model.single_floor = 0;
    tb_info($sformatf(
            "%0d of %0d rays differ on one floor, %0d pass the fillet there, %0d results fit it",
            differ,
            RAYS,
            stepped,
            former_fit
            ));

    // Without blending both rules give the same distance
    if (env.smooth) begin
      require(differ > 0, "a result that depends on the second floor");
      require(stepped > 0, "a fillet that a single floor steps through");
    end else if (differ != 0) begin
      tb_error($sformatf("%0d rays differ on a single floor without blending", differ));
    end
  endtask

  virtual task run();
    case (name)
      "blend_fillet": blend_fillet();
      default:        tb_error($sformatf("no blend case %s", name));
    endcase
  endtask
endclass

function automatic chf_test create_blend_test(string name);
  chf_blend_test test;
  if (name != "blend_fillet") return null;
  test = new(name);
  return test;
endfunction
