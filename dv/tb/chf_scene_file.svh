// ============================================================================
// chf_scene_file.svh : scene case loader, expected results and dump
// ============================================================================

class chf_scene_test extends chf_test;
  string         path;
  string         dump_path;
  string         model_path;
  bit            model_only;
  chf_job        file_jobs        [$];
  int            posted;
  bit     [63:0] expected[string];
  int            line_number;

  function new(string name);
    super.new(name);
    budget = 2000000;
    posted = 0;
  endfunction

  static function string key(int job, int ray);
    return $sformatf("%0d/%0d", job, ray);
  endfunction

  function string strip(string line);
    int    cut;
    string text;
    cut = -1;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") begin
        cut = i;
        break;
      end
    end
    text = (cut >= 0) ? line.substr(0, cut - 1) : line;
    while (text.len() > 0 && (text[text.len()-1] == "\n" || text[text.len()-1] == "\r" ||
                              text[text.len()-1] == " " || text[text.len()-1] == "\t"))
    text = text.substr(0, text.len() - 2);
    while (text.len() > 0 && (text[0] == " " || text[0] == "\t"))
    text = text.substr(1, text.len() - 1);
    return text;
  endfunction

  task reg_line(string line);
    bit [31:0] offset;
    bit [31:0] value;
    if ($sscanf(line, "reg %h %h", offset, value) != 2) begin
      tb_error($sformatf("%s:%0d: bad reg line", path, line_number));
      return;
    end
    if (offset inside {REG_CONTROL, REG_RING_BASE, REG_RING_SIZE, REG_RING_TAIL}) begin
      tb_info($sformatf(
              "%s:%0d: ring and control registers belong to the testbench, line skipped",
              path,
              line_number
              ));
      return;
    end
    env.reg_write_ok(offset, value);
  endtask

  task job_line(string line);
    bit [31:0] ray_base;
    bit [31:0] list_base;
    bit [31:0] result_base;
    bit [31:0] count;
    bit [31:0] seq;
    chf_job    job;
    if ($sscanf(
            line, "job %h %h %h %h %h", ray_base, list_base, result_base, count, seq
        ) != 5) begin
      tb_error($sformatf("%s:%0d: bad job line", path, line_number));
      return;
    end
    job             = new();
    job.number      = file_jobs.size();
    job.ray_base    = ray_base;
    job.list_base   = list_base;
    job.result_base = result_base;
    job.count       = count;
    job.seq         = seq[7:0];
    file_jobs.push_back(job);
  endtask

  virtual task run_line();
    for (int j = posted; j < file_jobs.size(); j++) begin
      if (model_only) begin
        file_jobs[j].epoch = env.epochs.find(file_jobs[j].seq);
        for (int i = 0; i < int'(file_jobs[j].count); i++) void'(env.sb.predict(file_jobs[j], i));
      end else begin
        env.post(file_jobs[j]);
      end
    end
    posted = file_jobs.size();
    if (model_only) return;
    env.advance_tail();
    env.enable(1);
    env.wait_done();
  endtask

  task expect_line(string line);
    bit [31:0] job;
    bit [31:0] ray;
    bit [63:0] value;
    if ($sscanf(line, "expect %h %h %h", job, ray, value) != 3) begin
      tb_error($sformatf("%s:%0d: bad expect line", path, line_number));
      return;
    end
    expected[key(int'(job), int'(ray))] = value;
  endtask

  task load(int file);
    string line;
    string command;
    line_number = 0;
    while (!$feof(
        file
    )) begin
      line = "";
      if ($fgets(line, file) == 0) break;
      line_number++;
      line = strip(line);
      if (line.len() == 0) continue;
      if ($sscanf(line, "%s", command) != 1) continue;
      case (command)
        "reg": reg_line(line);
        "commit": env.commit_now();
        "beat": begin
          bit [ 31:0] address;
          bit [255:0] data;
          if ($sscanf(line, "beat %h %h", address, data) != 2 || address[4:0] != 0)
            tb_error($sformatf("%s:%0d: bad beat line", path, line_number));
          else env.mem.write_beat(address, data);
        end
        "job": job_line(line);
        "run": run_line();
        "expect": expect_line(line);
        default: tb_error($sformatf("%s:%0d: unknown command %s", path, line_number, command));
      endcase
    end
  endtask

  // Expected lines against the testbench model and the unit
  // Expected lines come from a model with smooth blending, so a build without
  // it checks a blending case against its own model only
  function void check_expected();
    int model_misses;
    int unit_misses;
    model_misses = 0;
    unit_misses  = 0;
    if (!env.model.smooth_build && expected.num() > 0) begin
      foreach (env.epochs.epochs[e]) begin
        if (env.epochs.epochs[e].blend_radius() != 0) begin
          tb_info("case blends, so its expect lines do not apply to this build");
          return;
        end
      end
    end
    foreach (expected[name]) begin
      int            job;
      int            ray;
      chf_ray_result prediction;
      void'($sscanf(name, "%d/%d", job, ray));
      if (job >= file_jobs.size() || ray >= int'(file_jobs[job].count)) begin
        tb_error($sformatf("expect for job %0d ray %0d, which the file never posts", job, ray));
        continue;
      end
      prediction = env.sb.predict(file_jobs[job], ray);
      if (prediction != null && prediction.value() != expected[name]) begin
        model_misses++;
        tb_error($sformatf(
                 "job %0d ray %0d: file expects %s, testbench model %s",
                 job,
                 ray,
                 result_image(
                     expected[name]
                 ),
                 prediction.image()
                 ));
      end
      if (!model_only && file_jobs[job].results.exists(
              ray
          ) && file_jobs[job].results[ray] != expected[name]) begin
        unit_misses++;
        tb_error($sformatf(
                 "job %0d ray %0d: file expects %s, unit wrote %s",
                 job,
                 ray,
                 result_image(
                     expected[name]
                 ),
                 result_image(
                     file_jobs[job].results[ray]
                 )
                 ));
      end
    end
    tb_info($sformatf(
            "%0d expected results, %0d differ from the model, %0d from the unit",
            expected.num(),
            model_misses,
            unit_misses
            ));
  endfunction

  function void write_dump(string file_name, bit from_model);
    int file;
    file = $fopen(file_name, "w");
    if (file == 0) begin
      tb_error($sformatf("cannot open %s", file_name));
      return;
    end
    foreach (file_jobs[j])
    for (int i = 0; i < int'(file_jobs[j].count); i++) begin
      if (from_model) begin
        chf_ray_result prediction;
        prediction = env.sb.predict(file_jobs[j], i);
        if (prediction != null) $fdisplay(file, "ray %0h %0h %016h", j, i, prediction.value());
      end else if (file_jobs[j].results.exists(i)) begin
        $fdisplay(file, "ray %0h %0h %016h", j, i, file_jobs[j].results[i]);
      end
    end
    $fclose(file);
  endfunction

  // Whole-run figures, cold misses and the tail of the last job included
  task report_stats();
    bit  [31:0] totals[14];
    real        steps;
    env.read_stats(totals);
    steps = real'(totals[1]);
    if (steps == 0.0 || totals[0] == 0) begin
      tb_error("no steps or cycles counted for the scene");
      return;
    end
    tb_metric("scene_steps_per_cycle", steps / real'(totals[0]));
    tb_metric("scene_passes_per_step", real'(totals[2]) / steps);
    tb_metric("scene_two_pass_per_step", real'(totals[3]) / steps);
    tb_metric("scene_replays_per_step", real'(totals[4]) / steps);
    tb_metric("scene_conflicts_per_step", real'(totals[9]) / steps);
    tb_metric("scene_hit_rate", (totals[6] != 0) ? 1.0 - real'(totals[8]) / real'(totals[6]) : 0.0);
    tb_metric("scene_served_rate", (totals[6] != 0) ? real'(totals[7]) / real'(totals[6]) : 0.0);
  endtask

  virtual task run();
    int file;
    model_only = $test$plusargs("model_only");
    if (!$value$plusargs("scene=%s", path)) begin
      tb_error("test scene needs +scene=<path>");
      return;
    end
    if (!$value$plusargs("dump=%s", dump_path)) dump_path = "";
    if (!$value$plusargs("model_dump=%s", model_path)) model_path = "";
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot open scene %s", path));
      return;
    end

    // The ring sits far above the addresses a baked scene uses
    env.model_only = model_only;
    if (!model_only) begin
      env.read_config();
      env.configure_ring(32'hF000_0000, 8);
      env.reg_write_ok(REG_IRQ_ENABLE, 32'h7);
    end else begin
      env.model.smooth_build = !$test$plusargs("stripped");
    end
    if (!model_only && env.stats) env.reg_write_ok(REG_STAT_CLEAR, 32'h1);
    load(file);
    $fclose(file);
    check_expected();
    if (!model_only && env.stats && $test$plusargs("measure")) report_stats();
    if (model_path != "") write_dump(model_path, 1);
    if (dump_path != "" && !model_only) write_dump(dump_path, 0);
    tb_info($sformatf("scene %s: %0d jobs", path, file_jobs.size()));
  endtask
endclass
