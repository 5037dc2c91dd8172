// ============================================================================
// chf_bcache_pkg.sv : brick cache stage records
// ============================================================================

package chf_bcache_pkg;
  import chf_pkg::*;

  // ==========================================================================
  // Lane state between the cache stages
  // ==========================================================================

  typedef enum logic [2:0] {
    STATE_NONE    = 3'd0,
    STATE_OUTSIDE = 3'd1,
    STATE_LINE    = 3'd2,
    STATE_MARGIN  = 3'd3,
    STATE_BRICK   = 3'd4,
    STATE_SAMPLE  = 3'd5,
    STATE_PENDING = 3'd6,
    STATE_ERROR   = 3'd7
  } state_e;

  typedef struct packed {
    state_e state;
    logic   park;
    logic   miss;
  } status_t;

  // ==========================================================================
  // Pass carry
  // ==========================================================================

  typedef struct packed {
    logic       valid;
    cand_t      cand;
    logic       outside;
    fix_t       margin;
    dscale_t    dist_scale;
    logic [2:0] cell_x;
    logic [2:0] cell_y;
    logic [2:0] cell_z;
    logic [7:0] weight_x;
    logic [7:0] weight_y;
    logic [7:0] weight_z;
  } carry_lane_t;

  typedef struct packed {
    side_t                   side;
    fix_t                    floor;
    fix_t                    floor_second;
    carry_lane_t [LANES-1:0] lane;
  } carry_t;

endpackage
