// Commit unit state against the proofs' invariants, at full size

// The checks read only some fields of the wide structs.
/* verilator lint_off UNUSEDSIGNAL */
module ina_commit_state_chk
  import ina_pkg::*;
  import ina_commit_reference_chk::*;
#(
    // These shadow the package sizes on purpose, so that the formal build can
    // shrink the tables.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
    parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                            clk,
    input logic                            rst_n,
    // Lanes
    input logic            [NUM_LANES-1:0] ingress_commit_req_valid,
    input ina_commit_req_t [NUM_LANES-1:0] ingress_commit_req,
    input logic            [NUM_LANES-1:0] commit_ingress_verdict_valid,
    input ina_verdict_t    [NUM_LANES-1:0] commit_ingress_verdict,
    // Drops and re-sends
    input logic                            commit_egress_resend_valid,
    input ina_send_desc_t                  commit_egress_resend,
    input logic                            egress_commit_resend_ready,
    input logic                            commit_ctrl_drop_valid,
    input ina_drop_e                       commit_ctrl_drop,
    // Control port
    input logic                            ctrl_commit_op_valid,
    input ina_op_req_t                     ctrl_commit_op,
    input logic                            commit_ctrl_op_ready,
    input logic                            commit_ctrl_op_resp_valid,
    input ina_op_resp_t                    commit_ctrl_op_resp,
    input logic                            commit_ctrl_teardown_done_valid,
    input logic            [   FLOW_W-1:0] commit_ctrl_teardown_done_flow,
    // Tables
    input ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries,
    input ina_flow_state_e [NUM_FLOWS-1:0] flow_states,
    input ina_flow_cfg_t   [NUM_FLOWS-1:0] flow_cfgs,

    // Control ops
    input ina_op_req_t    op,
    input logic           op_ready,
    input logic           op_check,
    input logic           op_write,
    input ina_op_status_e op_status,
    input ina_op_status_e op_status_q,

    // Commit pipeline
    input logic                          hold_valid,
    input logic            [ENTRY_W-1:0] hold_entry,
    input logic                          valid_c1,
    input logic            [ LANE_W-1:0] lane_c1,
    input logic            [ENTRY_W-1:0] entry_c1,
    input logic                          valid_c2,
    input logic            [ LANE_W-1:0] lane_c2,
    input logic            [ENTRY_W-1:0] entry_c2,
    input logic            [ FLOW_W-1:0] flow_c2,
    input ina_flow_state_e               flow_state_c2,
    input logic                          valid_c3,
    input logic            [ LANE_W-1:0] lane_c3,
    input logic            [ENTRY_W-1:0] entry_c3,
    input logic            [ FLOW_W-1:0] flow_c3,
    input ina_flow_state_e               flow_state_c3,
    input logic                          valid_c4,
    input logic            [ LANE_W-1:0] lane_c4,
    input logic            [ENTRY_W-1:0] entry_c4,
    input logic            [ FLOW_W-1:0] flow_c4,
    input logic                          flow_active_c4,

    // Teardown walker
    input ina_walk_state_e               walk_state,
    input logic            [ FLOW_W-1:0] walk_flow,
    input logic            [ SLOT_W-1:0] walk_base,
    input logic            [LOG2W_W-1:0] walk_log2_window,
    input logic            [ GTAG_W-1:0] walk_group_tag,
    input logic            [ SLOT_W-1:0] walk_slot,
    input logic            [ SLOT_W-1:0] walk_last
);

  // Requests in flight: the lane 1 hold, C1, C2, C3 and the verdict in C4
  localparam int unsigned STAGES = 5;
  localparam int unsigned IN_FLIGHT_MAX = 6;
  localparam int unsigned IN_FLIGHT_W = $clog2(NUM_LANES * NUM_ENTRIES + 1) + 1;

  // Flow table read in C1, verdict out of C4
  localparam int unsigned READ_TO_VERDICT = 3;

  localparam int unsigned RANGE_W = SLOT_W + 2;
  localparam int unsigned FLOW_INDEX_W = FLOW_W + 1;

  typedef logic [NUM_SLOTS-1:0] slot_set_t;

  // Slots base .. base + 2^log2_window - 1, clipped to the table
  function automatic slot_set_t range_slots(input ina_flow_cfg_t cfg);
    logic [RANGE_W-1:0] limit;
    limit = RANGE_W'(cfg.base) + (RANGE_W'(1'b1) << cfg.log2_window);
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      range_slots[slot] = (RANGE_W'(slot) >= RANGE_W'(cfg.base)) && (RANGE_W'(slot) < limit);
    end
  endfunction

  function automatic logic [SLOT_W-1:0] seq_slot(input ina_flow_cfg_t cfg,
                                                 input logic [SEQ_W-1:0] seq);
    return cfg.base + SLOT_W'(seq & ((SEQ_W'(1'b1) << cfg.log2_window) - SEQ_W'(1'b1)));
  endfunction

  function automatic logic entry_held(input ina_slot_entry_t entry);
    return (entry.state == SLOT_ACTIVE) || (entry.state == SLOT_DONE);
  endfunction

  // Flow view from the control port: owned from the setup answer to
  // teardown-done, active from the setup answer to the teardown answer
  ina_op_req_t                                         op_accepted_q;
  logic                                                op_accept;
  logic                                                setup_done;
  logic                                                teardown_taken;
  logic             [  NUM_FLOWS-1:0]                  view_active;
  logic             [  NUM_FLOWS-1:0]                  view_active_q;
  logic             [  NUM_FLOWS-1:0]                  view_owned_q;
  ina_flow_cfg_t    [  NUM_FLOWS-1:0]                  view_cfg_q;
  logic             [  NUM_FLOWS-1:0]                  view_active_seen_q  [READ_TO_VERDICT];

  // Owners by slot, in the view and in the table
  logic             [  NUM_SLOTS-1:0]                  view_slot_owned;
  logic             [  NUM_SLOTS-1:0][     FLOW_W-1:0] view_slot_owner;
  logic             [  NUM_SLOTS-1:0]                  table_slot_owned;
  logic             [  NUM_SLOTS-1:0][     FLOW_W-1:0] table_slot_owner;
  logic                                                table_overlap;

  // Requests and verdicts
  ina_commit_req_t  [  NUM_LANES-1:0][NUM_ENTRIES-1:0] request_q;
  logic             [  NUM_LANES-1:0][NUM_ENTRIES-1:0] entry_pending_q;
  logic             [IN_FLIGHT_W-1:0]                  in_flight_q;
  logic                                                verdict_any;
  logic             [     LANE_W-1:0]                  verdict_lane;
  ina_verdict_t                                        verdict;
  ina_commit_req_t                                     request;
  ina_flow_cfg_t                                       request_cfg;
  logic                                                request_active_seen;
  logic             [     SLOT_W-1:0]                  request_slot;
  logic             [     MASK_W-1:0]                  request_rank_bit;
  ina_slot_entry_t                                     verdict_entry;

  // Applied ranks of each slot's latest generation
  logic             [  NUM_SLOTS-1:0][     FLOW_W-1:0] shadow_flow_q;
  logic             [  NUM_SLOTS-1:0][      SEQ_W-1:0] shadow_seq_q;
  logic             [  NUM_SLOTS-1:0][     MASK_W-1:0] shadow_ranks_q;
  logic             [  NUM_SLOTS-1:0]                  shadow_held;

  // One-at-a-time reference of the slot table
  ina_slot_entry_t  [  NUM_SLOTS-1:0]                  reference_q;
  ina_slot_entry_t  [  NUM_SLOTS-1:0]                  reference_filled;
  ina_slot_entry_t  [  NUM_SLOTS-1:0]                  reference_next;
  slot_set_t                                           setup_slots;
  slot_set_t                                           release_slots;
  ina_flow_cfg_t                                       release_cfg;
  ina_slot_entry_t                                     reference_entry;
  reference_class_t                                    expected;
  ina_class_e                                          expected_class;
  ina_slot_entry_t                                     expected_entry;
  logic             [    COUNT_W-1:0]                  expected_count;
  logic                                                expected_complete;
  ina_drop_e                                           expected_drop;

  // Walker and pipeline
  logic                                                walk_flow_known;
  ina_flow_state_e                                     walk_flow_state;
  ina_flow_cfg_t                                       walk_cfg;
  logic                                                walking;
  logic                                                walk_loaded;
  logic                                                walk_pipe_clear;
  logic             [     STAGES-1:0]                  stage_valid;
  logic             [     STAGES-1:0][     LANE_W-1:0] stage_lane;
  logic             [     STAGES-1:0][    ENTRY_W-1:0] stage_entry;
  logic                                                stages_pending;
  logic                                                stages_unique;

  // Flow view
  assign op_accept = ctrl_commit_op_valid && commit_ctrl_op_ready;
  assign setup_done = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.op == OP_SETUP)
                   && (commit_ctrl_op_resp.status == OP_OK);
  assign teardown_taken = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.op == OP_TEARDOWN)
                       && (commit_ctrl_op_resp.status == OP_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_accepted_q <= '0;
    end else if (op_accept) begin
      op_accepted_q <= ctrl_commit_op;
    end
  end

  always_comb begin
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      view_active[flow_index] = view_active_q[flow_index];
      if (commit_ctrl_op_resp.flow == FLOW_W'(flow_index)) begin
        if (setup_done) begin
          view_active[flow_index] = 1'b1;
        end else if (teardown_taken) begin
          view_active[flow_index] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_active_q <= '0;
      for (int unsigned step = 0; step < READ_TO_VERDICT; step++) begin
        view_active_seen_q[step] <= '0;
      end
    end else begin
      view_active_q         <= view_active;
      view_active_seen_q[0] <= view_active;
      for (int unsigned step = 1; step < READ_TO_VERDICT; step++) begin
        view_active_seen_q[step] <= view_active_seen_q[step-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_owned_q <= '0;
      view_cfg_q   <= '0;
    end else begin
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (setup_done && (commit_ctrl_op_resp.flow == FLOW_W'(flow_index))) begin
          view_owned_q[flow_index] <= 1'b1;
          view_cfg_q[flow_index]   <= op_accepted_q.cfg;
        end else if (commit_ctrl_teardown_done_valid
                     && (commit_ctrl_teardown_done_flow == FLOW_W'(flow_index))) begin
          view_owned_q[flow_index] <= 1'b0;
        end
      end
    end
  end

  // Slot owners. Each flow marks only its own range, and a slot marked twice
  // in the table is an overlap.
  always_comb begin
    view_slot_owned  = '0;
    view_slot_owner  = '0;
    table_slot_owned = '0;
    table_slot_owner = '0;
    table_overlap    = 1'b0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      for (int unsigned offset = 0; offset < (1 << LOG2W_MAX); offset++) begin
        if (view_owned_q[flow_index] && (offset < (1 << view_cfg_q[flow_index].log2_window))
            && ((int'(view_cfg_q[flow_index].base) + offset) < NUM_SLOTS)) begin
          view_slot_owned[int'(view_cfg_q[flow_index].base)+offset] = 1'b1;
          view_slot_owner[int'(view_cfg_q[flow_index].base)+offset] = FLOW_W'(flow_index);
        end
        if ((flow_states[flow_index] != FLOW_IDLE) && (offset < (1 << flow_cfgs[flow_index].log2_window))
            && ((int'(flow_cfgs[flow_index].base) + offset) < NUM_SLOTS)) begin
          if (table_slot_owned[int'(flow_cfgs[flow_index].base)+offset]) begin
            table_overlap = 1'b1;
          end
          table_slot_owned[int'(flow_cfgs[flow_index].base)+offset] = 1'b1;
          table_slot_owner[int'(flow_cfgs[flow_index].base)+offset] = FLOW_W'(flow_index);
        end
      end
    end
  end

  // Requests by lane and entry, and how many wait for a verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q       <= '0;
      entry_pending_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
          if (ingress_commit_req_valid[lane] && (ingress_commit_req[lane].entry == ENTRY_W'(entry))) begin
            request_q[lane][entry]       <= ingress_commit_req[lane];
            entry_pending_q[lane][entry] <= 1'b1;
          end else if (commit_ingress_verdict_valid[lane]
                       && (commit_ingress_verdict[lane].entry == ENTRY_W'(entry))) begin
            entry_pending_q[lane][entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q - IN_FLIGHT_W'(verdict_any && (in_flight_q != '0))
                   + IN_FLIGHT_W'(ingress_commit_req_valid[0]) + IN_FLIGHT_W'(ingress_commit_req_valid[1]);
    end
  end

  // Verdict of this cycle, its request and the request's flow in the view
  assign verdict_any  = |commit_ingress_verdict_valid;
  assign verdict_lane = commit_ingress_verdict_valid[1] ? LANE_W'(1) : LANE_W'(0);
  assign verdict      = commit_ingress_verdict[verdict_lane];
  assign request      = request_q[verdict_lane][verdict.entry];

  always_comb begin
    request_cfg         = '0;
    request_active_seen = 1'b0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (request.flow == FLOW_W'(flow_index)) begin
        request_cfg         = view_cfg_q[flow_index];
        request_active_seen = view_active_seen_q[READ_TO_VERDICT-1][flow_index];
      end
    end
  end

  assign request_slot     = seq_slot(request_cfg, request.seq);
  assign request_rank_bit = MASK_W'(1'b1) << request.rank;
  assign verdict_entry    = slot_entries[verdict.slot];

  // Applied ranks per slot. A slot's shadow follows the latest (flow, seq)
  // applied to it and is cleared once the slot no longer holds that
  // generation.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_shadow
    logic picked;
    logic same_generation;

    assign shadow_held[slot] = view_owned_q[shadow_flow_q[slot]] && (seq_slot(
        view_cfg_q[shadow_flow_q[slot]], shadow_seq_q[slot]
    ) == SLOT_W'(slot)) && entry_held(
        slot_entries[slot]
    ) && (slot_entries[slot].tag == shadow_seq_q[slot]);
    assign picked = verdict_any && verdict.applied && (request_slot == SLOT_W'(slot));
    assign same_generation = (request.flow == shadow_flow_q[slot]) && (request.seq == shadow_seq_q[slot]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_flow_q[slot]  <= '0;
        shadow_seq_q[slot]   <= '0;
        shadow_ranks_q[slot] <= '0;
      end else if (picked && !same_generation) begin
        shadow_flow_q[slot]  <= request.flow;
        shadow_seq_q[slot]   <= request.seq;
        shadow_ranks_q[slot] <= request_rank_bit;
      end else begin
        shadow_ranks_q[slot] <= (shadow_held[slot] ? shadow_ranks_q[slot] : '0)
                              | (picked ? request_rank_bit : '0);
      end
    end
  end

  // Reference: setup fills and teardown frees whole ranges
  always_comb begin
    release_cfg = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (commit_ctrl_teardown_done_flow == FLOW_W'(flow_index)) begin
        release_cfg = view_cfg_q[flow_index];
      end
    end
  end

  assign setup_slots   = setup_done ? range_slots(op_accepted_q.cfg) : '0;
  assign release_slots = commit_ctrl_teardown_done_valid ? range_slots(release_cfg) : '0;

  always_comb begin
    reference_filled = reference_q;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (release_slots[slot]) begin
        reference_filled[slot] = '{state: SLOT_FREE, default: '0};
      end else if (setup_slots[slot]) begin
        reference_filled[slot] = '{state: SLOT_FRESH, default: '0};
      end
    end
  end

  // Reference classification of the verdict's commit, with no pipeline. Back
  // to back commits on one slot agree with it only if the forward works.
  assign reference_entry = reference_q[request_slot];
  assign expected = reference_classify(
      request_active_seen, request_cfg, reference_entry, request.seq, request_rank_bit
  );
  assign expected_class = expected.verdict_class;

  always_comb begin
    case (expected_class)
      CLASS_DUPLICATE: expected_drop = DROP_DUPLICATE;
      CLASS_STALE:     expected_drop = DROP_STALE;
      CLASS_TOO_NEW:   expected_drop = DROP_TOO_NEW;
      CLASS_RANK:      expected_drop = DROP_RANK;
      CLASS_INACTIVE:  expected_drop = DROP_INACTIVE;
      default:         expected_drop = DROP_NONE;
    endcase
  end

  // Reference entry after a new contribution
  assign expected_entry = reference_update(
      reference_entry, expected.new_generation, request.seq, request_rank_bit, request_cfg.mask
  );
  assign expected_count = expected_entry.count - COUNT_W'(1'b1);
  assign expected_complete = (expected_entry.state == SLOT_DONE);

  always_comb begin
    reference_next = reference_filled;
    if (verdict_any && (expected_class == CLASS_NEW)) begin
      reference_next[request_slot] = expected_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        reference_q[slot] <= '0;
      end
    end else begin
      reference_q <= reference_next;
    end
  end

  // Walker flow and its configuration in the table
  always_comb begin
    walk_flow_state = FLOW_IDLE;
    walk_cfg        = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (walk_flow == FLOW_W'(flow_index)) begin
        walk_flow_state = flow_states[flow_index];
        walk_cfg        = flow_cfgs[flow_index];
      end
    end
  end

  assign walk_flow_known = FLOW_INDEX_W'(walk_flow) < FLOW_INDEX_W'(NUM_FLOWS);
  assign walking = (walk_state != WALK_IDLE);
  assign walk_loaded = walking && (walk_state != WALK_LOAD);
  assign walk_pipe_clear = !(valid_c2 && (flow_state_c2 == FLOW_ACTIVE) && (flow_c2 == walk_flow))
                        && !(valid_c3 && (flow_state_c3 == FLOW_ACTIVE) && (flow_c3 == walk_flow))
                        && !(valid_c4 && flow_active_c4 && (flow_c4 == walk_flow));

  // Stages in flight: each holds a pending entry, and no two the same one
  assign stage_valid = {hold_valid, valid_c1, valid_c2, valid_c3, valid_c4};
  assign stage_lane = {LANE_W'(1), lane_c1, lane_c2, lane_c3, lane_c4};
  assign stage_entry = {hold_entry, entry_c1, entry_c2, entry_c3, entry_c4};

  always_comb begin
    stages_pending = 1'b1;
    stages_unique  = 1'b1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (stage_valid[stage] && !entry_pending_q[stage_lane[stage]][stage_entry[stage]]) begin
        stages_pending = 1'b0;
      end
      for (int unsigned other = stage + 1; other < STAGES; other++) begin
        if (stage_valid[stage] && stage_valid[other] && (stage_lane[stage] == stage_lane[other])
            && (stage_entry[stage] == stage_entry[other])) begin
          stages_unique = 1'b0;
        end
      end
    end
  end

  // Every check samples the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */

  // Requests in flight
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_q <= IN_FLIGHT_W'(IN_FLIGHT_MAX));

  a_stage_pending :
  assert property (@(posedge clk) disable iff (!rst_n) stages_pending);

  a_stage_unique :
  assert property (@(posedge clk) disable iff (!rst_n) stages_unique);

  // Applied at most once per generation
  a_applied_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict.applied && (request.flow == shadow_flow_q[request_slot])
      && (request.seq == shadow_seq_q[request_slot]))
    || !shadow_ranks_q[request_slot][request.rank]);

  // A verdict carries its flow's mask and completes at the full mask
  a_verdict_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict.applied) || (verdict.mask == request_cfg.mask));

  a_verdict_complete_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict.applied) || (verdict.complete == (verdict_entry.bitmap == request_cfg.mask)));

  // Verdicts, drops and re-sends agree with the reference
  a_reference_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    !verdict_any || (verdict.applied == (expected_class == CLASS_NEW)));

  a_reference_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class == CLASS_NEW))
    || ((verdict.slot == request_slot) && (verdict.count == expected_count)
        && (verdict.complete == expected_complete) && (verdict.mask == request_cfg.mask)
        && !commit_ctrl_drop_valid && !commit_egress_resend_valid));

  a_reference_resend :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class == CLASS_RETRANSMIT))
    || (egress_commit_resend_ready
        ? (commit_egress_resend_valid && !commit_ctrl_drop_valid
           && (commit_egress_resend.slot == request_slot) && (commit_egress_resend.seq == request.seq)
           && (commit_egress_resend.dest == DEST_W'(request.rank)))
        : (commit_ctrl_drop_valid && (commit_ctrl_drop == DROP_RESEND_FULL))));

  a_reference_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class != CLASS_NEW) && (expected_class != CLASS_RETRANSMIT))
    || (commit_ctrl_drop_valid && !commit_egress_resend_valid && (commit_ctrl_drop == expected_drop)));

  // Ops: one in flight, and the checked status still holds when written
  a_op_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) op_accepted_q == op);

  a_op_one_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({op_ready, op_check, op_write} == 3'b100) || ({op_ready, op_check, op_write} == 3'b010)
    || ({op_ready, op_check, op_write} == 3'b001) || ({op_ready, op_check, op_write} == 3'b000));

  a_op_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_ctrl_op_resp_valid
    || (op_ready && (commit_ctrl_op_resp.op == op.op) && (commit_ctrl_op_resp.flow == op.flow)
        && (commit_ctrl_op_resp.status == op_status_q)));

  a_op_status_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !op_write || (op_status_q == op_status));

  // Walker: its flow drains, its registers match the flow, and past the lanes
  // step no commit that read the flow as active is left in the pipeline
  a_walk_flow_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    !walking || (walk_flow_known && (walk_flow_state == FLOW_DRAINING)));

  a_walk_registers :
  assert property (@(posedge clk) disable iff (!rst_n)
    !walk_loaded
    || ((walk_base == walk_cfg.base) && (walk_log2_window == walk_cfg.log2_window)
        && (walk_group_tag == walk_cfg.group_tag)
        && (walk_last == walk_cfg.base + ((SLOT_W'(1'b1) << walk_cfg.log2_window) - SLOT_W'(1'b1)))
        && (walk_slot >= walk_base) && (walk_slot <= walk_last)));

  a_walk_pipe_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !walk_loaded || (walk_state == WALK_LANES) || walk_pipe_clear);

  // Ranges of two busy flows never meet
  a_ranges_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) !table_overlap);

  // Flows
  for (genvar flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin : g_flow
    logic          busy;
    ina_flow_cfg_t cfg;
    logic          setup_answered;
    logic          torn_down;

    assign busy = (flow_states[flow_index] != FLOW_IDLE);
    assign cfg = flow_cfgs[flow_index];
    assign setup_answered = setup_done && (commit_ctrl_op_resp.flow == FLOW_W'(flow_index));
    assign torn_down = commit_ctrl_teardown_done_valid && (commit_ctrl_teardown_done_flow == FLOW_W'(flow_index));

    a_flow_config_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flow_states[flow_index] inside {FLOW_IDLE, FLOW_ACTIVE, FLOW_DRAINING})
      && (!busy
          || ((cfg.log2_window >= LOG2W_W'(LOG2W_MIN)) && (cfg.log2_window <= LOG2W_W'(LOG2W_MAX))
              && (cfg.mask != '0)
              && ((RANGE_W'(cfg.base) + (RANGE_W'(1'b1) << cfg.log2_window)) <= RANGE_W'(NUM_SLOTS)))));

    a_view_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      view_active[flow_index] == (flow_states[flow_index] == FLOW_ACTIVE));

    a_view_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
      setup_answered ? (busy && !view_owned_q[flow_index])
      : torn_down ? (!busy && view_owned_q[flow_index]) : (view_owned_q[flow_index] == busy));

    a_view_config :
    assert property (@(posedge clk) disable iff (!rst_n)
      !busy || setup_answered || (view_cfg_q[flow_index] == cfg));
  end

  // Slots
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    ina_slot_entry_t entry;
    logic            held;
    ina_flow_cfg_t   view_owner;
    ina_flow_cfg_t   table_owner;

    assign entry       = slot_entries[slot];
    assign held        = entry_held(entry);
    assign view_owner  = view_cfg_q[view_slot_owner[slot]];
    assign table_owner = flow_cfgs[table_slot_owner[slot]];

    // A held slot lies in the range of a set-up flow
    a_held_owned :
    assert property (@(posedge clk) disable iff (!rst_n) !held || view_slot_owned[slot]);

    // Done holds the whole mask, active a proper subset of it
    a_done_full_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry.state != SLOT_DONE) || (view_slot_owned[slot] && (entry.bitmap == view_owner.mask)));

    a_active_in_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry.state != SLOT_ACTIVE)
      || (view_slot_owned[slot] && (entry.bitmap != view_owner.mask)
          && ((entry.bitmap & ~view_owner.mask) == '0)));

    // The rank bits of an applied contribution stay set for its generation
    a_applied_rank_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_held[slot] || ((shadow_ranks_q[slot] & ~entry.bitmap) == '0));

    // Free exactly when no busy flow owns the slot, and empty unless held
    a_free_unowned :
    assert property (@(posedge clk) disable iff (!rst_n)
      (entry.state == SLOT_FREE) == !table_slot_owned[slot]);

    a_empty_unless_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      held || ((entry.tag == '0) && (entry.bitmap == '0) && (entry.count == '0) && !entry.prev_held));

    // A held slot's bits lie in its owner's mask, and its tag maps to it
    a_held_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
      !held
      || (((entry.bitmap & ~table_owner.mask) == '0) && (entry.bitmap != '0)
          && ((entry.state == SLOT_DONE) == (entry.bitmap == table_owner.mask))
          && (seq_slot(
        table_owner, entry.tag
    ) == SLOT_W'(slot))));

    // Every slot agrees with the reference once this cycle's commit is in
    a_reference_state :
    assert property (@(posedge clk) disable iff (!rst_n) entry.state == reference_next[slot].state);

    a_reference_entry :
    assert property (@(posedge clk) disable iff (!rst_n) !held || (entry == reference_next[slot]));
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_commit ina_commit_state_chk #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_commit_state_chk (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .ingress_commit_req_valid       (ingress_commit_req_valid),
    .ingress_commit_req             (ingress_commit_req),
    .commit_ingress_verdict_valid   (commit_ingress_verdict_valid),
    .commit_ingress_verdict         (commit_ingress_verdict),
    .commit_egress_resend_valid     (commit_egress_resend_valid),
    .commit_egress_resend           (commit_egress_resend),
    .egress_commit_resend_ready     (egress_commit_resend_ready),
    .commit_ctrl_drop_valid         (commit_ctrl_drop_valid),
    .commit_ctrl_drop               (commit_ctrl_drop),
    .ctrl_commit_op_valid           (ctrl_commit_op_valid),
    .ctrl_commit_op                 (ctrl_commit_op),
    .commit_ctrl_op_ready           (commit_ctrl_op_ready),
    .commit_ctrl_op_resp_valid      (commit_ctrl_op_resp_valid),
    .commit_ctrl_op_resp            (commit_ctrl_op_resp),
    .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
    .commit_ctrl_teardown_done_flow (commit_ctrl_teardown_done_flow),
    .slot_entries                   (slot_entries),
    .flow_states                    (flow_states),
    .flow_cfgs                      (u_flow_table.flow_cfg_q),
    .op                             (op_q),
    .op_ready                       (op_ready_q),
    .op_check                       (op_check_q),
    .op_write                       (op_write_q),
    .op_status                      (op_status),
    .op_status_q                    (op_status_q),
    .hold_valid                     (hold_valid_q),
    .hold_entry                     (hold_req_q.entry),
    .valid_c1                       (valid_c1),
    .lane_c1                        (token_c1.lane),
    .entry_c1                       (token_c1.req.entry),
    .valid_c2                       (valid_c2),
    .lane_c2                        (token_c2.lane),
    .entry_c2                       (token_c2.req.entry),
    .flow_c2                        (token_c2.req.flow),
    .flow_state_c2                  (flow_c2.state),
    .valid_c3                       (valid_c3),
    .lane_c3                        (token_c3.lane),
    .entry_c3                       (token_c3.req.entry),
    .flow_c3                        (token_c3.req.flow),
    .flow_state_c3                  (flow_c3.state),
    .valid_c4                       (verdict_valid_c4),
    .lane_c4                        (verdict_lane_c4),
    .entry_c4                       (verdict_c4.entry),
    .flow_c4                        (flow_c4),
    .flow_active_c4                 (flow_active_c4),
    .walk_state                     (u_teardown.walk_state_q),
    .walk_flow                      (u_teardown.walk_flow_q),
    .walk_base                      (u_teardown.walk_base_q),
    .walk_log2_window               (u_teardown.walk_log2_window_q),
    .walk_group_tag                 (u_teardown.walk_group_tag_q),
    .walk_slot                      (u_teardown.walk_slot_q),
    .walk_last                      (u_teardown.walk_last_q)
);
