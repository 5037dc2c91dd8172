// ============================================================================
// chf_rayq_admit.sv : ray admission, list checks and the free list
// ============================================================================

module chf_rayq_admit
  import chf_pkg::*;
#(
    parameter chf_cfg_t    CFG    = CHF_CFG,
    parameter int unsigned RAY_W  = 224,
    parameter int unsigned LIST_W = 72
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              head_valid_i,
    input  job_t                              head_job_i,
    input  logic                              head_ray_error_i,
    input  logic                              head_list_error_i,
    output logic                              pop_o,
    output logic                              read_o,
    input  logic         [         RAY_W-1:0] ray_data_i,
    input  logic         [        LIST_W-1:0] list_data_i,
    input  job_t                              admit_job_i,
    input  logic                              admit_open_i,
    input  logic                              admit_discard_i,
    input  epoch_t                            admit_epoch_i,
    input  logic         [              31:0] admit_index_i,
    input  logic                              admit_first_i,
    input  logic                              admit_first_general_i,
    input  logic                              first_valid_i,
    input  job_t                              first_job_i,
    input  epoch_t                            first_epoch_i,
    input  logic         [      CFG.jobs-1:0] lead_ready_i,
    input  logic         [      CFG.jobs-1:0] lead_ray_error_i,
    input  logic         [      CFG.jobs-1:0] lead_list_error_i,
    output logic                              lead_read_o,
    output job_t                              lead_read_job_o,
    input  logic         [         RAY_W-1:0] lead_ray_data_i,
    input  logic         [        LIST_W-1:0] lead_list_data_i,
    output logic                              admit_take_o,
    output logic                              first_take_o,
    output job_t                              first_take_job_o,
    output logic                              admit_busy_o,
    input  completion_t  [      CFG.jobs-1:0] completion_i,
    input  rayq_params_t [    MAX_EPOCHS-1:0] params_i,
    input  logic                              slot_free_valid_i,
    input  slot_t                             slot_free_i,
    input  logic         [ray_slots(CFG)-1:0] slot_is_free_i,
    output logic                              admit_valid_o,
    output admit_t                            admit_o,
    output issue_t                            record_o,
    output logic                              bad_list_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned GENERAL = CFG.rays;
  localparam int unsigned RESERVED = CFG.epoch_slots;
  localparam int unsigned SLOTS = ray_slots(CFG);
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned GENERAL_BITS = $clog2(GENERAL);
  localparam int unsigned JOB_BITS = $clog2(CFG.jobs);

  // Stage latencies
  localparam int unsigned ADMIT_READ_LATENCY = RAM_READ_LATENCY;
  localparam int unsigned ADMIT_SIDE_LATENCY = RAM_READ_LATENCY;
  localparam int unsigned ADMIT_CHECK_LATENCY = 1;
  localparam int unsigned ADMIT_LATENCY = ADMIT_READ_LATENCY + ADMIT_CHECK_LATENCY;

  typedef struct packed {
    slot_t       slot;
    job_t        job;
    epoch_t      epoch;
    logic [31:0] index;
    logic        lead;
    logic        ray_error;
    logic        list_error;
  } admit_side_t;

  if (GENERAL < 2 || GENERAL > MAX_RAYS || (1 << GENERAL_BITS) != GENERAL) begin : g_rays_check
    $error("chf_rayq_admit: rays must be a power of two from 2 to %0d", MAX_RAYS);
  end

  if (RESERVED < 1 || RESERVED > MAX_EPOCHS) begin : g_reserved_check
    $error("chf_rayq_admit: one reserved slot per epoch slot, 1 to %0d", MAX_EPOCHS);
  end

  if (ADMIT_SIDE_LATENCY != ADMIT_READ_LATENCY) begin : g_latency_check
    $error("chf_rayq_admit: side band and buffer read are not aligned");
  end

  if (RAY_W != 7 * 32 || LIST_W != 9 * 8) begin : g_width_check
    $error("chf_rayq_admit: buffer holds ray words 0-6 and list bytes 0-8");
  end

  // ==========================================================================
  // Free general slots
  // ==========================================================================

  // A general slot is held from its hand-out to its slot_free. The free ones
  // are picked round-robin in two stages. The RESERVED slots above the
  // general ones each belong to one epoch slot and are never picked.
  typedef logic [GENERAL_BITS-1:0] index_t;

  logic   [GENERAL-1:0] held_q;
  logic   [GENERAL-1:0] open_slots;
  logic   [GENERAL-1:0] hand_hot;
  logic   [GENERAL-1:0] release_hot;
  index_t               pick_slot;
  slot_t                next_slot;
  slot_t                reserved_slot;
  logic                 slot_ready;
  logic                 free_reserved;
  logic                 free_general;
  logic                 general_take;

  assign next_slot     = slot_t'(pick_slot);
  assign reserved_slot = slot_t'(GENERAL) + slot_t'(first_epoch_i);
  assign free_reserved = slot_free_i[SLOT_BITS-1:0] >= SLOT_BITS'(GENERAL);
  assign free_general  = slot_free_valid_i && !free_reserved;
  assign open_slots    = ~held_q;
  assign hand_hot      = general_take ? GENERAL'(1) << pick_slot : '0;
  assign release_hot   = free_general ? GENERAL'(1) << slot_free_i[GENERAL_BITS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q | hand_hot) & ~release_hot;
    end
  end

  chf_rayq_pick #(
      .SLOTS(GENERAL)
  ) u_free_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .ready_i(open_slots),
      .take_i (general_take),
      .valid_o(slot_ready),
      .slot_o (pick_slot)
  );

  // ==========================================================================
  // Head selection
  // ==========================================================================

  logic        match;
  logic        reserve_take;
  logic        general_first;
  logic        main_take;
  logic        take;
  logic        drop;
  job_t        take_job;
  admit_side_t side_in;
  logic        read_valid;
  admit_side_t read_side;

  // A first ray into a reserved slot goes ahead of the general stream. Ray 0
  // of every job comes from the lead buffer, the others from the head.
  assign match = head_valid_i && head_job_i == admit_job_i;
  assign reserve_take = first_valid_i;
  assign general_first = admit_open_i && admit_first_i && admit_first_general_i &&
      lead_ready_i[admit_job_i[JOB_BITS-1:0]] && slot_ready && !reserve_take;
  assign main_take = match && admit_open_i && !admit_first_i && slot_ready && !reserve_take;
  assign general_take = general_first || main_take;
  assign take = reserve_take || general_take;
  assign drop = match && admit_discard_i;
  assign pop_o = main_take || drop;
  assign read_o = main_take;
  assign take_job = reserve_take ? first_job_i : admit_job_i;

  assign lead_read_o = reserve_take || general_first;
  assign lead_read_job_o = take_job;
  assign first_take_o = reserve_take || general_first;
  assign first_take_job_o = take_job;

  always_comb begin
    side_in       = '0;
    side_in.slot  = reserve_take ? reserved_slot : next_slot;
    side_in.job   = take_job;
    side_in.epoch = reserve_take ? first_epoch_i : admit_epoch_i;
    side_in.index = reserve_take || general_first ? '0 : admit_index_i;
    side_in.lead  = reserve_take || general_first;
    if (side_in.lead) begin
      side_in.ray_error  = lead_ray_error_i[take_job[JOB_BITS-1:0]];
      side_in.list_error = lead_list_error_i[take_job[JOB_BITS-1:0]];
    end else begin
      side_in.ray_error  = head_ray_error_i;
      side_in.list_error = head_list_error_i;
    end
  end

  chf_delay #(
      .T      (admit_side_t),
      .LATENCY(ADMIT_SIDE_LATENCY)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(take),
      .data_i (side_in),
      .valid_o(read_valid),
      .data_o (read_side)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  ray_record_t       ray;
  cand_list_t        list;
  logic        [4:0] inst_count;
  logic              count_bad;
  logic              index_bad;
  logic              empty;
  logic              finish;
  ray_status_e       status;
  issue_t            record;

  assign ray        = ray_record_t'({32'b0, read_side.lead ? lead_ray_data_i : ray_data_i});
  assign list       = cand_list_t'({184'b0, read_side.lead ? lead_list_data_i : list_data_i});
  assign inst_count = params_i[read_side.epoch].inst_count;
  assign count_bad  = list.count > 8'(CANDS);
  assign empty      = ray.tmin >= ray.tmax;

  always_comb begin
    index_bad = 1'b0;
    for (int c = 0; c < CANDS; c++) begin
      if (8'(c) < list.count && list.index[c] >= 8'(inst_count)) index_bad = 1'b1;
    end
  end

  // A failed ray record outranks a failed list, which outranks the checks
  always_comb begin
    finish = 1'b1;
    if (read_side.ray_error || read_side.list_error) status = RAY_MEM_ERROR;
    else if (count_bad || index_bad) status = RAY_BAD_LIST;
    else if (empty) status = RAY_EMPTY;
    else begin
      status = RAY_LIT;
      finish = 1'b0;
    end
  end

  always_comb begin
    record                    = '0;
    record.side.kind          = finish ? PASS_FINISH : PASS_STEP;
    record.side.slot          = read_side.slot;
    record.side.epoch         = read_side.epoch;
    record.side.first_step    = 1'b1;
    record.side.t             = read_side.ray_error ? '0 : ray.tmin;
    record.side.tmax          = ray.tmax;
    record.side.group_first   = 1'b1;
    record.side.group_last    = 1'b1;
    record.side.finish_status = finish ? status : '0;
    record.origin_x           = ray.origin_x;
    record.origin_y           = ray.origin_y;
    record.origin_z           = ray.origin_z;
    record.dir_x              = ray.dir_x;
    record.dir_y              = ray.dir_y;
    record.dir_z              = ray.dir_z;
    record.count              = finish ? '0 : list.count[3:0];
    for (int c = 0; c < CANDS; c++) record.inst[c] = list.index[c][INST_W-1:0];
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_valid_o <= 1'b0;
      bad_list_o    <= 1'b0;
    end else begin
      admit_valid_o <= read_valid;
      bad_list_o    <= read_valid && status == RAY_BAD_LIST;
    end
  end

  always_ff @(posedge clk_i) begin
    admit_o.slot       <= read_side.slot;
    admit_o.completion <= completion_i[read_side.job[JOB_BITS-1:0]];
    admit_o.epoch      <= read_side.epoch;
    admit_o.index      <= read_side.index;
    record_o           <= record;
  end

  // Rays between the head pop and the admission report
  logic [$clog2(ADMIT_LATENCY+2)-1:0] in_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pipe_q <= '0;
    end else begin
      in_pipe_q <= in_pipe_q + $bits(in_pipe_q)'(take) - $bits(in_pipe_q)'(admit_valid_o);
    end
  end

  assign admit_take_o = main_take;
  assign admit_busy_o = take || in_pipe_q != '0;

  logic unused_admit;
  assign unused_admit = ^{ray.id, ray.reserved, list.reserved};

  if (SLOT_BITS < SLOT_W) begin : g_narrow_slots
    logic unused_slot_bits;
    assign unused_slot_bits = ^slot_free_i[SLOT_W-1:SLOT_BITS];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [SLOTS-1:0] listed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '1;
    end else begin
      if (slot_free_valid_i) listed_q[slot_free_i[SLOT_BITS-1:0]] <= 1'b1;
      if (general_take) listed_q[next_slot[SLOT_BITS-1:0]] <= 1'b0;
      if (reserve_take) listed_q[reserved_slot[SLOT_BITS-1:0]] <= 1'b0;
    end
  end

  a_free_list_holds_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(general_take && !(listed_q[next_slot[SLOT_BITS-1:0]] &&
        slot_is_free_i[next_slot[SLOT_BITS-1:0]])));

  a_general_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      general_take |-> next_slot[SLOT_BITS-1:0] < SLOT_BITS'(GENERAL));

  a_reserved_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserve_take |-> int'(first_epoch_i) < RESERVED && listed_q[reserved_slot[SLOT_BITS-1:0]] &&
      slot_is_free_i[reserved_slot[SLOT_BITS-1:0]]);

  a_free_push_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(slot_free_valid_i && listed_q[slot_free_i[SLOT_BITS-1:0]]));

  a_lead_ready_at_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lead_read_o |-> lead_ready_i[take_job[JOB_BITS-1:0]]);


  a_pipe_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_pipe_q <= $bits(
      in_pipe_q
  )'(ADMIT_LATENCY));

  a_take_or_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(main_take && drop));

  a_free_general_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_general |-> held_q[slot_free_i[GENERAL_BITS-1:0]]);

  a_hand_out_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) general_take |-> open_slots[pick_slot]);

  a_epoch_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid |-> params_i[read_side.epoch].live);
`endif

endmodule
