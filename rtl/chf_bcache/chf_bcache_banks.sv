// ============================================================================
// chf_bcache_banks.sv : eight parity banks of two-copy sub-banks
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
    output logic                                    displaced_o,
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

  if (WAYS < 2 || (WAYS & (WAYS - 1)) != 0) begin : g_ways_check
    $error("chf_bcache_banks needs a power-of-two way count of at least 2");
  end

  // ==========================================================================
  // Sub-bank mapping
  // ==========================================================================

  // Row r of the line in set s and way w sits in sub-bank (w + r + s) mod
  // WAYS at address {s, r}. Rows of one brick then spread over the ways, and
  // bricks of neighbouring sets filled into one way do not line up.
  logic [LANES-1:0][BANKS-1:0][     WAY_W-1:0] sub_bank;
  logic [LANES-1:0][BANKS-1:0][SUB_ADDR_W-1:0] entry;
  logic [WAY_W-1:0]                            fill_sub_bank;
  logic [BANKS-1:0]                            fill_bank;

  for (genvar l = 0; l < LANES; l++) begin : g_map_lane
    for (genvar b = 0; b < BANKS; b++) begin : g_map_bank
      assign sub_bank[l][b] = way_i[l] + WAY_W'(row_i[l][b]) + WAY_W'(set_i[l]);
      assign entry[l][b] = {set_i[l], row_i[l][b]};
    end
  end

  assign fill_sub_bank = fill_way_i + WAY_W'(fill_beat_i[2:0]) + WAY_W'(fill_set_i);

  for (genvar b = 0; b < BANKS; b++) begin : g_fill_bank
    assign fill_bank[b] = fill_beat_i[3] == 1'(b / 4);
  end

  // ==========================================================================
  // Read ports and fill slot
  // ==========================================================================

  logic [LANES-1:0] on_fill_sub_bank;
  logic [LANES-1:0] displaced;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      on_fill_sub_bank[l] = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        on_fill_sub_bank[l] |= read_i[l] && fill_bank[b] && sub_bank[l][b] == fill_sub_bank;
      end
    end
  end

  // A waiting beat takes a cycle in which no lane reads a sub-bank that it
  // writes, or any cycle once it is forced, and then those lanes replay
  assign fill_write_o = fill_i && (fill_force_i || on_fill_sub_bank == '0);
  assign displaced = fill_write_o ? on_fill_sub_bank : '0;
  assign displaced_o = displaced != '0;

  // Each sub-bank holds two copies, so it serves two entries per cycle. The
  // first served lane of an entry takes copy 0, the first of another entry
  // copy 1, and a lane that needs a third entry in any bank replays.
  logic [LANES-1:0][LANES-1:0][BANKS-1:0] meet;
  logic [LANES-1:0][LANES-1:0][BANKS-1:0] same;
  logic [LANES-1:0][BANKS-1:0]            copy;

  for (genvar a = 0; a < LANES; a++) begin : g_meet_a
    for (genvar c = 0; c < LANES; c++) begin : g_meet_c
      for (genvar b = 0; b < BANKS; b++) begin : g_meet_bank
        assign meet[a][c][b] = sub_bank[a][b] == sub_bank[c][b];
        assign same[a][c][b] = meet[a][c][b] && entry[a][b] == entry[c][b];
      end
    end
  end

  always_comb begin
    logic shared;
    logic shared_copy;
    logic other;
    logic crowded;
    logic [LANES-1:0] other_lane;

    copy = '0;
    for (int unsigned c = 0; c < LANES; c++) begin
      served_o[c] = read_i[c] && !displaced[c];
      for (int unsigned b = 0; b < BANKS; b++) begin
        shared      = 1'b0;
        shared_copy = 1'b0;
        other       = 1'b0;
        crowded     = 1'b0;
        other_lane  = '0;
        for (int unsigned a = 0; a < c; a++) begin
          if (served_o[a] && same[a][c][b]) begin
            if (!shared) shared_copy = copy[a][b];
            shared = 1'b1;
          end else if (served_o[a] && meet[a][c][b]) begin
            for (int unsigned o = 0; o < a; o++) begin
              if (other_lane[o] && !same[o][a][b]) crowded = 1'b1;
            end
            other         = 1'b1;
            other_lane[a] = 1'b1;
          end
        end
        copy[c][b] = shared ? shared_copy : other;
        if (!shared && crowded) served_o[c] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Sub-banks
  // ==========================================================================

  localparam int unsigned COPIES = 2;

  logic [BANKS-1:0][WAYS-1:0][COPIES-1:0][WORD_W-1:0] word;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar p = 0; p < WAYS; p++) begin : g_sub_bank
      logic write;

      assign write = fill_write_o && fill_bank[b] && fill_sub_bank == WAY_W'(p);

      // Both copies take every beat
      for (genvar k = 0; k < COPIES; k++) begin : g_copy
        logic                  read;
        logic [SUB_ADDR_W-1:0] read_addr;
        logic [SUB_ADDR_W-1:0] address;

        // Lowest served lane on this copy sets the entry
        always_comb begin
          read      = 1'b0;
          read_addr = '0;
          for (int l = LANES - 1; l >= 0; l--) begin
            if (served_o[l] && sub_bank[l][b] == WAY_W'(p) && copy[l][b] == 1'(k)) begin
              read      = 1'b1;
              read_addr = entry[l][b];
            end
          end
        end

        assign address = write ? {fill_set_i, fill_beat_i[2:0]} : read_addr;

        chf_ram_sp #(
            .DEPTH(DEPTH),
            .WIDTH(WORD_W),
            .MAP  (RAM_MACROS)
        ) u_ram (
            .clk_i  (clk_i),
            .en_i   (read || write),
            .we_i   (write),
            .addr_i (address),
            .wdata_i(fill_data_i[WORD_W*(b%4)+:WORD_W]),
            .rdata_o(word[b][p][k])
        );
      end
    end
  end

  // ==========================================================================
  // Sample select
  // ==========================================================================

  typedef struct packed {
    logic [LANES-1:0][BANKS-1:0][WAY_W-1:0] sub_bank;
    logic [LANES-1:0][BANKS-1:0]            copy;
    logic [LANES-1:0][BANKS-1:0][ROW_W-1:0] position;
  } select_t;

  select_t select_early;
  select_t select_late;
  logic    select_valid;

  assign select_early.sub_bank = sub_bank;
  assign select_early.copy     = copy;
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
          sample_o[l][b] <= word[b][select_late.sub_bank[l][b]][select_late.copy[l][b]][8*select_late.position[l][b]+:8];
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
      fill_write_o |-> (served_o & on_fill_sub_bank) == '0)
  else $error("chf_bcache_banks fill write and lane read in one sub-bank");

  for (genvar a = 0; a < LANES; a++) begin : g_pair_a
    for (genvar c = a + 1; c < LANES; c++) begin : g_pair_c
      for (genvar b = 0; b < BANKS; b++) begin : g_pair_bank
        a_copy_one_entry :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            served_o[a] && served_o[c] && meet[a][c][b] && copy[a][b] == copy[c][b]
            |-> same[a][c][b])
        else $error("chf_bcache_banks copy read for two entries");
      end
    end
  end

  a_first_lane_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i[0] && !displaced[0] |-> served_o[0])
  else $error("chf_bcache_banks lane 0 lost its read");
`endif

endmodule
