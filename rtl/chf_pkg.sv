// ============================================================================
// chf_pkg.sv : configuration, formats and unit interface types
// ============================================================================

package chf_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned rays;
    int unsigned candidates;
    int unsigned sampler_lanes;
    int unsigned cache_sets;
    int unsigned cache_ways;
    int unsigned ind_sets;
    int unsigned ind_ways;
    int unsigned mshrs;
    int unsigned epoch_slots;
    int unsigned instances;
    int unsigned jobs;
    int unsigned completions;
    int unsigned reads;
    int unsigned pass_fifo_depth;
    int unsigned ray_buffer;
    bit          smooth_blend;
    bit          statistics;
  } chf_cfg_t;

  // Full build
  localparam chf_cfg_t CHF_CFG_FULL = '{
      rays: 256,
      candidates: 8,
      sampler_lanes: 4,
      cache_sets: 16,
      cache_ways: 8,
      ind_sets: 16,
      ind_ways: 4,
      mshrs: 16,
      epoch_slots: 4,
      instances: 16,
      jobs: 4,
      completions: 32,
      reads: 32,
      pass_fifo_depth: 32,
      ray_buffer: 64,
      smooth_blend: 1'b1,
      statistics: 1'b1
  };

  // Stripped build
  localparam chf_cfg_t CHF_CFG_STRIPPED = '{
      rays: 256,
      candidates: 8,
      sampler_lanes: 4,
      cache_sets: 16,
      cache_ways: 8,
      ind_sets: 16,
      ind_ways: 4,
      mshrs: 16,
      epoch_slots: 4,
      instances: 16,
      jobs: 4,
      completions: 32,
      reads: 32,
      pass_fifo_depth: 32,
      ray_buffer: 64,
      smooth_blend: 1'b0,
      statistics: 1'b0
  };

  // Layout build: 64 rays and a 16 KB cache of two ways
  localparam chf_cfg_t CHF_CFG_LAYOUT = '{
      rays: 64,
      candidates: 8,
      sampler_lanes: 4,
      cache_sets: 16,
      cache_ways: 2,
      ind_sets: 16,
      ind_ways: 4,
      mshrs: 16,
      epoch_slots: 4,
      instances: 16,
      jobs: 4,
      completions: 16,
      reads: 32,
      pass_fifo_depth: 32,
      ray_buffer: 32,
      smooth_blend: 1'b1,
      statistics: 1'b1
  };

  // Formal build: 8 rays, two epoch slots, two MSHRs
  localparam chf_cfg_t CHF_CFG_FORMAL = '{
      rays: 8,
      candidates: 8,
      sampler_lanes: 4,
      cache_sets: 16,
      cache_ways: 2,
      ind_sets: 16,
      ind_ways: 4,
      mshrs: 2,
      epoch_slots: 2,
      instances: 16,
      jobs: 4,
      completions: 8,
      reads: 32,
      pass_fifo_depth: 32,
      ray_buffer: 16,
      smooth_blend: 1'b0,
      statistics: 1'b0
  };

  // Build selection by the file list
`ifdef CHF_BUILD_STRIPPED
  localparam chf_cfg_t CHF_CFG = CHF_CFG_STRIPPED;
`elsif CHF_BUILD_LAYOUT
  localparam chf_cfg_t CHF_CFG = CHF_CFG_LAYOUT;
`elsif CHF_BUILD_FORMAL
  localparam chf_cfg_t CHF_CFG = CHF_CFG_FORMAL;
`else
  localparam chf_cfg_t CHF_CFG = CHF_CFG_FULL;
`endif

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic int unsigned ceil_log2(int unsigned n);
    int unsigned result;
    result = 0;
    while ((32'd1 << result) < n) result++;
    return result;
  endfunction

  // Pipelined min tree, one register per level
  function automatic int unsigned tree_latency(int unsigned n);
    return ceil_log2(n);
  endfunction

  // Min tree shape: level l holds ceil(n / 2^l) operands, and an odd level
  // passes its first operand straight up, as delayedFold does in the Clash
  // library (Clash.Explicit.Signal.Delayed)
  function automatic int unsigned tree_level_size(int unsigned n, int unsigned level);
    return (n + (1 << level) - 1) >> level;
  endfunction

  // First node of a level when the levels are stored one after another
  function automatic int unsigned tree_level_offset(int unsigned n, int unsigned level);
    int unsigned offset;
    offset = 0;
    for (int unsigned l = 0; l < level; l++) offset += tree_level_size(n, l);
    return offset;
  endfunction

  // General ray slots first, then one reserved slot per epoch slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned ray_slots(chf_cfg_t cfg);
    return cfg.rays + cfg.epoch_slots;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Every RAM wrapper: macro read register plus output register
  localparam int unsigned RAM_READ_LATENCY = 2;

  // ==========================================================================
  // RAM macro selection
  // ==========================================================================

  // Storage of a wrapper, stated at every instance and checked at elaboration.
  // A split array holds the rows above a power of two in flops.
  typedef enum logic [1:0] {
    RAM_FLOPS,
    RAM_MACROS,
    RAM_SPLIT
  } ram_map_e;

  function automatic string ram_map_name(ram_map_e map);
    case (map)
      RAM_FLOPS:  return "flops";
      RAM_MACROS: return "macros";
      default:    return "macros with flop rows";
    endcase
  endfunction

  // Footprint in units of 0.01 um squared
  typedef struct packed {
    int unsigned     depth;
    int unsigned     width;
    longint unsigned footprint;
  } macro_shape_t;

  localparam int unsigned MACRO_KINDS_MAX = 4;

  typedef macro_shape_t [MACRO_KINDS_MAX-1:0] macro_shapes_t;

  // LEF size in units of 0.01 um with the 2 um halo added on every side
  localparam int unsigned MACRO_HALO = 200;

  function automatic longint unsigned macro_footprint(int unsigned lef_width,
                                                      int unsigned lef_height);
    longint unsigned width;
    longint unsigned height;
    width  = 64'(lef_width) + 64'(2 * MACRO_HALO);
    height = 64'(lef_height) + 64'(2 * MACRO_HALO);
    return width * height;
  endfunction

  // Macro sizes are powers of two, so a shift rounds up the tile count
  function automatic int unsigned macro_tiles_for(int unsigned size, int unsigned macro_size);
    return (size + macro_size - 1) >> $clog2(macro_size);
  endfunction

  function automatic int unsigned macro_tile_count(
      int unsigned depth, int unsigned width, int unsigned macro_depth, int unsigned macro_width);
    return macro_tiles_for(depth, macro_depth) * macro_tiles_for(width, macro_width);
  endfunction

  function automatic longint unsigned macro_placed_area(int unsigned depth, int unsigned width,
                                                        macro_shape_t shape);
    return longint'(macro_tile_count(depth, width, shape.depth, shape.width)) * shape.footprint;
  endfunction

  // Smallest placed area, first kind on a tie
  function automatic int unsigned macro_best_kind(int unsigned depth, int unsigned width,
                                                  macro_shapes_t shapes, int unsigned kinds);
    int unsigned     best;
    longint unsigned best_area;
    longint unsigned area;
    best      = 0;
    best_area = macro_placed_area(depth, width, shapes[0]);
    for (int unsigned kind = 1; kind < kinds; kind++) begin
      area = macro_placed_area(depth, width, shapes[kind]);
      if (area < best_area) begin
        best      = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic longint unsigned macro_best_area(int unsigned depth, int unsigned width,
                                                      macro_shapes_t shapes, int unsigned kinds);
    return macro_placed_area(depth, width, shapes[macro_best_kind(depth, width, shapes, kinds)]);
  endfunction

  // Rows above a power of two that a wrapper keeps in flops beside the
  // macros, or 0. They are split off only when the macros of the power-of-two
  // part take less area and the extra rows hold at most spare_bits.
  function automatic int unsigned macro_spare_rows(int unsigned depth, int unsigned width,
                                                   macro_shapes_t shapes, int unsigned kinds,
                                                   int unsigned spare_bits);
    int unsigned     low;
    int unsigned     spare;
    longint unsigned low_area;
    longint unsigned whole_area;
    low        = depth > 2 ? 1 << (ceil_log2(depth) - 1) : depth;
    low_area   = macro_best_area(low, width, shapes, kinds);
    whole_area = macro_best_area(depth, width, shapes, kinds);
    spare      = 0;
    if (depth > low && depth < 2 * low && (depth - low) * width <= spare_bits &&
        low_area < whole_area)
      spare = depth - low;
    return spare;
  endfunction

  // ==========================================================================
  // Field widths
  // ==========================================================================

  // Struct fields are sized for the largest build; arrays use the config.
  // The slot index also covers the reserved slots above the general ones.
  localparam int unsigned MAX_RAYS = 256;
  localparam int unsigned MAX_EPOCHS = 4;
  localparam int unsigned MAX_SLOTS = MAX_RAYS + MAX_EPOCHS;
  localparam int unsigned SLOT_W = $clog2(MAX_SLOTS);
  localparam int unsigned CANDS = 8;
  localparam int unsigned CAND_W = 3;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned INSTANCES = 16;
  localparam int unsigned INST_W = 4;
  localparam int unsigned MAX_JOBS = 4;
  localparam int unsigned JOB_W = 2;
  localparam int unsigned MAX_COMPLETIONS = 32;
  localparam int unsigned COMPLETION_W = 5;
  localparam int unsigned INVALS = 16;
  localparam int unsigned ATLAS_SLOT_W = 15;
  localparam int unsigned IND_INDEX_W = 24;
  localparam int unsigned GRID_LOG2_W = 3;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned VIS_W = 8;

  localparam int unsigned ADDR_W = 32;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 5;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_ADDR_W = 32;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned BRICK_BEATS = 16;
  localparam int unsigned BRICK_BYTES = 512;

  // ==========================================================================
  // Number formats
  // ==========================================================================

  // s15.16 world position, distance, translation; u15.16 for t and margin
  typedef logic signed [31:0] fix_t;
  // u15.16 ray parameter
  typedef logic [31:0] tpar_t;
  // s1.14 unit direction
  typedef logic signed [15:0] dir_t;
  // s5.10 transform coefficient
  typedef logic signed [15:0] coef_t;
  // u4.12 distance scale, world units per sample unit
  typedef logic [15:0] dscale_t;
  // u8.8 penumbra k
  typedef logic [15:0] cone_k_t;
  // u0.16 epsilon
  typedef logic [15:0] eps_t;
  // u1.15 step scale
  typedef logic [15:0] step_scale_t;
  // u1.16 aperture, 1.0 = 17'h10000
  typedef logic [16:0] aperture_t;

  localparam fix_t FIX_MAX = 32'sh7fff_ffff;
  localparam aperture_t APERTURE_ONE = 17'h1_0000;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [INST_W-1:0] inst_t;
  typedef logic [CAND_W-1:0] cand_t;
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [COMPLETION_W-1:0] completion_t;
  typedef logic [MAX_COMPLETIONS-1:0] abort_mask_t;
  typedef logic [ATLAS_SLOT_W-1:0] atlas_slot_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ==========================================================================
  // Status codes
  // ==========================================================================

  // Ray result status
  typedef enum logic [STATUS_W-1:0] {
    RAY_LIT        = 8'd0,
    RAY_SHADOW     = 8'd1,
    RAY_STEP_LIMIT = 8'd2,
    RAY_EMPTY      = 8'd3,
    RAY_BAD_LIST   = 8'd4,
    RAY_MEM_ERROR  = 8'd5,
    RAY_ABORTED    = 8'd6
  } ray_status_e;

  // Job status word code, bits 7:0
  typedef enum logic [7:0] {
    JOB_OK            = 8'd0,
    JOB_ABORTED       = 8'd1,
    JOB_DESC_ERROR    = 8'd2,
    JOB_EPOCH_RETIRED = 8'd3,
    JOB_WRITE_ERROR   = 8'd4,
    JOB_EPOCH_STALLED = 8'd5
  } job_status_e;

  localparam int unsigned JOB_DONE_BIT = 31;

  // Error status register bits
  typedef enum int unsigned {
    ERR_DESC_READ     = 0,
    ERR_RAY_READ      = 1,
    ERR_LIST_READ     = 2,
    ERR_BRICK_READ    = 3,
    ERR_IND_READ      = 4,
    ERR_RESULT_WRITE  = 5,
    ERR_STATUS_WRITE  = 6,
    ERR_BAD_LIST      = 7,
    ERR_EPOCH_RETIRED = 8,
    ERR_REG_REFUSED   = 9,
    ERR_EPOCH_STALLED = 10
  } error_bit_e;

  localparam int unsigned ERR_BITS = 11;
  typedef logic [ERR_BITS-1:0] err_vec_t;

  // ==========================================================================
  // Memory structures
  // ==========================================================================

  // Ray record, one 32-byte beat
  typedef struct packed {
    logic [31:0] id;
    tpar_t       tmax;
    tpar_t       tmin;
    logic [15:0] reserved;
    dir_t        dir_z;
    dir_t        dir_y;
    dir_t        dir_x;
    fix_t        origin_z;
    fix_t        origin_y;
    fix_t        origin_x;
  } ray_record_t;

  // Candidate list, one 32-byte beat
  typedef struct packed {
    logic [183:0]          reserved;
    logic [CANDS-1:0][7:0] index;
    logic [7:0]            count;
  } cand_list_t;

  // Result, 8 bytes
  typedef struct packed {
    tpar_t               exit_t;
    logic [STEP_W-1:0]   steps;
    logic [STATUS_W-1:0] status;
    logic [VIS_W-1:0]    visibility;
  } result_t;

  // Job descriptor, 32 bytes on the job ring
  typedef struct packed {
    logic [31:0] status;
    logic [31:0] reserved_6;
    logic [31:0] reserved_5;
    logic [15:0] tag;
    logic [7:0]  reserved_4;
    seq_t        epoch_seq;
    logic [31:0] ray_count;
    addr_t       result_base;
    addr_t       list_base;
    addr_t       ray_base;
  } job_desc_t;

  localparam int unsigned JOB_STATUS_OFFSET = 28;

  // Instance record, 16 words in the staging window
  typedef struct packed {
    fix_t                   translate_z;
    fix_t                   translate_y;
    fix_t                   translate_x;
    logic [6:0]             reserved_12;
    logic [GRID_LOG2_W-1:0] grid_log2_z;
    logic [GRID_LOG2_W-1:0] grid_log2_y;
    logic [GRID_LOG2_W-1:0] grid_log2_x;
    coef_t                  m22;
    coef_t                  m21;
    coef_t                  m20;
    coef_t                  m12;
    coef_t                  m11;
    coef_t                  m10;
    coef_t                  m02;
    coef_t                  m01;
    coef_t                  m00;
    dscale_t                dist_scale;
    logic [15:0]            ind_offset;
    fix_t                   margin;
    fix_t                   box_max_z;
    fix_t                   box_max_y;
    fix_t                   box_max_x;
    fix_t                   box_min_z;
    fix_t                   box_min_y;
    fix_t                   box_min_x;
  } inst_record_t;

  // Box-lane view of an instance
  typedef struct packed {
    fix_t        box_min_x;
    fix_t        box_min_y;
    fix_t        box_min_z;
    fix_t        box_max_x;
    fix_t        box_max_y;
    fix_t        box_max_z;
    fix_t        margin;
    logic [15:0] ind_offset;
    dscale_t     dist_scale;
  } box_view_t;

  // Sampler-lane view of an instance
  typedef struct packed {
    coef_t                  m00;
    coef_t                  m01;
    coef_t                  m02;
    coef_t                  m10;
    coef_t                  m11;
    coef_t                  m12;
    coef_t                  m20;
    coef_t                  m21;
    coef_t                  m22;
    fix_t                   translate_x;
    fix_t                   translate_y;
    fix_t                   translate_z;
    logic [GRID_LOG2_W-1:0] grid_log2_x;
    logic [GRID_LOG2_W-1:0] grid_log2_y;
    logic [GRID_LOG2_W-1:0] grid_log2_z;
  } xform_view_t;

  function automatic box_view_t box_view(inst_record_t record);
    box_view_t view;
    view.box_min_x  = record.box_min_x;
    view.box_min_y  = record.box_min_y;
    view.box_min_z  = record.box_min_z;
    view.box_max_x  = record.box_max_x;
    view.box_max_y  = record.box_max_y;
    view.box_max_z  = record.box_max_z;
    view.margin     = record.margin;
    view.ind_offset = record.ind_offset;
    view.dist_scale = record.dist_scale;
    return view;
  endfunction

  function automatic xform_view_t xform_view(inst_record_t record);
    xform_view_t view;
    view.m00         = record.m00;
    view.m01         = record.m01;
    view.m02         = record.m02;
    view.m10         = record.m10;
    view.m11         = record.m11;
    view.m12         = record.m12;
    view.m20         = record.m20;
    view.m21         = record.m21;
    view.m22         = record.m22;
    view.translate_x = record.translate_x;
    view.translate_y = record.translate_y;
    view.translate_z = record.translate_z;
    view.grid_log2_x = record.grid_log2_x;
    view.grid_log2_y = record.grid_log2_y;
    view.grid_log2_z = record.grid_log2_z;
    return view;
  endfunction

  // ==========================================================================
  // Staging bank and epoch parameters
  // ==========================================================================

  typedef struct packed {
    logic        valid;
    atlas_slot_t slot;
  } inval_entry_t;

  typedef struct packed {
    cone_k_t     k;
    eps_t        epsilon;
    logic [15:0] step_limit;
    step_scale_t step_scale;
    fix_t        blend_radius;
    fix_t        blend_factor;
    addr_t       ind_base;
    logic [4:0]  inst_count;
    addr_t       ind_inval_base;
    logic [15:0] ind_inval_lines;
  } scalars_t;

  // The instance records stay in the bank of chf_regs and are read from
  // its record port
  typedef struct packed {
    scalars_t                  scalars;
    inval_entry_t [INVALS-1:0] inval;
  } staging_t;

  // Job epoch lookup
  typedef enum logic [1:0] {
    EPOCH_LIVE    = 2'd0,
    EPOCH_FUTURE  = 2'd1,
    EPOCH_RETIRED = 2'd2,
    EPOCH_STALLED = 2'd3
  } epoch_state_e;

  // ==========================================================================
  // Unit parameter views
  // ==========================================================================

  // The instance views box_view_t and xform_view_t are kept with the
  // instance record. These take one entry per epoch slot.

  // Ray queue view
  typedef struct packed {
    logic       live;
    logic [4:0] inst_count;
  } rayq_params_t;

  // Fold view, with the blend radius modulo 2^20
  typedef struct packed {
    logic [19:0] blend_radius;
    fix_t        blend_factor;
  } fold_params_t;

  // Cone view
  typedef struct packed {
    cone_k_t     k;
    eps_t        epsilon;
    logic [15:0] step_limit;
    step_scale_t step_scale;
  } cone_params_t;

  // Cache view, without the address bits that the cache ignores
  typedef struct packed {
    logic [ADDR_W-1:1]                  ind_base;
    logic [ADDR_W-1:$clog2(BEAT_BYTES)] ind_inval_base;
    logic [15:0]                        ind_inval_lines;
  } cache_params_t;

  // ==========================================================================
  // AXI4 and AXI4-Lite
  // ==========================================================================

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } axi_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [DATA_W-1:0]   data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_resp_t;

  typedef struct packed {
    logic [AXIL_ADDR_W-1:0] addr;
    logic [2:0]             prot;
  } axil_ax_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0]   data;
    logic [AXIL_DATA_W/8-1:0] strb;
  } axil_w_t;

  typedef struct packed {
    logic [AXIL_DATA_W-1:0] data;
    logic [1:0]             resp;
  } axil_r_t;

  typedef struct packed {
    axil_ax_t aw;
    logic     aw_valid;
    axil_w_t  w;
    logic     w_valid;
    logic     b_ready;
    axil_ax_t ar;
    logic     ar_valid;
    logic     r_ready;
  } axil_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic [1:0] b_resp;
    logic       b_valid;
    logic       ar_ready;
    axil_r_t    r;
    logic       r_valid;
  } axil_resp_t;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  // ==========================================================================
  // Memory ports between units and chf_mem
  // ==========================================================================

  typedef enum int unsigned {
    RD_DESC  = 0,
    RD_RAY   = 1,
    RD_LIST  = 2,
    RD_BRICK = 3,
    RD_IND   = 4
  } rd_source_e;

  localparam int unsigned RD_SOURCES = 5;

  typedef enum int unsigned {
    WR_RESULT = 0,
    WR_STATUS = 1
  } wr_source_e;

  localparam int unsigned WR_SOURCES = 2;

  // A read of 1 to 32 consecutive beats, 32-byte aligned
  typedef struct packed {
    addr_t      addr;
    logic [4:0] beats_minus_one;
    logic [7:0] tag;
  } mem_rd_req_t;

  // One returned beat, in address order within its request
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [7:0]        tag;
    logic [4:0]        beat;
    logic              last;
    logic              error;
  } mem_rd_beat_t;

  // One 8-byte aligned write of up to 8 bytes
  typedef struct packed {
    addr_t       addr;
    logic [63:0] data;
    logic [7:0]  strb;
  } mem_wr_req_t;

  // ==========================================================================
  // Step pipeline records
  // ==========================================================================

  typedef enum logic [1:0] {
    PASS_STEP   = 2'd0,
    PASS_REPLAY = 2'd1,
    PASS_TOKEN  = 2'd2,
    PASS_FINISH = 2'd3
  } pass_kind_e;

  // Fields common to every record after issue
  typedef struct packed {
    pass_kind_e          kind;
    slot_t               slot;
    epoch_t              epoch;
    logic                first_step;
    tpar_t               t;
    tpar_t               tmax;
    logic [CANDS-1:0]    group_mask;
    logic                group_first;
    logic                group_last;
    logic [STATUS_W-1:0] finish_status;
    logic [INST_W-1:0]   token_index;
  } side_t;

  // Scheduler to chf_box, one ray or token per cycle
  typedef struct packed {
    side_t             side;
    fix_t              origin_x;
    fix_t              origin_y;
    fix_t              origin_z;
    dir_t              dir_x;
    dir_t              dir_y;
    dir_t              dir_z;
    logic [3:0]        count;
    inst_t [CANDS-1:0] inst;
  } issue_t;

  // One sampler lane of a pass after the box stage
  typedef struct packed {
    logic        valid;
    cand_t       cand;
    inst_t       inst;
    fix_t        margin;
    logic [15:0] ind_offset;
    dscale_t     dist_scale;
  } box_lane_t;

  // chf_box to chf_xform. The second floor is the top field, so the pass
  // FIFO of a build without smooth blending drops it by truncation.
  typedef struct packed {
    fix_t                  floor_second;
    side_t                 side;
    fix_t                  pos_x;
    fix_t                  pos_y;
    fix_t                  pos_z;
    fix_t                  floor;
    box_lane_t [LANES-1:0] lane;
  } pass_t;

  // One sampler lane after the transform
  typedef struct packed {
    logic                   valid;
    cand_t                  cand;
    logic                   outside;
    fix_t                   margin;
    dscale_t                dist_scale;
    logic [IND_INDEX_W-1:0] ind_index;
    logic [2:0]             cell_x;
    logic [2:0]             cell_y;
    logic [2:0]             cell_z;
    logic [7:0]             weight_x;
    logic [7:0]             weight_y;
    logic [7:0]             weight_z;
  } grid_lane_t;

  // chf_xform to chf_bcache
  typedef struct packed {
    side_t                  side;
    fix_t                   floor;
    fix_t                   floor_second;
    grid_lane_t [LANES-1:0] lane;
  } grid_pass_t;

  // Lane outcome at the cache
  typedef enum logic [1:0] {
    LANE_SAMPLE  = 2'd0,
    LANE_VALUE   = 2'd1,
    LANE_PENDING = 2'd2,
    LANE_ERROR   = 2'd3
  } lane_outcome_e;

  // One sampler lane after the cache, samples indexed by parity bank
  typedef struct packed {
    logic                    valid;
    cand_t                   cand;
    lane_outcome_e           outcome;
    fix_t                    value;
    dscale_t                 dist_scale;
    logic [7:0][7:0] sample;
    logic [2:0]              parity;
    logic [7:0]              weight_x;
    logic [7:0]              weight_y;
    logic [7:0]              weight_z;
  } sample_lane_t;

  // chf_bcache to chf_trilin
  typedef struct packed {
    side_t                    side;
    fix_t                     floor;
    fix_t                     floor_second;
    logic                     park;
    sample_lane_t [LANES-1:0] lane;
  } sample_pass_t;

  // One lane after interpolation
  typedef struct packed {
    logic          valid;
    cand_t         cand;
    lane_outcome_e outcome;
    fix_t          value;
  } dist_lane_t;

  // chf_trilin to chf_fold
  typedef struct packed {
    side_t                  side;
    fix_t                   floor;
    fix_t                   floor_second;
    logic                   park;
    dist_lane_t [LANES-1:0] lane;
  } dist_pass_t;

  // chf_fold to chf_cone, once per pass group on its last pass
  typedef struct packed {
    side_t            side;
    logic             complete;
    logic [CANDS-1:0] pending;
    logic             park;
    logic             error;
    fix_t             distance;
  } fold_t;

  // Write-back action for the ray slot
  typedef enum logic [1:0] {
    WB_READY  = 2'd0,
    WB_REPLAY = 2'd1,
    WB_PARK   = 2'd2,
    WB_DONE   = 2'd3
  } wb_action_e;

  // chf_cone to chf_rayq
  typedef struct packed {
    slot_t            slot;
    wb_action_e       action;
    tpar_t            t;
    logic [CANDS-1:0] pending;
    logic             step_done;
  } writeback_t;

  // chf_cone to chf_result
  typedef struct packed {
    slot_t   slot;
    result_t result;
  } finish_t;

  // ==========================================================================
  // Ray, job and token control
  // ==========================================================================

  // chf_rayq to chf_result at admission
  typedef struct packed {
    slot_t       slot;
    completion_t completion;
    epoch_t      epoch;
    logic [31:0] index;
  } admit_t;

  // chf_rayq to chf_result when a descriptor has been read
  typedef struct packed {
    completion_t completion;
    addr_t       status_addr;
    addr_t       result_base;
  } job_start_t;

  // chf_rayq to chf_result when a job admits no further ray
  typedef struct packed {
    completion_t completion;
    logic [31:0] admitted;
    job_status_e code;
  } job_admitted_t;

  // chf_bcache when a copy token leaves the lookup stage
  typedef struct packed {
    epoch_t epoch;
    inst_t  index;
    logic   last;
  } token_done_t;

  // ==========================================================================
  // Statistics events
  // ==========================================================================

  typedef struct packed {
    logic issue_step;
    logic issue_replay;
    logic issue_token;
    logic issue_finish;
    logic admit;
    logic commit_wait;
  } rayq_stat_t;

  typedef struct packed {
    logic [1:0] passes;
    logic       two_pass;
  } box_stat_t;

  typedef struct packed {
    logic [2:0] lookups;
    logic [2:0] hits;
    logic [2:0] misses;
    logic [2:0] conflicts;
    logic       fill;
    logic       turn_start;
    logic       turn_end;
    slot_t      turn_slot;
  } bcache_stat_t;

  typedef struct packed {logic step;} cone_stat_t;

  localparam int unsigned STAT_COUNTERS = 14;

  typedef enum int unsigned {
    STAT_CYCLES      = 0,
    STAT_STEPS       = 1,
    STAT_PASSES      = 2,
    STAT_TWO_PASS    = 3,
    STAT_REPLAYS     = 4,
    STAT_TOKENS      = 5,
    STAT_LOOKUPS     = 6,
    STAT_HITS        = 7,
    STAT_MISSES      = 8,
    STAT_CONFLICTS   = 9,
    STAT_RAYS        = 10,
    STAT_FILLS       = 11,
    STAT_ADMITS      = 12,
    STAT_COMMIT_WAIT = 13
  } stat_index_e;

endpackage
