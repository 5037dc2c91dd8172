// ============================================================================
// chf_probe.sv : step pipeline probe on the inter-unit wires
// ============================================================================

module chf_probe
  import chf_pkg::*;
  import chf_tb_pkg::*;
#(
    parameter chf_cfg_t CFG = CHF_CFG
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          pass_valid_i,
    input pass_t                         pass_i,
    input logic                          sample_valid_i,
    input sample_pass_t                  sample_i,
    input logic                          writeback_valid_i,
    input writeback_t                    writeback_i,
    input logic                          admit_valid_i,
    input admit_t                        admit_i,
    input logic                          slot_free_valid_i,
    input logic                          token_request_i,
    input epoch_t                        token_epoch_i,
    input bcache_stat_t                  bcache_stat_i,
    input logic         [RD_SOURCES-1:0] rd_req_valid_i,
    input logic         [RD_SOURCES-1:0] rd_req_ready_i,
    input logic         [RD_SOURCES-1:0] rd_beat_valid_i,
    input logic         [RD_SOURCES-1:0] rd_beat_ready_i,
    input mem_rd_beat_t [RD_SOURCES-1:0] rd_beat_i
);

  chf_probe_event event_now;

  // Sampled at the rising edge, before the units update
  always @(posedge clk_i) begin
    event_now.reset        = !rst_ni;
    event_now.pass_valid   = pass_valid_i;
    event_now.pass_kind    = pass_i.side.kind;
    event_now.pass_slot    = pass_i.side.slot;
    event_now.pass_first   = pass_i.side.group_first;
    event_now.pass_mask    = pass_i.side.group_mask;
    event_now.sample_valid = sample_valid_i;
    event_now.sample_park  = sample_i.park;
    event_now.sample_kind  = sample_i.side.kind;
    event_now.pending      = 0;
    for (int lane = 0; lane < LANES; lane++)
    if (sample_i.lane[lane].valid && sample_i.lane[lane].outcome == LANE_PENDING)
      event_now.pending++;
    event_now.writeback_valid = writeback_valid_i;
    event_now.writeback_slot  = writeback_i.slot;
    event_now.writeback_step  = writeback_i.step_done;
    event_now.writeback_done  = writeback_i.action == WB_DONE;
    event_now.admit_valid     = admit_valid_i;
    event_now.admit_epoch     = admit_i.epoch;
    event_now.free_valid      = slot_free_valid_i;
    event_now.token_request   = token_request_i;
    event_now.token_epoch     = token_epoch_i;
    event_now.lookups         = bcache_stat_i.lookups;
    event_now.hits            = bcache_stat_i.hits;
    event_now.misses          = bcache_stat_i.misses;
    event_now.conflicts       = bcache_stat_i.conflicts;
    event_now.brick_request   = rd_req_valid_i[RD_BRICK] && rd_req_ready_i[RD_BRICK];
    event_now.brick_beat      = rd_beat_valid_i[RD_BRICK] && rd_beat_ready_i[RD_BRICK];
    event_now.brick_last      = event_now.brick_beat && rd_beat_i[RD_BRICK].last;
    chf_probe_log::clock(event_now, int'(CFG.mshrs));
    chf_turn_log::clock(!rst_ni, bcache_stat_i.turn_start, bcache_stat_i.turn_end,
                        int'(bcache_stat_i.turn_slot), admit_valid_i, int'(admit_i.slot),
                        writeback_valid_i, int'(writeback_i.slot), writeback_i.step_done,
                        writeback_i.action == WB_READY, writeback_i.action == WB_DONE);
  end

endmodule

bind chf_top chf_probe #(
    .CFG(CFG)
) u_probe (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .pass_valid_i     (pass_valid),
    .pass_i           (pass),
    .sample_valid_i   (sample_valid),
    .sample_i         (sample),
    .writeback_valid_i(writeback_valid),
    .writeback_i      (writeback),
    .admit_valid_i    (admit_valid),
    .admit_i          (admit),
    .slot_free_valid_i(slot_free_valid),
    .token_request_i  (token_request),
    .token_epoch_i    (token_epoch),
    .bcache_stat_i    (bcache_stat),
    .rd_req_valid_i   (rd_req_valid),
    .rd_req_ready_i   (rd_req_ready),
    .rd_beat_valid_i  (rd_beat_valid),
    .rd_beat_ready_i  (rd_beat_ready),
    .rd_beat_i        (rd_beat)
);
