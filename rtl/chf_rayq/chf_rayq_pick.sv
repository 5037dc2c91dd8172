// ============================================================================
// chf_rayq_pick.sv : two-stage round-robin pick over the ready slots
// ============================================================================

module chf_rayq_pick #(
    parameter int unsigned SLOTS     = 256,
    parameter int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [    SLOTS-1:0] ready_i,
    input  logic                 take_i,
    output logic                 valid_o,
    output logic [SLOT_BITS-1:0] slot_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int unsigned MEMBERS = SLOTS >= 16 ? 16 : SLOTS;
  localparam int unsigned GROUPS = (SLOTS + MEMBERS - 1) / MEMBERS;
  localparam int unsigned PADDED = GROUPS * MEMBERS;
  localparam int unsigned MEMBER_BITS = $clog2(MEMBERS);
  localparam int unsigned GROUP_BITS = GROUPS > 1 ? $clog2(GROUPS) : 1;

  // Group candidates are registered, the group pick is combinational
  localparam int unsigned PICK_LATENCY = 1;

  typedef logic [MEMBER_BITS-1:0] member_t;
  typedef logic [GROUP_BITS-1:0] group_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  if (SLOTS < 2 || SLOT_BITS != $clog2(SLOTS)) begin : g_slots_check
    $error("chf_rayq_pick: at least 2 slots and a slot index of $clog2(SLOTS) bits");
  end


  function automatic member_t member_pick(logic [MEMBERS-1:0] request, member_t last);
    member_t pick;
    pick = '0;
    for (int i = MEMBERS - 1; i >= 0; i--) begin
      if (request[i]) pick = member_t'(i);
    end
    for (int i = MEMBERS - 1; i >= 0; i--) begin
      if (request[i] && member_t'(i) > last) pick = member_t'(i);
    end
    return pick;
  endfunction

  function automatic group_t group_pick(logic [GROUPS-1:0] request, group_t last);
    group_t pick;
    pick = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (request[i]) pick = group_t'(i);
    end
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (request[i] && group_t'(i) > last) pick = group_t'(i);
    end
    return pick;
  endfunction

  function automatic slot_t slot_of(group_t group, member_t member);
    return slot_t'((SLOT_BITS + 1)'(group) << MEMBER_BITS) | slot_t'(member);
  endfunction

  // ==========================================================================
  // Stage 1: one candidate per group
  // ==========================================================================

  // A slot count that is not a multiple of 16 leaves the last group short.
  // Its missing members are never ready.
  logic    [PADDED-1:0] ready;
  logic    [GROUPS-1:0] candidate_valid_q;
  member_t              candidate_q       [GROUPS];
  member_t              member_last_q     [GROUPS];

  assign ready = PADDED'(ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        candidate_valid_q[g] <= |ready[g*MEMBERS+:MEMBERS];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      candidate_q[g] <= member_pick(ready[g*MEMBERS+:MEMBERS], member_last_q[g]);
    end
  end

  // ==========================================================================
  // Stage 2: one group
  // ==========================================================================

  // The slot taken last cycle can still sit in its group register
  logic                taken_q;
  slot_t               taken_slot_q;
  logic   [GROUPS-1:0] group_valid;
  group_t              group_last_q;
  group_t              group;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_valid[g] = candidate_valid_q[g] &&
          !(taken_q && taken_slot_q == slot_of(group_t'(g), candidate_q[g]));
    end
  end

  assign group   = group_pick(group_valid, group_last_q);
  assign valid_o = |group_valid;
  assign slot_o  = slot_of(group, candidate_q[group]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q      <= 1'b0;
      taken_slot_q <= '0;
      group_last_q <= group_t'(GROUPS - 1);
      for (int g = 0; g < GROUPS; g++) member_last_q[g] <= member_t'(MEMBERS - 1);
    end else begin
      taken_q <= take_i;
      if (take_i) begin
        taken_slot_q         <= slot_o;
        group_last_q         <= group;
        member_last_q[group] <= candidate_q[group];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [PADDED-1:0] ready_q;

  always_ff @(posedge clk_i) begin
    ready_q <= ready;
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_candidate_checks
    a_candidate_from_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) candidate_valid_q[g] |-> $past(
        |ready[g*MEMBERS+:MEMBERS], PICK_LATENCY
    ));
  end

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o);

  a_pick_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> 32'(slot_o) < SLOTS);

  a_pick_was_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> ready_q[slot_o]);

  a_no_repeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && taken_q |-> slot_o != taken_slot_q);
`endif

endmodule
