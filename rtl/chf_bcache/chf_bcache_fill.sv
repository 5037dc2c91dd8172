// ============================================================================
// chf_bcache_fill.sv : brick and indirection fill beats
// ============================================================================

module chf_bcache_fill
  import chf_pkg::*;
#(
    parameter  chf_cfg_t    CFG         = CHF_CFG,
    localparam int unsigned MSHRS       = CFG.mshrs,
    localparam int unsigned MSHR_W      = MSHRS > 1 ? $clog2(MSHRS) : 1,
    localparam int unsigned SET_W       = $clog2(CFG.cache_sets),
    localparam int unsigned WAY_W       = CFG.cache_ways > 1 ? $clog2(CFG.cache_ways) : 1,
    localparam int unsigned IND_WAY_W   = CFG.ind_ways > 1 ? $clog2(CFG.ind_ways) : 1,
    localparam int unsigned ENTRY_WAY_W = WAY_W > IND_WAY_W ? WAY_W : IND_WAY_W,
    localparam int unsigned LINE_W      = ADDR_W - $clog2(BEAT_BYTES)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic         [          1:0]                  rd_beat_valid_i,
    output logic         [          1:0]                  rd_beat_ready_o,
    input  mem_rd_beat_t [          1:0]                  rd_beat_i,
    input  logic         [    MSHRS-1:0]                  mshr_live_i,
    input  logic         [    MSHRS-1:0]                  mshr_poisoned_i,
    input  logic         [    MSHRS-1:0]                  mshr_settled_i,
    input  logic         [    MSHRS-1:0]                  mshr_error_i,
    input  logic         [    MSHRS-1:0]                  mshr_ind_i,
    input  logic         [    MSHRS-1:0][     LINE_W-1:0] mshr_key_i,
    input  logic         [    MSHRS-1:0][ENTRY_WAY_W-1:0] mshr_way_i,
    input  logic         [    MSHRS-1:0]                  poison_i,
    input  logic                                          served_ahead_i,
    input  logic                                          served_read_ahead_i,
    output logic                                          fill_offer_o,
    output logic                                          fill_force_o,
    output logic         [    WAY_W-1:0]                  fill_way_o,
    output logic         [    SET_W-1:0]                  fill_set_o,
    output logic         [          3:0]                  fill_beat_o,
    output logic         [   DATA_W-1:0]                  fill_data_o,
    input  logic                                          fill_write_i,
    output logic                                          brick_free_o,
    output logic         [   MSHR_W-1:0]                  brick_free_index_o,
    output logic                                          brick_error_o,
    output logic         [   MSHR_W-1:0]                  brick_error_index_o,
    output logic                                          brick_install_o,
    output atlas_slot_t                                   brick_install_key_o,
    output logic         [    WAY_W-1:0]                  brick_install_way_o,
    output logic                                          brick_install_error_o,
    output logic                                          ind_free_o,
    output logic         [   MSHR_W-1:0]                  ind_free_index_o,
    output logic                                          ind_install_o,
    output logic         [   LINE_W-1:0]                  ind_install_key_o,
    output logic         [IND_WAY_W-1:0]                  ind_install_way_o,
    output logic                                          ind_install_error_o,
    output logic                                          ind_write_o,
    output logic         [   DATA_W-1:0]                  ind_data_o,
    output logic         [    MSHRS-1:0]                  fill_o,
    output logic                                          busy_o
);

  localparam int unsigned REQ_BRICK = 0;
  localparam int unsigned REQ_IND = 1;

  // Fill buffer depth and the wait after which a beat takes its cycle
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FILL_WAIT = 1;
  localparam int unsigned FILL_COUNT_W = $clog2(FILL_DEPTH + 1);
  localparam int unsigned WAIT_W = $clog2(FILL_WAIT + 1);

  // ==========================================================================
  // Brick fills
  // ==========================================================================

  mem_rd_beat_t                    fifo_head;
  logic                            fifo_valid;
  logic                            fifo_pop;
  logic         [FILL_COUNT_W-1:0] fill_count;
  mem_rd_beat_t                    fill_head_q;
  logic                            fill_head_valid_q;
  logic         [      MSHR_W-1:0] fill_index;
  logic                            fill_pop;
  logic                            fill_dropped;
  logic         [      WAIT_W-1:0] fill_wait_q;

  chf_fifo #(
      .T    (mem_rd_beat_t),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_beat_valid_i[REQ_BRICK]),
      .in_ready_o (rd_beat_ready_o[REQ_BRICK]),
      .in_data_i  (rd_beat_i[REQ_BRICK]),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    (fill_count)
  );

  // Head register
  // The head beat is taken out of the FIFO into a register, so that the read
  // pointer's mux stays off the fill index and the per-slot wake-up compares
  // behind it. A beat is offered one cycle later than straight from the FIFO.
  assign fifo_pop = fifo_valid && (!fill_head_valid_q || fill_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_head_valid_q <= 1'b0;
    end else if (!fill_head_valid_q || fill_pop) begin
      fill_head_valid_q <= fifo_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) fill_head_q <= fifo_head;
  end

  // Beats of a poisoned MSHR are dropped at once. Poison from a token at the
  // brick lookup stage in this cycle counts too.
  assign fill_index = fill_head_q.tag[MSHR_W-1:0];
  assign fill_dropped = fill_head_valid_q && (mshr_poisoned_i[fill_index] || poison_i[fill_index]);
  assign fill_offer_o = fill_head_valid_q && !fill_dropped && mshr_settled_i[fill_index];
  assign fill_force_o = fill_wait_q == WAIT_W'(FILL_WAIT);
  assign fill_pop = fill_dropped || fill_write_i;
  assign fill_way_o = mshr_way_i[fill_index][WAY_W-1:0];
  assign fill_set_o = mshr_key_i[fill_index][SET_W-1:0];
  assign fill_beat_o = fill_head_q.beat[3:0];
  assign fill_data_o = fill_head_q.data;

  assign brick_error_o = fill_write_i && fill_head_q.error;
  assign brick_error_index_o = fill_index;
  assign brick_free_o = fill_pop && fill_head_q.last;
  assign brick_free_index_o = fill_index;
  assign brick_install_o = fill_write_i && fill_head_q.last;
  assign brick_install_key_o = mshr_key_i[fill_index][ATLAS_SLOT_W-1:0];
  assign brick_install_way_o = mshr_way_i[fill_index][WAY_W-1:0];
  assign brick_install_error_o = mshr_error_i[fill_index] || fill_head_q.error;

  // Only a cycle in which the beat was offered and blocked counts as a wait,
  // and the cycle before the served lane's bank read never does. A forced
  // beat is then never in that lane's cycle, and it still writes within
  // three cycles of its first offer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q <= '0;
    end else if (fill_pop || !fill_head_valid_q) begin
      fill_wait_q <= '0;
    end else if (fill_offer_o && !fill_force_o && !served_ahead_i) begin
      fill_wait_q <= fill_wait_q + 1'b1;
    end
  end

  // ==========================================================================
  // Indirection fills
  // ==========================================================================

  // An indirection beat is written into every lane copy in the cycle after it
  // arrives, and lanes reading a copy in that cycle replay. The served lane's
  // line read is flagged a cycle ahead, and in its cycle the beat register is
  // held and a beat behind it waits in the skid. The free, the install and
  // the wake-up move with the write.
  mem_rd_beat_t ind_beat_q;
  logic         ind_beat_valid_q;
  mem_rd_beat_t ind_skid_q;
  logic         ind_skid_valid_q;
  logic         ind_held_q;
  logic         ind_hold;
  logic         ind_take;
  logic         ind_accept;
  logic         ind_dropped;

  assign ind_hold = ind_beat_valid_q && ind_held_q;
  assign ind_take = ind_beat_valid_q && !ind_held_q;

  // Beats behind a hold keep the stream one cycle late until a gap. The port
  // drops only when a hold meets that stream, so no beat is lost.
  assign rd_beat_ready_o[REQ_IND] = !(ind_skid_valid_q && ind_held_q);
  assign ind_accept = rd_beat_valid_i[REQ_IND] && rd_beat_ready_o[REQ_IND];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_held_q       <= 1'b0;
      ind_beat_valid_q <= 1'b0;
      ind_skid_valid_q <= 1'b0;
    end else begin
      ind_held_q <= served_read_ahead_i;
      if (ind_hold) begin
        ind_skid_valid_q <= ind_skid_valid_q || ind_accept;
      end else if (ind_skid_valid_q) begin
        ind_skid_valid_q <= ind_accept;
      end else begin
        ind_beat_valid_q <= ind_accept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ind_hold) begin
      if (!ind_skid_valid_q) ind_skid_q <= rd_beat_i[REQ_IND];
    end else if (ind_skid_valid_q) begin
      ind_beat_q <= ind_skid_q;
      ind_skid_q <= rd_beat_i[REQ_IND];
    end else begin
      ind_beat_q <= rd_beat_i[REQ_IND];
    end
  end

  assign ind_free_index_o    = ind_beat_q.tag[MSHR_W-1:0];
  assign ind_dropped         = mshr_poisoned_i[ind_free_index_o] || poison_i[ind_free_index_o];
  assign ind_free_o          = ind_take;
  assign ind_install_o       = ind_take && !ind_dropped;
  assign ind_write_o         = ind_install_o && !ind_beat_q.error;
  assign ind_install_key_o   = mshr_key_i[ind_free_index_o];
  assign ind_install_way_o   = mshr_way_i[ind_free_index_o][IND_WAY_W-1:0];
  assign ind_install_error_o = ind_beat_q.error;
  assign ind_data_o          = ind_beat_q.data;

  // ==========================================================================
  // Completed fills
  // ==========================================================================

  always_comb begin
    fill_o = '0;
    if (brick_install_o) fill_o[brick_free_index_o] = 1'b1;
    if (ind_install_o) fill_o[ind_free_index_o] = 1'b1;
  end

  assign busy_o = fill_head_valid_q || fifo_valid || ind_beat_valid_q || ind_skid_valid_q;

  // ==========================================================================
  // Unused
  // ==========================================================================

  logic unused_fill;
  assign unused_fill = ^{fill_head_q.tag, fill_head_q.beat, ind_beat_q.tag, ind_beat_q.beat,
                         ind_beat_q.last, fill_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_poisoned_no_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(brick_install_o && (mshr_poisoned_i[brick_free_index_o] || poison_i[brick_free_index_o])) &&
      !(ind_install_o && (mshr_poisoned_i[ind_free_index_o] || poison_i[ind_free_index_o])))
  else $error("chf_bcache_fill poisoned MSHR installed a line");

  a_fill_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fill_write_i || mshr_settled_i[fill_index]) &&
      (!ind_write_o || mshr_settled_i[ind_free_index_o]))
  else $error("chf_bcache_fill fill write before the reads of the old line passed");

  a_fill_for_live_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fill_head_valid_q || (mshr_live_i[fill_index] && !mshr_ind_i[fill_index])) &&
      (!ind_beat_valid_q || (mshr_live_i[ind_free_index_o] && mshr_ind_i[ind_free_index_o])) &&
      (!ind_skid_valid_q || (mshr_live_i[ind_skid_q.tag[MSHR_W-1:0]] &&
          mshr_ind_i[ind_skid_q.tag[MSHR_W-1:0]])))
  else $error("chf_bcache_fill beat for an MSHR that is not waiting for it");

  a_fill_fifo_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_count <= FILL_COUNT_W'(FILL_DEPTH))
  else $error("chf_bcache_fill FIFO above depth");

  a_fill_ready_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_count < FILL_COUNT_W'(FILL_DEPTH) |-> rd_beat_ready_o[REQ_BRICK])
  else $error("chf_bcache_fill port held with room in the FIFO");

  a_head_refilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_valid |-> fill_head_valid_q || fifo_pop)
  else $error("chf_bcache_fill head register empty behind a queued beat");

  a_fill_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_force_o && fill_offer_o |-> fill_write_i)
  else $error("chf_bcache_fill forced beat did not write");

  // Indirection beats accepted and not yet taken
  logic [2:0] ind_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ind_count_q <= '0;
    end else begin
      ind_count_q <= ind_count_q + 3'(ind_accept) - 3'(ind_take);
    end
  end

  a_ind_beats_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ind_count_q == 3'(ind_beat_valid_q) + 3'(ind_skid_valid_q))
  else $error("chf_bcache_fill indirection beat lost or taken twice");

  a_ind_skid_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ind_skid_valid_q |-> ind_beat_valid_q)
  else $error("chf_bcache_fill indirection skid full ahead of an empty beat register");

  a_ind_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ind_held_q |-> !served_read_ahead_i)
  else $error("chf_bcache_fill served lane's line read flagged in two cycles running");

  a_ind_held_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ind_hold |=> ind_take)
  else $error("chf_bcache_fill held indirection beat not taken in the next cycle");

  a_ind_held_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ind_held_q |-> !ind_write_o && !ind_free_o && !ind_install_o)
  else $error("chf_bcache_fill indirection write in the served lane's line read");

  c_ind_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ind_hold);

  c_ind_skid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ind_hold && ind_accept);

  c_ind_ready_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rd_beat_valid_i[REQ_IND] && !rd_beat_ready_o[REQ_IND]);
`endif

endmodule
