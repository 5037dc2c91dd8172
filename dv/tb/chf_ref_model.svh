// ============================================================================
// chf_ref_model.svh : bit-exact ray model and epoch contents
// ============================================================================

// ============================================================================
// Epoch
// ============================================================================

// Register words of the staging bank as captured by one COMMIT
class chf_epoch;
  int unsigned        number;
  bit          [ 7:0] seq;
  bit          [31:0] words         [512];
  longint             commit_cycle;
  longint             retired_cycle;
  bit                 retired_seen;
  bit                 taken;

  function new();
    number        = 0;
    seq           = 0;
    commit_cycle  = -1;
    retired_cycle = -1;
    retired_seen  = 0;
    taken         = 0;
    foreach (words[i]) words[i] = '0;
  endfunction

  function bit [31:0] word(bit [31:0] offset);
    return words[offset[10:2]];
  endfunction

  function bit [15:0] k();
    bit [31:0] value;
    value = word(REG_K);
    return value[15:0];
  endfunction

  function bit [15:0] epsilon();
    bit [31:0] value;
    value = word(REG_EPSILON);
    return value[15:0];
  endfunction

  function bit [15:0] step_limit();
    bit [31:0] value;
    value = word(REG_STEP_LIMIT);
    return value[15:0];
  endfunction

  function bit [15:0] step_scale();
    bit [31:0] value;
    value = word(REG_STEP_SCALE);
    return value[15:0];
  endfunction

  // Bits 31:20 are stored but not used
  function bit [31:0] blend_radius();
    return word(REG_BLEND_RADIUS) & 32'h000F_FFFF;
  endfunction

  function bit [31:0] blend_factor();
    return word(REG_BLEND_FACTOR);
  endfunction

  function bit [31:0] ind_base();
    return word(REG_IND_BASE) & ~32'h1;
  endfunction

  function int inst_count();
    bit [31:0] value;
    value = word(REG_INST_COUNT);
    return int'(value[4:0]);
  endfunction

  function bit [31:0] inst_word(int index, int number);
    return word(REG_INSTANCE + 32'(64 * index + 4 * number));
  endfunction

  function chf_epoch copy();
    chf_epoch other;
    other = new();
    other.words = words;
    return other;
  endfunction
endclass

// ============================================================================
// Predicted result
// ============================================================================

class chf_ray_result;
  bit [ 7:0] visibility;
  bit [ 7:0] status;
  bit [15:0] steps;
  bit [31:0] exit_t;
  // t after each completed step, starting with the t of the first step
  bit [31:0] trajectory     [$];
  int        cause;
  int        count;
  int        max_selected;
  int        two_pass_steps;
  int        selected_hist  [9];
  bit        grazing;
  bit        wide_step;
  bit        inside_start;
  bit        blended;
  bit        outside_grid;
  bit        absent_entry;
  bit [31:0] bricks         [$];
  bit [31:0] lines          [$];

  function new();
    visibility     = 0;
    status         = 0;
    steps          = 0;
    exit_t         = 0;
    cause          = -1;
    count          = 0;
    max_selected   = 0;
    two_pass_steps = 0;
    foreach (selected_hist[i]) selected_hist[i] = 0;
    grazing      = 0;
    wide_step    = 0;
    inside_start = 0;
    blended      = 0;
    outside_grid = 0;
    absent_entry = 0;
  endfunction

  function bit [63:0] value();
    return {exit_t, steps, status, visibility};
  endfunction

  function string image();
    return $sformatf("%s vis=%0d steps=%0d t=%08h", ray_status_name(status), visibility, steps,
                     exit_t);
  endfunction

  function bit uses_line(bit [31:0] address);
    foreach (lines[i]) if (lines[i] == address) return 1;
    return 0;
  endfunction

  function bit uses_brick(bit [31:0] address);
    foreach (bricks[i]) if (bricks[i] == address) return 1;
    return 0;
  endfunction
endclass

function automatic string result_image(bit [63:0] value);
  return $sformatf(
      "%s vis=%0d steps=%0d t=%08h",
      ray_status_name(
          value[15:8]
      ),
      value[7:0],
      value[31:16],
      value[63:32]
  );
endfunction

// ============================================================================
// Model
// ============================================================================

class chf_ref_model;
  chf_mem_model        mem;
  bit                  smooth_build;
  bit           [31:0] atlas_base;
  bit                  trace;
  // Former rule of one box floor, kept to show that a case depends on F2
  bit                  single_floor;
  // Error lines that a test keeps cached after the memory has been repaired
  bit                  error_slots  [bit [14:0]];
  bit                  error_lines  [bit [31:0]];

  function new(chf_mem_model mem);
    this.mem     = mem;
    smooth_build = 1;
    atlas_base   = 0;
    trace        = 0;
    single_floor = 0;
  endfunction

  // A change of bits 31:9 drops the brick error lines and keeps the
  // indirection error lines (section 3.1, section 8)
  function void write_atlas_base(bit [31:0] base);
    if (base[31:9] != atlas_base[31:9]) error_slots.delete();
    atlas_base = base;
  endfunction

  // Byte offset of sample (x, y, z) in a brick (section 4.7)
  static function int brick_offset(int x, int y, int z);
    int row;
    int position;
    row      = 2 * (z >> 1) + ((y >> 1) >> 1);
    position = 4 * ((y >> 1) & 1) + (x >> 1);
    return 32 * (8 * (z & 1) + row) + 8 * ((x & 1) + 2 * (y & 1)) + position;
  endfunction

  // Exact floor of the square root
  static function longint isqrt(longint value);
    longint result;
    longint bit_value;
    longint rest;
    if (value <= 0) return 0;
    result    = 0;
    rest      = value;
    bit_value = 64'sd1 << 62;
    while (bit_value > rest) bit_value = bit_value >>> 2;
    while (bit_value != 0) begin
      if (rest >= result + bit_value) begin
        rest   = rest - (result + bit_value);
        result = (result >>> 1) + bit_value;
      end else begin
        result = result >>> 1;
      end
      bit_value = bit_value >>> 2;
    end
    return result;
  endfunction

  static function longint signed32(bit [31:0] value);
    return longint'($signed(value));
  endfunction

  static function longint signed16(bit [15:0] value);
    return longint'($signed(value));
  endfunction

  static function longint low_half(bit [31:0] value);
    return longint'($signed(value[15:0]));
  endfunction

  static function longint high_half(bit [31:0] value);
    return longint'($signed(value[31:16]));
  endfunction

  static function longint unsigned32(bit [31:0] value);
    return longint'({32'd0, value});
  endfunction

  static function longint max3(longint a, longint b, longint c);
    longint m;
    m = (a > b) ? a : b;
    return (m > c) ? m : c;
  endfunction

  // ==========================================================================
  // Candidate value
  // ==========================================================================

  // Returns 0 on a read error of the indirection line or the brick
  function bit candidate_value(chf_epoch epoch, int index, longint position[3],
                               chf_ray_result result, output longint value);
    longint        coefficient   [3] [3];
    longint        grid          [3];
    longint        translate     [3];
    int            log2          [3];
    longint        cell_pos      [3];
    longint        weight        [3];
    longint        brick         [3];
    longint        entry_index;
    bit     [31:0] word7;
    bit     [31:0] word12;
    bit     [31:0] entry_address;
    bit     [15:0] entry;
    bit     [31:0] brick_address;
    longint        margin;
    longint        dscale;
    longint        samples       [2] [2] [2];
    longint        x_mix         [2] [2];
    longint        y_mix         [2];
    longint        interpolated;

    word7 = epoch.inst_word(index, 7);
    word12 = epoch.inst_word(index, 12);
    margin = signed32(epoch.inst_word(index, 6));
    dscale = longint'({48'd0, word7[31:16]});
    coefficient[0][0] = low_half(epoch.inst_word(index, 8));
    coefficient[0][1] = high_half(epoch.inst_word(index, 8));
    coefficient[0][2] = low_half(epoch.inst_word(index, 9));
    coefficient[1][0] = high_half(epoch.inst_word(index, 9));
    coefficient[1][1] = low_half(epoch.inst_word(index, 10));
    coefficient[1][2] = high_half(epoch.inst_word(index, 10));
    coefficient[2][0] = low_half(epoch.inst_word(index, 11));
    coefficient[2][1] = high_half(epoch.inst_word(index, 11));
    coefficient[2][2] = signed16(word12[15:0]);
    log2[0] = int'(word12[18:16]);
    log2[1] = int'(word12[21:19]);
    log2[2] = int'(word12[24:22]);
    for (int a = 0; a < 3; a++) translate[a] = signed32(epoch.inst_word(index, 13 + a));

    // Grid transform, floor((M P) / 2^10) + TR (section 6.4)
    for (int a = 0; a < 3; a++) begin
      grid[a] = ((coefficient[a][0] * position[0] + coefficient[a][1] * position[1] +
                  coefficient[a][2] * position[2]) >>> 10) + translate[a];
    end

    // Outside the grid the margin stands in (section 6.4)
    for (int a = 0; a < 3; a++) begin
      if (grid[a] < 0 || grid[a] >= (64'sd1 <<< (16 + log2[a]))) begin
        result.outside_grid = 1;
        value = margin;
        return 1;
      end
    end

    // Brick, cell_pos and weight (section 6.4)
    for (int a = 0; a < 3; a++) begin
      longint scaled;
      brick[a]  = grid[a] >>> 16;
      scaled    = 7 * (grid[a] & 64'hFFFF);
      cell_pos[a]   = scaled >>> 16;
      weight[a] = (scaled >>> 8) & 64'hFF;
    end

    // Indirection entry (section 6.5)
    entry_index   = longint'({48'd0, word7[15:0]}) + brick[0] + (brick[1] <<< log2[0]) +
                    (brick[2] <<< (log2[0] + log2[1]));
    entry_address = epoch.ind_base() + 32'(2 * entry_index);
    if (!result.uses_line({entry_address[31:5], 5'd0}))
      result.lines.push_back({entry_address[31:5], 5'd0});
    if (mem.read_fails({entry_address[31:5], 5'd0}, 32) ||
        error_lines.exists({entry_address[31:5], 5'd0})) begin
      result.cause = EB_IND_READ;
      return 0;
    end
    entry = mem.read16(entry_address);
    if (!entry[15]) begin
      result.absent_entry = 1;
      value = margin;
      return 1;
    end

    // Brick line (section 4.7)
    brick_address = {atlas_base[31:9], 9'd0} + 32'(512 * int'(entry[14:0]));
    if (mem.read_fails(brick_address, 512) || error_slots.exists(entry[14:0])) begin
      result.cause = EB_BRICK_READ;
      return 0;
    end
    if (!result.uses_brick(brick_address)) result.bricks.push_back(brick_address);

    // Trilinear sample (section 6.6)
    for (int a = 0; a < 2; a++)
    for (int b = 0; b < 2; b++)
    for (int c = 0; c < 2; c++) begin
      bit [7:0] sample;
      sample = mem.read8(
          brick_address + 32'(brick_offset(
              int'(cell_pos[0]) + a, int'(cell_pos[1]) + b, int'(cell_pos[2]) + c))
      );
      samples[a][b][c] = longint'($signed(sample));
    end
    for (int b = 0; b < 2; b++)
    for (int c = 0; c < 2; c++)
    x_mix[b][c] = samples[0][b][c] * (256 - weight[0]) + samples[1][b][c] * weight[0];
    for (int c = 0; c < 2; c++)
    y_mix[c] = x_mix[0][c] * (256 - weight[1]) + x_mix[1][c] * weight[1];
    interpolated = (y_mix[0] * (256 - weight[2]) + y_mix[1] * weight[2]) >>> 8;

    // Distance scale, floor(V * DSCALE / 2^12) (section 6.6)
    value = (interpolated * dscale) >>> 12;
    return 1;
  endfunction

  // ==========================================================================
  // Ray
  // ==========================================================================

  function chf_ray_result predict(chf_epoch epoch, bit [31:0] ray_address, bit [31:0] list_address);
    chf_ray_result         result;
    bit            [255:0] record;
    bit            [255:0] list;
    longint                origin   [3];
    longint                direction[3];
    longint                tmin;
    longint                tmax;
    int                    count;
    int                    instances[8];
    longint                t;
    longint                aperture;
    longint                previous;
    int                    steps;
    longint                limit;
    longint                k_factor;
    longint                epsilon;
    longint                scale;
    longint                radius;
    longint                factor;
    bit                    blend;

    result = new();

    // Admission reads (section 5.1, section 8)
    if (mem.read_fails(ray_address, 32)) begin
      result.status = ST_MEM_ERROR;
      result.cause  = EB_RAY_READ;
      result.exit_t = 0;
      result.trajectory.push_back(0);
      return result;
    end
    record = mem.read_beat(ray_address);
    for (int a = 0; a < 3; a++) origin[a] = signed32(record[32*a+:32]);
    direction[0] = signed16(record[111:96]);
    direction[1] = signed16(record[127:112]);
    direction[2] = signed16(record[143:128]);
    tmin = unsigned32(record[191:160]);
    tmax = unsigned32(record[223:192]);
    result.trajectory.push_back(32'(tmin));

    if (mem.read_fails(list_address, 32)) begin
      result.status = ST_MEM_ERROR;
      result.cause  = EB_LIST_READ;
      result.exit_t = 32'(tmin);
      return result;
    end
    list = mem.read_beat(list_address);
    count = int'(list[7:0]);
    result.count = count;

    // List check (section 4.3)
    if (count > 8) begin
      result.status = ST_BAD_LIST;
      result.exit_t = 32'(tmin);
      return result;
    end
    for (int c = 0; c < count; c++) begin
      instances[c] = int'(list[8*(c+1)+:8]);
      if (instances[c] >= epoch.inst_count()) begin
        result.status = ST_BAD_LIST;
        result.exit_t = 32'(tmin);
        return result;
      end
    end

    // Empty interval (section 4.4)
    if (tmin >= tmax) begin
      result.status     = ST_EMPTY;
      result.visibility = 8'd255;
      result.exit_t     = 32'(tmin);
      return result;
    end

    k_factor = longint'({48'd0, epoch.k()});
    epsilon  = longint'({48'd0, epoch.epsilon()});
    scale    = longint'({48'd0, epoch.step_scale()});
    limit    = longint'({48'd0, epoch.step_limit()});
    if (limit == 0) limit = 1;
    radius   = unsigned32(epoch.blend_radius());
    factor   = unsigned32(epoch.blend_factor());
    blend    = smooth_build && radius != 0;

    t        = tmin;
    aperture = 65536;
    previous = 0;
    steps    = 0;

    forever begin
      longint position       [3];
      longint bounds         [8];
      bit     selected       [8];
      int     selected_count;
      longint box_floor;
      longint second_floor;
      longint smallest;
      longint second;
      longint distance;
      longint threshold;
      longint y_value;
      longint h_value;
      longint t_next;
      bit     failed;

      // Position, wrapped to 32 bits (section 6.2)
      for (int a = 0; a < 3; a++) begin
        bit [31:0] wrapped;
        wrapped     = 32'(origin[a] + ((t * direction[a]) >>> 14));
        position[a] = signed32(wrapped);
      end

      // Box bound and selection (section 6.3)
      selected_count = 0;
      box_floor      = FIX_MAX_L;
      second_floor   = FIX_MAX_L;
      for (int c = 0; c < count; c++) begin
        longint excess [3];
        longint bound;
        longint margin;
        int     index;
        index = instances[c];
        for (int a = 0; a < 3; a++) begin
          longint low;
          longint high;
          low       = signed32(epoch.inst_word(index, a));
          high      = signed32(epoch.inst_word(index, 3 + a));
          excess[a] = max3(low - position[a], position[a] - high, 0);
        end
        bound = max3(excess[0], excess[1], excess[2]);
        if (((9 * (excess[0] + excess[1] + excess[2])) >>> 4) > bound)
          bound = (9 * (excess[0] + excess[1] + excess[2])) >>> 4;
        if (bound > FIX_MAX_L) bound = FIX_MAX_L;
        bounds[c] = bound;
        // Selection compares the margin unsigned, the value reads it signed
        margin    = unsigned32(epoch.inst_word(index, 6));
        selected[c] = bound <= margin;
        if (selected[c]) begin
          selected_count++;
        end else if (bound < box_floor) begin
          second_floor = box_floor;
          box_floor    = bound;
        end else if (bound < second_floor) begin
          second_floor = bound;
        end
      end
      if (single_floor) second_floor = FIX_MAX_L;
      result.selected_hist[selected_count]++;
      if (selected_count > result.max_selected) result.max_selected = selected_count;
      if (selected_count > 4) result.two_pass_steps++;

      // Values of the step, smallest two of the multiset (section 6.7)
      smallest = box_floor;
      second   = second_floor;
      failed   = 0;
      for (int c = 0; c < count; c++) begin
        longint value;
        if (!selected[c]) continue;
        if (!candidate_value(epoch, instances[c], position, result, value)) begin
          failed = 1;
          continue;
        end
        if (value < smallest) begin
          second   = smallest;
          smallest = value;
        end else if (value < second) begin
          second = value;
        end
      end

      // A failed line finishes the ray at the end of the step (section 6.6)
      if (failed) begin
        result.status     = ST_MEM_ERROR;
        result.visibility = 0;
        result.steps      = 16'(steps);
        result.exit_t     = 32'(t);
        return result;
      end

      // Smooth blend, D = m1 - floor(Z^2 Q / 2^32) (section 6.7)
      distance = smallest;
      if (blend) begin
        longint         z_value;
        logic   [127:0] product;
        z_value = radius - (second - smallest);
        if (z_value < 0) z_value = 0;
        if (z_value > 0) result.blended = 1;
        product  = 128'(z_value) * 128'(z_value) * 128'(factor);
        distance = smallest - longint'(product >> 32);
      end

      if (trace)
        $display(
            "  step %0d t=%0d pos=(%0d %0d %0d) selected=%0d floors=%0d %0d d=%0d a=%0d",
            steps,
            t,
            position[0],
            position[1],
            position[2],
            selected_count,
            box_floor,
            second_floor,
            distance,
            aperture
        );

      // Shadow check, D < floor(E T / 2^16) (section 7.2, check 1)
      threshold = (epsilon * t) >>> 16;
      if (distance < threshold) begin
        if (steps == 0 && distance < 0) result.inside_start = 1;
        result.status     = ST_SHADOW;
        result.visibility = 0;
        result.steps      = 16'(steps + 1);
        result.exit_t     = 32'(t);
        result.trajectory.push_back(32'(t));
        return result;
      end

      // y and h (section 7.3)
      if (steps == 0 || distance >= 2 * previous) begin
        if (steps != 0) result.wide_step = 1;
        y_value = 0;
        h_value = distance;
      end else begin
        y_value = (distance * distance) / (2 * previous);
        h_value = isqrt(distance * distance - y_value * y_value);
      end

      // Aperture (section 7.4)
      if (t - y_value > 0) begin
        longint candidate;
        candidate = (k_factor * h_value * 256) / (t - y_value);
        if (candidate < aperture) aperture = candidate;
      end else begin
        result.grazing = 1;
      end
      previous = distance;

      // Advance, T' = T + floor(S D / 2^15) in 34 bits (section 7.2, check 3)
      steps++;
      t_next = t + ((scale * distance) >>> 15);
      result.trajectory.push_back(32'(t_next > tmax ? tmax : t_next));

      // Termination (section 7.2, checks 4 to 6)
      if (t_next > tmax) begin
        result.status = ST_LIT;
        result.exit_t = 32'(tmax);
        break;
      end
      if (longint'(steps) >= limit) begin
        result.status = ST_STEP_LIMIT;
        result.exit_t = 32'(t_next);
        break;
      end
      t = t_next;
    end

    // Visibility (section 7.5)
    result.steps      = 16'(steps);
    result.visibility = 8'((aperture * 255 + 32768) >>> 16);
    return result;
  endfunction
endclass
