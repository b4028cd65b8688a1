// Invariants of the commit unit's long-lived state

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_lemmas
  import ina_pkg::*;
#(
  // These shadow the package sizes on purpose, as in the commit unit
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
  parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS,
  /* verilator lint_on VARHIDDEN */
  parameter int unsigned WORKERS   = 3,
  parameter bit          ASSUMED   = 1'b0
) (
  input logic                                             clk,
  input logic                                             rst_n,
  // Control ops
  input ina_op_req_t                                      op_q,
  input ina_op_req_t                                      op_accepted,
  input logic                                             op_ready,
  input logic                                             op_check,
  input logic                                             op_write,
  input ina_op_status_e                                   op_status,
  input ina_op_status_e                                   op_status_q,
  input logic                                             op_resp_valid,
  input ina_op_resp_t                                     op_resp,
  // Flow table and the flow view
  input ina_flow_state_e [NUM_FLOWS-1:0]                  flow_states,
  input ina_flow_cfg_t   [NUM_FLOWS-1:0]                  flow_cfg_table,
  input logic            [NUM_FLOWS-1:0]                  flow_owned,
  input ina_flow_cfg_t   [NUM_FLOWS-1:0]                  flow_cfg_view,
  input logic            [NUM_FLOWS-1:0]                  flow_active_view,
  input logic                                             teardown_done_valid,
  input logic            [   FLOW_W-1:0]                  teardown_done_flow,
  // Slot table
  input ina_slot_entry_t [NUM_SLOTS-1:0]                  slot_entries,
  // Commit pipeline
  input logic            [NUM_LANES-1:0][NUM_ENTRIES-1:0] entry_pending,
  input logic                                             hold_valid,
  input logic            [  ENTRY_W-1:0]                  hold_entry,
  input logic                                             valid_c1,
  input logic            [   LANE_W-1:0]                  lane_c1,
  input logic            [  ENTRY_W-1:0]                  entry_c1,
  input logic            [   LANE_W-1:0]                  lane_c2,
  input logic            [  ENTRY_W-1:0]                  entry_c2,
  input logic            [   LANE_W-1:0]                  lane_c3,
  input logic            [  ENTRY_W-1:0]                  entry_c3,
  input logic            [   LANE_W-1:0]                  lane_c4,
  input logic            [  ENTRY_W-1:0]                  entry_c4,
  input logic                                             valid_c2,
  input logic            [   FLOW_W-1:0]                  flow_c2,
  input ina_flow_state_e                                  flow_state_c2,
  input logic                                             valid_c3,
  input logic            [   FLOW_W-1:0]                  flow_c3,
  input ina_flow_state_e                                  flow_state_c3,
  input logic                                             valid_c4,
  input logic            [   FLOW_W-1:0]                  flow_c4,
  input logic                                             flow_active_c4,
  // Teardown walker
  input ina_walk_state_e                                  walk_state,
  input logic            [   FLOW_W-1:0]                  walk_flow,
  input logic            [   SLOT_W-1:0]                  walk_base,
  input logic            [  LOG2W_W-1:0]                  walk_log2_window,
  input logic            [   GTAG_W-1:0]                  walk_group_tag,
  input logic            [   SLOT_W-1:0]                  walk_slot,
  input logic            [   SLOT_W-1:0]                  walk_last
);

  // Lemma numbering
  localparam int unsigned UNIT_LEMMAS = 7;
  localparam int unsigned FLOW_LEMMAS = 5;
  localparam int unsigned SLOT_LEMMAS = 3;
  localparam int unsigned PIPE_LEMMAS = 2;
  localparam int unsigned FLOW_FIRST = UNIT_LEMMAS;
  localparam int unsigned SLOT_FIRST = FLOW_FIRST + (FLOW_LEMMAS * NUM_FLOWS);
  localparam int unsigned PIPE_FIRST = SLOT_FIRST + (SLOT_LEMMAS * NUM_SLOTS);
  localparam int unsigned LEMMAS = PIPE_FIRST + PIPE_LEMMAS;

  // Requests in flight: the lane 1 hold, C1, C2, C3 and the verdict in C4
  localparam int unsigned STAGES = 5;

  logic [LEMMAS-1:0] holds;

  // Configuration that the environment allows
  function automatic logic cfg_allowed(input ina_flow_cfg_t cfg);
    return ((cfg.log2_window == LOG2W_W'(1)) || (cfg.log2_window == LOG2W_W'(2)))
        && ((cfg.mask >> WORKERS) == '0) && (cfg.group_tag == '0);
  endfunction

  function automatic logic in_range(input logic [SLOT_W-1:0] slot, input ina_flow_cfg_t cfg);
    return (slot >= cfg.base)
        && ((SLOT_W + 1)'(slot) < (SLOT_W + 1)'(cfg.base) + ((SLOT_W + 1)'(1) << cfg.log2_window));
  endfunction

  function automatic logic [COUNT_W-1:0] bit_count(input logic [MASK_W-1:0] bits);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned rank = 0; rank < WORKERS; rank++) begin
      count = count + COUNT_W'(bits[rank]);
    end
    return count;
  endfunction

  logic            [STAGES-1:0]              stage_valid;
  logic            [STAGES-1:0][ LANE_W-1:0] stage_lane;
  logic            [STAGES-1:0][ENTRY_W-1:0] stage_entry;
  logic                                      walk_flow_known;
  ina_flow_state_e                           walk_flow_state;
  ina_flow_cfg_t                             walk_cfg;
  logic                                      walking;
  logic                                      walk_loaded;
  logic                                      walk_pipe_clear;

  always_comb begin
    walk_flow_state = FLOW_IDLE;
    walk_cfg        = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (walk_flow == FLOW_W'(flow_index)) begin
        walk_flow_state = flow_states[flow_index];
        walk_cfg        = flow_cfg_table[flow_index];
      end
    end
  end

  assign walk_flow_known = (FLOW_W + 1)'(walk_flow) < (FLOW_W + 1)'(NUM_FLOWS);
  assign walking = (walk_state != WALK_IDLE);
  assign walk_loaded = walking && (walk_state != WALK_LOAD);
  assign walk_pipe_clear = !(valid_c2 && (flow_state_c2 == FLOW_ACTIVE) && (flow_c2 == walk_flow))
                        && !(valid_c3 && (flow_state_c3 == FLOW_ACTIVE) && (flow_c3 == walk_flow))
                        && !(valid_c4 && flow_active_c4 && (flow_c4 == walk_flow));

  // Ops: one in flight, the accepted one, and a status that still holds when
  // it is written. Ready is low for the cycle after reset and op_q is zero
  // until the first op.
  assign holds[0] = (op_accepted == op_q) && (cfg_allowed(op_q.cfg) || (op_q == '0));
  assign holds[1] = ({op_ready, op_check, op_write} == 3'b100) || ({op_ready, op_check, op_write} == 3'b010)
                 || ({op_ready, op_check, op_write} == 3'b001) || ({op_ready, op_check, op_write} == 3'b000);
  assign holds[2] = !op_resp_valid || (op_ready && (op_resp.op == op_q.op) && (op_resp.flow == op_q.flow)
                                       && (op_resp.status == op_status_q));
  assign holds[3] = !op_write || (op_status_q == op_status);

  // Walker: its flow drains, its registers match the flow, and once past the
  // lanes step no commit that read the flow as active is left in the pipeline
  assign holds[4] = !walking || (walk_flow_known && (walk_flow_state == FLOW_DRAINING));
  assign holds[5] = !walk_loaded
                 || ((walk_base == walk_cfg.base) && (walk_log2_window == walk_cfg.log2_window)
                     && (walk_group_tag == walk_cfg.group_tag)
                     && (walk_last == walk_cfg.base + ((SLOT_W'(1) << walk_cfg.log2_window) - SLOT_W'(1)))
                     && (walk_slot >= walk_base) && (walk_slot <= walk_last));
  assign holds[6] = !walk_loaded || (walk_state == WALK_LANES) || walk_pipe_clear;

  // Flows
  for (genvar flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin : g_flow
    localparam int unsigned FIRST = FLOW_FIRST + (FLOW_LEMMAS * flow_index);

    logic          busy;
    ina_flow_cfg_t cfg;
    logic          setup_answered;
    logic          done;

    assign busy = (flow_states[flow_index] != FLOW_IDLE);
    assign cfg = flow_cfg_table[flow_index];
    assign setup_answered = op_resp_valid && (op_resp.op == OP_SETUP) && (op_resp.status == OP_OK)
                         && (op_resp.flow == FLOW_W'(flow_index));
    assign done = teardown_done_valid && (teardown_done_flow == FLOW_W'(flow_index));

    assign holds[FIRST] = (flow_states[flow_index] != ina_flow_state_e'(2'd3))
                       && (!busy || (cfg_allowed(
        cfg
    ) && (cfg.mask != '0) && ((SLOT_W + 1)'(cfg.base) + ((SLOT_W + 1)'(1) << cfg.log2_window) <=
                              (SLOT_W + 1)'(NUM_SLOTS))));
    assign holds[FIRST+1] = flow_active_view[flow_index] == (flow_states[flow_index] == FLOW_ACTIVE);
    assign holds[FIRST+2] = setup_answered ? (busy && !flow_owned[flow_index])
                          : done ? (!busy && flow_owned[flow_index])
                          : (flow_owned[flow_index] == busy);
    assign holds[FIRST+3] = !busy || setup_answered || (flow_cfg_view[flow_index] == cfg);

    // Ranges of two busy flows never meet
    always_comb begin
      holds[FIRST+4] = 1'b1;
      for (int unsigned other = 0; other < NUM_FLOWS; other++) begin
        for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
          if ((other != flow_index) && busy && (flow_states[other] != FLOW_IDLE) && in_range(
                  SLOT_W'(slot), cfg
              ) && in_range(
                  SLOT_W'(slot), flow_cfg_table[other]
              )) begin
            holds[FIRST+4] = 1'b0;
          end
        end
      end
    end
  end

  // Slots
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    localparam int unsigned FIRST = SLOT_FIRST + (SLOT_LEMMAS * slot);

    ina_slot_entry_t entry;
    logic            owned;
    ina_flow_cfg_t   owner;
    logic            held;

    assign entry = slot_entries[slot];
    assign held  = (entry.state == SLOT_ACTIVE) || (entry.state == SLOT_DONE);

    always_comb begin
      owned = 1'b0;
      owner = '0;
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if ((flow_states[flow_index] != FLOW_IDLE) && in_range(
                SLOT_W'(slot), flow_cfg_table[flow_index]
            )) begin
          owned = 1'b1;
          owner = flow_cfg_table[flow_index];
        end
      end
    end

    // Free exactly when no busy flow owns the slot, and empty unless held
    assign holds[FIRST] = (entry.state == SLOT_FREE) == !owned;
    assign holds[FIRST+1] = held || ((entry.tag == '0) && (entry.bitmap == '0) && (entry.count == '0)
                                     && !entry.prev_held);

    // A held slot: bits of the mask, counted, done at the full mask, and its
    // tag maps to it
    assign holds[FIRST+2] = !held
                         || (((entry.bitmap & ~owner.mask) == '0) && (entry.bitmap != '0)
                             && (entry.count == bit_count(
        entry.bitmap
    )) && ((entry.state == SLOT_DONE) == (entry.bitmap == owner.mask)) &&
        (owner.base + SLOT_W'(entry.tag & ((SEQ_W'(1) << owner.log2_window) - SEQ_W'(1))) ==
         SLOT_W'(slot)));
  end

  // Requests in flight: each holds a pending entry, and no two hold the same
  // one
  assign stage_valid = {hold_valid, valid_c1, valid_c2, valid_c3, valid_c4};
  assign stage_lane  = {LANE_W'(1), lane_c1, lane_c2, lane_c3, lane_c4};
  assign stage_entry = {hold_entry, entry_c1, entry_c2, entry_c3, entry_c4};

  always_comb begin
    holds[PIPE_FIRST]   = 1'b1;
    holds[PIPE_FIRST+1] = 1'b1;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if (stage_valid[stage] && !entry_pending[stage_lane[stage]][stage_entry[stage]]) begin
        holds[PIPE_FIRST] = 1'b0;
      end
      for (int unsigned other = stage + 1; other < STAGES; other++) begin
        if (stage_valid[stage] && stage_valid[other] && (stage_lane[stage] == stage_lane[other])
            && (stage_entry[stage] == stage_entry[other])) begin
          holds[PIPE_FIRST+1] = 1'b0;
        end
      end
    end
  end

  // The property jobs take the lemmas as assumptions so that their inductions
  // close at a small depth. This is sound only because the lemma job proves
  // them under the same environment, so every job must pass.
  if (ASSUMED) begin : g_assumed
    assume property (@(posedge clk) !rst_n || (&holds));
  end else begin : g_proved
    for (genvar lemma = 0; lemma < LEMMAS; lemma++) begin : g_lemma
      assert property (@(posedge clk) disable iff (!rst_n) holds[lemma]);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_lemmas #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS),
`ifdef INA_FORMAL_ASSUME_LEMMAS
    .ASSUMED  (1'b1)
`else
    .ASSUMED  (1'b0)
`endif
) u_formal_lemmas (
  .clk                (clk),
  .rst_n              (rst_n),
  .op_q               (op_q),
  .op_accepted        (u_formal_env.op_accepted_q),
  .op_ready           (op_ready_q),
  .op_check           (op_check_q),
  .op_write           (op_write_q),
  .op_status          (op_status),
  .op_status_q        (op_status_q),
  .op_resp_valid      (op_resp_valid_q),
  .op_resp            (op_resp_q),
  .flow_states        (flow_states),
  .flow_cfg_table     (u_flow_table.flow_cfg_q),
  .flow_owned         (u_formal_env.flow_owned),
  .flow_cfg_view      (u_formal_env.flow_cfg),
  .flow_active_view   (u_formal_env.flow_active),
  .teardown_done_valid(commit_ctrl_teardown_done_valid),
  .teardown_done_flow (commit_ctrl_teardown_done_flow),
  .slot_entries       (slot_entries),
  .entry_pending      (u_formal_env.entry_pending),
  .hold_valid         (hold_valid_q),
  .hold_entry         (hold_req_q.entry),
  .valid_c1           (valid_c1),
  .lane_c1            (token_c1.lane),
  .entry_c1           (token_c1.req.entry),
  .lane_c2            (token_c2.lane),
  .entry_c2           (token_c2.req.entry),
  .lane_c3            (token_c3.lane),
  .entry_c3           (token_c3.req.entry),
  .lane_c4            (verdict_lane_c4),
  .entry_c4           (verdict_c4.entry),
  .valid_c2           (valid_c2),
  .flow_c2            (token_c2.req.flow),
  .flow_state_c2      (flow_c2.state),
  .valid_c3           (valid_c3),
  .flow_c3            (token_c3.req.flow),
  .flow_state_c3      (flow_c3.state),
  .valid_c4           (verdict_valid_c4),
  .flow_c4            (flow_c4),
  .flow_active_c4     (flow_active_c4),
  .walk_state         (u_teardown.walk_state_q),
  .walk_flow          (u_teardown.walk_flow_q),
  .walk_base          (u_teardown.walk_base_q),
  .walk_log2_window   (u_teardown.walk_log2_window_q),
  .walk_group_tag     (u_teardown.walk_group_tag_q),
  .walk_slot          (u_teardown.walk_slot_q),
  .walk_last          (u_teardown.walk_last_q)
);
