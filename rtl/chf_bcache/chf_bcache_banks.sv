// ============================================================================
// chf_bcache_banks.sv : eight parity banks of per-way sub-banks
// ============================================================================

module chf_bcache_banks
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG        = CHF_CFG,
    parameter  int unsigned LATENCY    = RAM_READ_LATENCY + 1,
    localparam int unsigned BANKS      = 8,
    localparam int unsigned ROWS       = 8,
    localparam int unsigned WAYS       = CFG.cache_ways,
    localparam int unsigned SET_W      = $clog2(CFG.cache_sets),
    localparam int unsigned WAY_W      = WAYS > 1 ? $clog2(WAYS) : 1,
    localparam int unsigned ROW_W      = $clog2(ROWS),
    localparam int unsigned WORD_W     = 64,
    localparam int unsigned DEPTH      = CFG.cache_sets * ROWS,
    localparam int unsigned SUB_ADDR_W = $clog2(DEPTH)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [ LANES-1:0]                       read_i,
    input  logic [ LANES-1:0][WAY_W-1:0]            way_i,
    input  logic [ LANES-1:0][SET_W-1:0]            set_i,
    input  logic [ LANES-1:0][BANKS-1:0][ROW_W-1:0] row_i,
    input  logic [ LANES-1:0][BANKS-1:0][ROW_W-1:0] position_i,
    output logic [ LANES-1:0]                       served_o,
    input  logic                                    fill_i,
    input  logic                                    fill_force_i,
    input  logic [ WAY_W-1:0]                       fill_way_i,
    input  logic [ SET_W-1:0]                       fill_set_i,
    input  logic [       3:0]                       fill_beat_i,
    input  logic [DATA_W-1:0]                       fill_data_i,
    output logic                                    fill_write_o,
    output logic [ LANES-1:0][BANKS-1:0][      7:0] sample_o
);

  localparam int unsigned SELECT_LATENCY = 1;

  if (LATENCY != RAM_READ_LATENCY + SELECT_LATENCY) begin : g_latency_check
    $error("chf_bcache_banks latency is %0d, not %0d", RAM_READ_LATENCY + SELECT_LATENCY, LATENCY);
  end

  // ==========================================================================
  // Read ports and fill slot
  // ==========================================================================

  logic [LANES-1:0] on_fill_way;
  logic [LANES-1:0] displaced;

  for (genvar l = 0; l < LANES; l++) begin : g_fill_way
    assign on_fill_way[l] = read_i[l] && way_i[l] == fill_way_i;
  end

  // A waiting beat takes a cycle in which no lane reads its way, or any cycle
  // once it is forced, and then the lanes on that way replay
  assign fill_write_o = fill_i && (fill_force_i || on_fill_way == '0);
  assign displaced    = fill_write_o ? on_fill_way : '0;

  // Lanes on one way need the same address in every bank, else the higher
  // lane replays. Samples of one brick share its set, so only rows decide.
  logic [LANES-1:0][LANES-1:0] clash;

  for (genvar a = 0; a < LANES; a++) begin : g_clash_a
    for (genvar b = 0; b < LANES; b++) begin : g_clash_b
      if (a < b) begin : g_pair
        assign clash[a][b] = way_i[a] == way_i[b] && (set_i[a] != set_i[b] || row_i[a] != row_i[b]);
      end else begin : g_none
        assign clash[a][b] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < LANES; b++) begin
      served_o[b] = read_i[b] && !displaced[b];
      for (int unsigned a = 0; a < b; a++) begin
        if (served_o[a] && clash[a][b]) served_o[b] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sub-banks
  // ==========================================================================

  logic [BANKS-1:0][WAYS-1:0][WORD_W-1:0] word;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < WAYS; w++) begin : g_way
      logic                  read;
      logic                  write;
      logic [SUB_ADDR_W-1:0] read_addr;
      logic [SUB_ADDR_W-1:0] address;

      // Lowest served lane on this way sets the row
      always_comb begin
        read      = 1'b0;
        read_addr = '0;
        for (int l = LANES - 1; l >= 0; l--) begin
          if (served_o[l] && way_i[l] == WAY_W'(w)) begin
            read      = 1'b1;
            read_addr = {set_i[l], row_i[l][b]};
          end
        end
      end

      assign write   = fill_write_o && fill_way_i == WAY_W'(w) && fill_beat_i[3] == 1'(b / 4);
      assign address = write ? {fill_set_i, fill_beat_i[2:0]} : read_addr;

      chf_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (read || write),
          .we_i   (write),
          .addr_i (address),
          .wdata_i(fill_data_i[WORD_W*(b%4)+:WORD_W]),
          .rdata_o(word[b][w])
      );
    end
  end

  // ==========================================================================
  // Sample select
  // ==========================================================================

  typedef struct packed {
    logic [LANES-1:0][WAY_W-1:0]            way;
    logic [LANES-1:0][BANKS-1:0][ROW_W-1:0] position;
  } select_t;

  select_t select_early;
  select_t select_late;
  logic    select_valid;

  assign select_early.way      = way_i;
  assign select_early.position = position_i;

  chf_delay #(
      .T      (select_t),
      .LATENCY(RAM_READ_LATENCY)
  ) u_select_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(served_o != '0),
      .data_i (select_early),
      .valid_o(select_valid),
      .data_o (select_late)
  );

  always_ff @(posedge clk_i) begin
    if (select_valid) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          sample_o[l][b] <= word[b][select_late.way[l]][8*select_late.position[l][b]+:8];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_served_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (served_o & ~read_i) == '0)
  else $error("chf_bcache_banks served a lane that did not read");

  a_fill_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write_o |-> (served_o & on_fill_way) == '0)
  else $error("chf_bcache_banks fill write and lane read on one way");

  a_first_lane_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i[0] && !displaced[0] |-> served_o[0])
  else $error("chf_bcache_banks lane 0 lost its read");
`endif

endmodule
