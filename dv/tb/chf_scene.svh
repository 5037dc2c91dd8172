// ============================================================================
// chf_scene.svh : baked shapes, instances, rays and candidate lists
// ============================================================================

localparam int SHAPE_SPHERE = 0;
localparam int SHAPE_BOX = 1;
localparam int SHAPE_TORUS = 2;

class chf_shape;
  int  kind;
  real center[3];
  real size  [3];

  function new(int kind = SHAPE_SPHERE, real x = 0.0, real y = 0.0, real z = 0.0, real a = 1.0,
               real b = 1.0, real c = 1.0);
    this.kind = kind;
    center    = '{x, y, z};
    size      = '{a, b, c};
  endfunction

  static function real length3(real x, real y, real z);
    return $sqrt(x * x + y * y + z * z);
  endfunction

  static function real maxr(real a, real b);
    return (a > b) ? a : b;
  endfunction

  static function real absr(real a);
    return (a < 0.0) ? -a : a;
  endfunction

  // Radius of a sphere about the grid center that holds the shape
  function real reach(real grid_center[3]);
    real offset;
    real extent;
    offset =
        length3(center[0] - grid_center[0], center[1] - grid_center[1], center[2] - grid_center[2]);
    case (kind)
      SHAPE_BOX:   extent = length3(size[0], size[1], size[2]);
      SHAPE_TORUS: extent = size[0] + size[1];
      default:     extent = size[0];
    endcase
    return offset + extent;
  endfunction

  // Half extent along one grid axis
  function real extent(int axis);
    case (kind)
      SHAPE_BOX:   return size[axis];
      SHAPE_TORUS: return (axis < 2) ? size[0] + size[1] : size[1];
      default:     return size[0];
    endcase
  endfunction

  // Distance in grid units to the nearest grid face, negative when it pokes out
  function real clearance(int log2[3]);
    real nearest;
    nearest = 1.0e9;
    for (int a = 0; a < 3; a++) begin
      real low;
      real high;
      low  = center[a] - extent(a);
      high = real'(1 << log2[a]) - (center[a] + extent(a));
      if (low < nearest) nearest = low;
      if (high < nearest) nearest = high;
    end
    return nearest;
  endfunction

  function string image();
    case (kind)
      SHAPE_BOX:   return $sformatf("box %.2f x %.2f x %.2f", size[0], size[1], size[2]);
      SHAPE_TORUS: return $sformatf("torus %.2f, %.2f", size[0], size[1]);
      default:     return $sformatf("sphere %.2f", size[0]);
    endcase
  endfunction

  // Signed distance in grid units
  function real distance(real x, real y, real z);
    real px;
    real py;
    real pz;
    px = x - center[0];
    py = y - center[1];
    pz = z - center[2];
    case (kind)
      SHAPE_BOX: begin
        real qx;
        real qy;
        real qz;
        real outside;
        real interior;
        qx       = absr(px) - size[0];
        qy       = absr(py) - size[1];
        qz       = absr(pz) - size[2];
        outside  = length3(maxr(qx, 0.0), maxr(qy, 0.0), maxr(qz, 0.0));
        interior = maxr(qx, maxr(qy, qz));
        return outside + ((interior < 0.0) ? interior : 0.0);
      end
      SHAPE_TORUS: begin
        real ring;
        ring = $sqrt(px * px + py * py) - size[0];
        return $sqrt(ring * ring + pz * pz) - size[1];
      end
      default: return length3(px, py, pz) - size[0];
    endcase
  endfunction
endclass

// A shape baked into a grid of bricks with its indirection entries
class chf_asset;
  string           name;
  int              log2       [3];
  real             quant;
  chf_shape        shapes     [$];
  bit       [15:0] ind_offset;
  int              slots      [$];
  int              interior   [$];

  function int entries();
    return 1 << (log2[0] + log2[1] + log2[2]);
  endfunction

  function real distance(real x, real y, real z);
    real best;
    best = 1.0e9;
    foreach (shapes[i]) begin
      real d;
      d = shapes[i].distance(x, y, z);
      if (d < best) best = d;
    end
    return best;
  endfunction

  // Grid units from the geometry to the region outside the grid
  function real clearance();
    real nearest;
    nearest = 1.0e9;
    foreach (shapes[i])
    if (shapes[i].clearance(log2) < nearest) nearest = shapes[i].clearance(log2);
    return nearest;
  endfunction
endclass

// World placement of an asset as one instance record
class chf_placement;
  chf_asset        asset;
  real             center          [ 3];
  real             scale;
  real             angle;
  real             margin_world;
  real             clearance_world;
  string           illegal;
  real             half_world      [ 3];
  real             box_low         [ 3];
  real             box_high        [ 3];
  bit       [31:0] words           [16];
endclass

class chf_scene_builder;
  chf_mem_model        mem;
  chf_rng              rng;
  bit           [31:0] atlas_base;
  bit           [31:0] ind_base;
  bit           [31:0] heap;
  int                  next_slot;
  int                  next_entry;
  chf_asset            assets     [$];
  chf_placement        instances  [$];

  function new(chf_mem_model mem, chf_rng rng);
    this.mem   = mem;
    this.rng   = rng;
    atlas_base = 32'h0100_0000;
    ind_base   = 32'h0200_0000;
    heap       = 32'h0400_0000;
    clear();
  endfunction

  function void clear();
    next_slot  = 0;
    next_entry = 0;
    assets.delete();
    instances.delete();
  endfunction

  function bit [31:0] alloc(int unsigned bytes, int unsigned align = 4096);
    bit [31:0] address;
    address = (heap + 32'(align - 1)) & ~32'(align - 1);
    heap    = address + 32'(bytes);
    return address;
  endfunction

  static function longint round_real(real value);
    return longint'($floor(value + 0.5));
  endfunction

  static function bit [31:0] fix16(real value);
    return 32'(round_real(value * 65536.0));
  endfunction

  // ==========================================================================
  // Bricks
  // ==========================================================================

  function bit [31:0] slot_address(int slot);
    return {atlas_base[31:9], 9'd0} + 32'(512 * slot);
  endfunction

  function bit [31:0] entry_address(chf_asset asset, int ix, int iy, int iz);
    int index;
    index = int'(asset.ind_offset) + ix + (iy << asset.log2[0]) + (iz << (asset.log2[0] + asset.log2[1]));
    return (ind_base & ~32'h1) + 32'(2 * index);
  endfunction

  // Lattice index of a sample, 10 bits per axis
  static function int pack_sample(int x, int y, int z);
    return x | (y << 10) | (z << 20);
  endfunction

  // Samples lie on brick corners k / 7, so neighbours share their faces.
  // A negative offset would grow the geometry past the boxes already placed
  // around it, so it is refused.
  function void write_brick(chf_asset asset, int slot, int ix, int iy, int iz, real offset = 0.0,
                            bit record = 0);
    bit [31:0] base;
    if (offset < 0.0)
      $error("%s: brick offset %.3f would grow the geometry out of its boxes", asset.name, offset);
    base = slot_address(slot);
    for (int z = 0; z < 8; z++)
    for (int y = 0; y < 8; y++)
    for (int x = 0; x < 8; x++) begin
      real    d;
      longint q;
      d = asset.distance(ix + x / 7.0, iy + y / 7.0, iz + z / 7.0) + offset;
      q = round_real(d * asset.quant);
      if (q > 127) q = 127;
      if (q < -128) q = -128;
      mem.write8(base + 32'(chf_ref_model::brick_offset(x, y, z)), 8'(q));
      if (record && q < 0)
        asset.interior.push_back(pack_sample(7 * ix + x, 7 * iy + y, 7 * iz + z));
    end
  endfunction

  function int brick_minimum(chf_asset asset, int ix, int iy, int iz);
    int lowest;
    lowest = 127;
    for (int z = 0; z < 8; z++)
    for (int y = 0; y < 8; y++)
    for (int x = 0; x < 8; x++) begin
      longint q;
      q = round_real(asset.distance(ix + x / 7.0, iy + y / 7.0, iz + z / 7.0) * asset.quant);
      if (q < longint'(lowest)) lowest = int'(q);
    end
    return lowest;
  endfunction

  // Bricks whose smallest sample is at least absent_from get no entry
  function chf_asset bake(chf_shape shapes[$], int lx, int ly, int lz, real quant = 16.0,
                          int absent_from = 120);
    chf_asset asset;
    string    label;
    asset       = new();
    asset.log2  = '{lx, ly, lz};
    asset.quant = quant;
    foreach (shapes[i]) asset.shapes.push_back(shapes[i]);
    label = (shapes.size() == 1) ? shapes[0].image() : $sformatf("%0d shapes", shapes.size());
    asset.name = $sformatf("asset %0d (%s in %0d x %0d x %0d bricks)", assets.size(), label,
                           1 << lx, 1 << ly, 1 << lz);

    // Each asset starts on its own indirection line
    next_entry = (next_entry + 15) & ~15;
    asset.ind_offset = 16'(next_entry);
    next_entry += asset.entries();
    for (int iz = 0; iz < (1 << lz); iz++)
    for (int iy = 0; iy < (1 << ly); iy++)
    for (int ix = 0; ix < (1 << lx); ix++) begin
      bit [15:0] entry;
      if (brick_minimum(asset, ix, iy, iz) < absent_from) begin
        int slot;
        slot = next_slot++;
        write_brick(asset, slot, ix, iy, iz, 0.0, 1);
        asset.slots.push_back(slot);
        entry = 16'h8000 | 16'(slot);
      end else begin
        asset.slots.push_back(-1);
        entry = 16'(rng.range(0, 32767));
      end
      mem.write16(entry_address(asset, ix, iy, iz), entry);
    end
    assets.push_back(asset);
    return asset;
  endfunction

  function chf_asset bake_one(int kind, real a, real b, real c, int lx, int ly, int lz,
                              real quant = 16.0, int absent_from = 120);
    chf_shape shapes[$];
    chf_shape shape;
    shape = new(kind, (1 << lx) / 2.0, (1 << ly) / 2.0, (1 << lz) / 2.0, a, b, c);
    shapes.push_back(shape);
    return bake(shapes, lx, ly, lz, quant, absent_from);
  endfunction

  // ==========================================================================
  // Instances
  // ==========================================================================

  static function void record_map(bit [31:0] words[16], output real matrix[3][3],
                                  output real shift[3]);
    bit [15:0] raw[9];
    raw = '{
        words[8][15:0],
        words[8][31:16],
        words[9][15:0],
        words[9][31:16],
        words[10][15:0],
        words[10][31:16],
        words[11][15:0],
        words[11][31:16],
        words[12][15:0]
    };
    for (int r = 0; r < 3; r++) begin
      shift[r] = real'($signed(words[13+r])) / 65536.0;
      for (int c = 0; c < 3; c++) matrix[r][c] = real'($signed(raw[3*r+c])) / 1024.0;
    end
  endfunction

  static function bit invert(real matrix[3][3], output real inverse[3][3]);
    real determinant;
    for (int r = 0; r < 3; r++)
    for (int c = 0; c < 3; c++)
    inverse[c][r] = matrix[(r+1)%3][(c+1)%3] * matrix[(r+2)%3][(c+2)%3] -
        matrix[(r+1)%3][(c+2)%3] * matrix[(r+2)%3][(c+1)%3];
    determinant = 0.0;
    for (int c = 0; c < 3; c++) determinant += matrix[0][c] * inverse[c][0];
    if (determinant == 0.0) return 0;
    for (int r = 0; r < 3; r++) for (int c = 0; c < 3; c++) inverse[r][c] /= determinant;
    return 1;
  endfunction

  // Largest stretch of the record's world-to-grid map, an upper bound of its
  // norm from the Gershgorin bound on M'M, so that the clearance in world
  // units is never overstated by the coefficients' rounding
  static function real stretch(bit [31:0] words[16]);
    real matrix [3] [3];
    real shift  [3];
    real widest;
    record_map(words, matrix, shift);
    widest = 0.0;
    for (int a = 0; a < 3; a++) begin
      real row;
      row = 0.0;
      for (int b = 0; b < 3; b++) begin
        real product;
        product = 0.0;
        for (int k = 0; k < 3; k++) product += matrix[k][a] * matrix[k][b];
        row += chf_shape::absr(product);
      end
      if (row > widest) widest = row;
    end
    return $sqrt(widest);
  endfunction

  // World distance from the geometry to the outside of the record's grid
  static function real clearance_world(chf_asset asset, bit [31:0] words[16]);
    real spread;
    real nearest;
    spread  = stretch(words);
    nearest = asset.clearance();
    if (nearest <= 0.0) return 0.0;
    if (spread <= 0.0) return 1.0e9;
    return nearest / spread;
  endfunction

  // ==========================================================================
  // World box
  // ==========================================================================

  // World extent of the baked geometry under the record's own map. The
  // interpolated field can be negative only in a cell with a negative corner,
  // so each negative sample stands for the cells around it, clipped to the
  // grid. The half cell is widened by one raw step of G, because G is
  // floored. Returns 0 for an asset with no negative sample.
  static function bit geometry_extent(chf_asset asset, bit [31:0] words[16], output real low[3],
                                      output real high[3]);
    real matrix [3] [3];
    real inverse[3] [3];
    real shift  [3];
    record_map(words, matrix, shift);
    low  = '{1.0e9, 1.0e9, 1.0e9};
    high = '{-1.0e9, -1.0e9, -1.0e9};
    if (asset.interior.size() == 0 || !invert(matrix, inverse)) return 0;

    foreach (asset.interior[i]) begin
      real middle[3];
      real half  [3];
      for (int b = 0; b < 3; b++) begin
        real sample;
        real lower;
        real upper;
        sample = real'((asset.interior[i] >> (10 * b)) & 1023) / 7.0;
        lower  = chf_shape::maxr(sample - 1.0 / 7.0 - 1.0 / 65536.0, 0.0);
        upper  = sample + 1.0 / 7.0 + 1.0 / 65536.0;
        if (upper > real'(1 << asset.log2[b])) upper = real'(1 << asset.log2[b]);
        middle[b] = 0.5 * (lower + upper) - shift[b];
        half[b]   = 0.5 * (upper - lower);
      end
      for (int a = 0; a < 3; a++) begin
        real center;
        real spread;
        center = 0.0;
        spread = 0.0;
        for (int b = 0; b < 3; b++) begin
          center += inverse[a][b] * middle[b];
          spread += chf_shape::absr(inverse[a][b]) * half[b];
        end
        if (center - spread < low[a]) low[a] = center - spread;
        if (center + spread > high[a]) high[a] = center + spread;
      end
    end
    return 1;
  endfunction

  // Box words from the extent, rounded outward
  function void fit_box(chf_placement inst);
    real low [3];
    real high[3];
    if (!geometry_extent(inst.asset, inst.words, low, high)) begin
      low  = inst.center;
      high = inst.center;
    end
    for (int a = 0; a < 3; a++) begin
      inst.words[a]   = 32'(longint'($floor(low[a] * 65536.0)) - 1);
      inst.words[3+a] = 32'(longint'($ceil(high[a] * 65536.0)) + 1);
    end
  endfunction

  // ==========================================================================
  // Instance rules
  // ==========================================================================

  // Rules of 4.6 on the record's words. An instance marked illegal keeps its
  // broken rules and only reports them.
  function void check_instance(chf_placement inst);
    string problems      [$];
    real   margin;
    real   representable;
    real   clearance;
    real   low           [3];
    real   high          [3];
    margin        = real'(inst.words[6]) / 65536.0;
    representable = 127.0 * real'(inst.words[7][31:16]) / 4096.0;
    clearance     = clearance_world(inst.asset, inst.words);
    if (inst.words[6][31]) problems.push_back($sformatf("margin %.5f is not below 2^31", margin));
    if (margin > representable)
      problems.push_back(
          $sformatf("margin %.5f exceeds the representable distance %.5f", margin, representable));
    if (margin > clearance)
      problems.push_back(
          $sformatf(
          "margin %.5f exceeds the grid's clearance %.5f around the geometry", margin, clearance));
    if (geometry_extent(inst.asset, inst.words, low, high))
      for (int a = 0; a < 3; a++) begin
        real box_min;
        real box_max;
        box_min = real'($signed(inst.words[a])) / 65536.0;
        box_max = real'($signed(inst.words[3+a])) / 65536.0;
        if (box_min > low[a] || box_max < high[a])
          problems.push_back($sformatf(
                             "box [%.5f, %.5f] on axis %0d cuts the geometry [%.5f, %.5f]",
                             box_min,
                             box_max,
                             a,
                             low[a],
                             high[a]
                             ));
      end
    foreach (problems[i])
    if (inst.illegal == "") $error("%s: %s", inst.asset.name, problems[i]);
    else
      $display("NOTE %s, illegal on purpose (%s): %s", inst.asset.name, inst.illegal, problems[i]);
  endfunction

  // ==========================================================================
  // Instances
  // ==========================================================================

  // The margin is the requested fraction of the representable distance,
  // clamped to the grid's clearance unless the call names a reason for an
  // illegal instance
  function chf_placement place(chf_asset asset, real x, real y, real z, real scale = 0.5,
                               real angle = 0.0, real margin_fraction = 0.9, string illegal = "");
    chf_placement inst;
    longint       coefficient   [3] [3];
    longint       center_raw    [3];
    real          rotation      [3] [3];
    real          cosine;
    real          sine;
    real          representable;
    longint       dscale;
    inst         = new();
    inst.asset   = asset;
    inst.center  = '{x, y, z};
    inst.scale   = scale;
    inst.angle   = angle;
    inst.illegal = illegal;
    cosine       = $cos(angle);
    sine         = $sin(angle);
    rotation     = '{'{cosine, -sine, 0.0}, '{sine, cosine, 0.0}, '{0.0, 0.0, 1.0}};

    // World to grid, G = M P + TR with the grid center at the placement
    for (int a = 0; a < 3; a++) begin
      center_raw[a] = round_real(inst.center[a] * 65536.0);
      for (int b = 0; b < 3; b++) coefficient[a][b] = round_real(scale * rotation[a][b] * 1024.0);
    end
    for (int a = 0; a < 3; a++) begin
      longint grid_center;
      longint mapped;
      grid_center = longint'(1 << asset.log2[a]) * 32768;
      mapped = (coefficient[a][0] * center_raw[0] + coefficient[a][1] * center_raw[1] +
                coefficient[a][2] * center_raw[2]) >>> 10;
      inst.words[13+a] = 32'(grid_center - mapped);
    end
    inst.words[8] = {16'(coefficient[0][1]), 16'(coefficient[0][0])};
    inst.words[9] = {16'(coefficient[1][0]), 16'(coefficient[0][2])};
    inst.words[10] = {16'(coefficient[1][2]), 16'(coefficient[1][1])};
    inst.words[11] = {16'(coefficient[2][1]), 16'(coefficient[2][0])};
    inst.words[12] = {
      7'd0, 3'(asset.log2[2]), 3'(asset.log2[1]), 3'(asset.log2[0]), 16'(coefficient[2][2])
    };

    // World box around the baked geometry
    fit_box(inst);
    for (int a = 0; a < 3; a++) begin
      real side_low;
      real side_high;
      inst.box_low[a]    = real'($signed(inst.words[a])) / 65536.0;
      inst.box_high[a]   = real'($signed(inst.words[3+a])) / 65536.0;
      side_low           = inst.center[a] - inst.box_low[a];
      side_high          = inst.box_high[a] - inst.center[a];
      inst.half_world[a] = chf_shape::maxr(side_low, side_high);
    end

    // Margin within what a sample can represent and within the grid's clearance
    representable        = 127.0 / (asset.quant * scale);
    inst.clearance_world = clearance_world(asset, inst.words);
    inst.margin_world    = margin_fraction * representable;
    inst.words[6]        = fix16(inst.margin_world);
    if (illegal == "" && real'(inst.words[6]) / 65536.0 > inst.clearance_world) begin
      inst.words[6]     = 32'(longint'($floor(inst.clearance_world * 65536.0)));
      inst.margin_world = real'(inst.words[6]) / 65536.0;
    end
    dscale = round_real(4096.0 / (asset.quant * scale));
    if (dscale < 1) dscale = 1;
    if (dscale > 65535) dscale = 65535;
    inst.words[7] = {16'(dscale), asset.ind_offset};
    check_instance(inst);
    instances.push_back(inst);
    return inst;
  endfunction

  // Distance from a world point to an instance box
  function real box_distance(int index, real x, real y, real z);
    chf_placement inst;
    real          excess[3];
    real          point [3];
    inst  = instances[index];
    point = '{x, y, z};
    for (int a = 0; a < 3; a++) begin
      excess[a] = chf_shape::maxr(inst.box_low[a] - point[a], point[a] - inst.box_high[a]);
      if (excess[a] < 0.0) excess[a] = 0.0;
    end
    return chf_shape::length3(excess[0], excess[1], excess[2]);
  endfunction

  // ==========================================================================
  // Rays and lists
  // ==========================================================================

  function void write_ray_raw(bit [31:0] address, bit [31:0] origin[3], bit [15:0] direction[3],
                              bit [31:0] tmin, bit [31:0] tmax, bit [31:0] id);
    bit [255:0] beat;
    beat          = '0;
    beat[31:0]    = origin[0];
    beat[63:32]   = origin[1];
    beat[95:64]   = origin[2];
    beat[111:96]  = direction[0];
    beat[127:112] = direction[1];
    beat[143:128] = direction[2];
    beat[159:144] = 16'(rng.next32());
    beat[191:160] = tmin;
    beat[223:192] = tmax;
    beat[255:224] = id;
    mem.write_beat(address, beat);
  endfunction

  function void write_ray(bit [31:0] address, real origin[3], real direction[3], real tmin,
                          real tmax, bit [31:0] id = 0);
    bit  [31:0] origin_raw   [3];
    bit  [15:0] direction_raw[3];
    real        norm;
    norm = chf_shape::length3(direction[0], direction[1], direction[2]);
    if (norm == 0.0) norm = 1.0;
    for (int a = 0; a < 3; a++) begin
      longint d;
      origin_raw[a] = fix16(origin[a]);
      d = round_real(direction[a] / norm * 16384.0);
      if (d > 32767) d = 32767;
      if (d < -32768) d = -32768;
      direction_raw[a] = 16'(d);
    end
    write_ray_raw(address, origin_raw, direction_raw, fix16(tmin), fix16(tmax), id);
  endfunction

  // Bytes past the count are filled with noise, which the unit ignores
  function void write_list(bit [31:0] address, int count, int index[$]);
    bit [255:0] beat;
    beat = '0;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = 8'(rng.next32());
    beat[7:0] = 8'(count);
    for (int c = 0; c < 8; c++) if (c < index.size()) beat[8*(c+1)+:8] = 8'(index[c]);
    for (int c = index.size(); c < 8 && c < count; c++) beat[8*(c+1)+:8] = 8'd0;
    mem.write_beat(address, beat);
  endfunction

  // Instances whose box passes near the segment, nearest first
  function void near_instances(real origin[3], real direction[3], real length, real slack,
                               ref int found[$]);
    real best [$];
    real norm;
    found.delete();
    norm = chf_shape::length3(direction[0], direction[1], direction[2]);
    if (norm == 0.0) norm = 1.0;
    foreach (instances[n]) begin
      real closest;
      closest = 1.0e9;
      for (real s = 0.0; s <= length; s += 0.25) begin
        real d;
        d = box_distance(
            n,
            origin[0] + s * direction[0] / norm,
            origin[1] + s * direction[1] / norm,
            origin[2] + s * direction[2] / norm
        );
        if (d < closest) closest = d;
      end
      if (closest <= instances[n].margin_world + slack) begin
        int position;
        position = found.size();
        for (int i = 0; i < found.size(); i++) begin
          if (closest < best[i]) begin
            position = i;
            break;
          end
        end
        found.insert(position, n);
        best.insert(position, closest);
      end
    end
  endfunction
endclass
